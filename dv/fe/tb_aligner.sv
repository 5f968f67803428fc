module tb_aligner;

  localparam int CAP = 256;
  localparam int FLUSH = 12;
  localparam int SOS = 0;
  localparam int EOS = 1;
  localparam int SEQ_LSB = 9;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        eq_valid = 1'b0;
  logic [ 2:0] eq_count = 3'd4;
  logic [39:0] eq_data = '0;
  logic [ 4:0] eq_dec = '0;
  logic [21:0] eq_sb = '0;
  logic [35:0] eq_desc = '0;
  logic [ 7:0] cfg_al_skip = 8'd64;
  logic        al_valid;
  logic [31:0] al_data;
  logic [ 3:0] al_dec;
  logic [21:0] al_sb;
  logic [35:0] al_desc;
  logic        evt_overflow;

  wrc_aligner #(
      .CAP(CAP)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .eq_valid    (eq_valid),
      .eq_count    (eq_count),
      .eq_data     (eq_data),
      .eq_dec      (eq_dec),
      .eq_sb       (eq_sb),
      .eq_desc     (eq_desc),
      .al_valid    (al_valid),
      .al_data     (al_data),
      .al_dec      (al_dec),
      .al_sb       (al_sb),
      .al_desc     (al_desc),
      .cfg_al_skip (cfg_al_skip),
      .evt_overflow(evt_overflow)
  );

  initial forever #1 clk = ~clk;

  // behavioural model of the chapter: selection, closing and a ring that
  // is written two cycles after the group and read whenever it holds a word
  typedef struct {
    logic [7:0]  data;
    logic        dec;
    logic        first;
    logic        last;
    logic [12:0] fields;
  } entry_t;

  typedef struct {
    int          count;
    logic [7:0]  data[5];
    logic        dec[5];
    bit          close;
    bit          start;
    logic [12:0] fields;
  } write_t;

  typedef enum int {
    IDLE,
    ACTIVE,
    FLUSHING
  } state_t;

  entry_t        ring                  [$];
  write_t        pending               [$];
  state_t        state = IDLE;
  int            position = 0;
  int            flush_left = 0;
  bit            started = 0;
  logic   [12:0] write_fields = '0;
  int            written_in_sector = 0;
  bit            expect_valid = 0;
  entry_t        expect_word           [4];
  bit            expect_overflow = 0;
  logic   [15:0] target_by_seq         [8];

  // statistics that the stimulus must reach
  int            words = 0;
  int            sectors_out = 0;
  int            degenerate = 0;
  int            cut_flushes = 0;
  int            drops = 0;
  int            small_skips = 0;
  int            pads_seen             [5] = '{0, 0, 0, 0, 0};
  int            max_occupancy = 0;
  int            mismatches = 0;
  int            resets = 0;

  function automatic write_t select_group(logic [2:0] count, logic [39:0] data, logic [4:0] dec,
                                          logic [21:0] sb, logic [35:0] desc, int skip_cfg);
    write_t w;
    int skip = (skip_cfg < 5) ? 5 : skip_cfg;
    int first = 0;
    int taken = 0;
    w.count  = 0;
    w.close  = 0;
    w.start  = 0;
    w.fields = sb[SEQ_LSB+:13];
    if (sb[SOS]) begin
      target_by_seq[sb[SEQ_LSB+:3]] = desc[15:0];
      if (state != IDLE) begin
        w.close = 1;
        cut_flushes++;
      end
      w.start  = 1;
      state    = ACTIVE;
      position = int'(count);
    end else if (sb[EOS] && state == ACTIVE) begin
      if (position <= skip) begin
        w.close = 1;
        state   = IDLE;
        degenerate++;
      end else begin
        taken      = count;
        state      = FLUSHING;
        flush_left = FLUSH - count;
      end
    end else if (state == FLUSHING) begin
      taken = (count < flush_left) ? count : flush_left;
      flush_left -= taken;
      if (flush_left == 0) begin
        w.close = 1;
        state   = IDLE;
      end
    end else if (state == ACTIVE) begin
      for (int lane = 0; lane < count; lane++) begin
        if (position + lane >= skip) begin
          if (taken == 0) first = lane;
          taken++;
        end
      end
      position += count;
    end
    w.count = taken;
    for (int lane = 0; lane < 5; lane++) begin
      w.data[lane]  = (first + lane < 5) ? data[8*(first+lane)+:8] : 8'h00;
      w.dec[lane]   = (first + lane < 5) ? dec[first+lane] : 1'b0;
    end
    return w;
  endfunction

  function automatic void write_ring(write_t w);
    int pads;
    int total;
    entry_t e;
    bit ordinary = !w.close && w.count > 0;
    expect_overflow = 0;
    if (ordinary && ring.size() + w.count > CAP - 8) begin
      expect_overflow = 1;
      drops++;
    end else if (ordinary || w.close) begin
      if (!w.close) pads = 0;
      else pads = (4 - ((written_in_sector + w.count) % 4)) % 4;
      if (w.close && w.count == 0 && pads == 0) pads = 4;
      if (w.close) pads_seen[pads]++;
      total = w.count + pads;
      for (int i = 0; i < total; i++) begin
        e.data   = (i < w.count) ? w.data[i] : 8'h80;
        e.dec    = (i < w.count) ? w.dec[i] : 1'b0;
        e.first  = !started && i == 0;
        e.last   = w.close && i == total - 1;
        e.fields = write_fields;
        ring.push_back(e);
      end
      written_in_sector += total;
      started = 1;
      if (w.close) begin
        started = 0;
        written_in_sector = 0;
      end
    end
    if (w.start) begin
      started = 0;
      written_in_sector = 0;
      write_fields = w.fields;
    end
  endfunction

  function automatic write_t idle_write();
    write_t w;
    w.count  = 0;
    w.close  = 0;
    w.start  = 0;
    w.fields = '0;
    for (int lane = 0; lane < 5; lane++) begin
      w.data[lane] = '0;
      w.dec[lane]  = 1'b0;
    end
    return w;
  endfunction

  function automatic void model_reset();
    ring.delete();
    pending.delete();
    state = IDLE;
    position = 0;
    flush_left = 0;
    started = 0;
    written_in_sector = 0;
    write_fields = '0;
    expect_valid = 0;
    expect_overflow = 0;
    for (int i = 0; i < 8; i++) target_by_seq[i] = '0;
  endfunction

  task automatic compare();
    logic [31:0] data;
    logic [ 3:0] dec;
    logic [21:0] sb;
    logic [35:0] desc;
    if (al_valid !== expect_valid) begin
      mismatches++;
      if (mismatches < 20)
        $display("MISMATCH al_valid: expected %0b, seen %0b", expect_valid, al_valid);
      return;
    end
    if (evt_overflow !== expect_overflow) begin
      mismatches++;
      if (mismatches < 20)
        $display("MISMATCH evt_overflow: expected %0b, seen %0b", expect_overflow, evt_overflow);
    end
    if (!expect_valid) return;
    sb = '0;
    for (int i = 0; i < 4; i++) begin
      data[8*i+:8] = expect_word[i].data;
      dec[i]       = expect_word[i].dec;
      if (expect_word[i].first) sb[SOS] = 1'b1;
      if (expect_word[i].last) sb[EOS] = 1'b1;
    end
    sb[SEQ_LSB+:13] = expect_word[0].fields;
    desc = {20'd0, target_by_seq[sb[SEQ_LSB+:3]]};
    if (al_data !== data || al_dec !== dec || al_sb !== sb || al_desc !== desc) begin
      mismatches++;
      if (mismatches < 20)
        $display(
            "MISMATCH word %0d: expected %h/%h/%h/%h, seen %h/%h/%h/%h",
            words,
            data,
            dec,
            sb,
            desc,
            al_data,
            al_dec,
            al_sb,
            al_desc
        );
    end
    words++;
    if (sb[EOS]) sectors_out++;
  endtask

  bit trace = 0;
  bit reset_seen = 0;
  initial trace = $test$plusargs("trace");

  // model step at every clock edge, before the stimulus moves on
  always @(posedge clk) begin
    int occupancy;
    bit read;
    if (trace)
      $display(
          "%0t in %b c%0d sb%h | ring %0d state %0d pos %0d | dut v%b sb%h occ %0d wr %0d",
          $time,
          eq_valid,
          eq_count,
          eq_sb[1:0],
          ring.size(),
          state,
          position,
          al_valid,
          al_sb[1:0],
          dut.occupancy,
          dut.write_count
      );
    // outputs are unknown until the first reset edge
    if (reset_seen) compare();
    if (!rst_n) begin
      reset_seen = 1;
      model_reset();
    end else begin
      occupancy = ring.size();
      if (occupancy > max_occupancy) max_occupancy = occupancy;
      read = occupancy >= 4;
      if (read) begin
        for (int i = 0; i < 4; i++) expect_word[i] = ring[i];
      end
      expect_valid = read;
      if (pending.size() == 2) write_ring(pending.pop_front());
      else expect_overflow = 0;
      if (read) begin
        for (int i = 0; i < 4; i++) void'(ring.pop_front());
      end
      if (eq_valid) begin
        if (cfg_al_skip < 5) small_skips++;
        pending.push_back(select_group(eq_count, eq_data, eq_dec, eq_sb, eq_desc,
                                       int'(cfg_al_skip)));
      end else begin
        pending.push_back(idle_write());
      end
      while (pending.size() > 2) void'(pending.pop_front());
    end
  end

  // stimulus
  int unsigned seed;
  int cycles;
  int gate_left;
  int gap_left;
  bit gate;
  bit gate_prev;
  logic [2:0] seq;
  logic [12:0] fields;
  int bias;

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    void'($urandom(seed));
    gate = 0;
    gate_prev = 0;
    gate_left = 0;
    gap_left = 20;
    seq = '0;
    fields = '0;
    bias = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      // occasional reset in mid-traffic
      if ($urandom_range(30000) == 0) begin
        rst_n    <= 1'b0;
        eq_valid <= 1'b0;
        resets++;
        repeat (1 + $urandom_range(3)) @(posedge clk);
        rst_n <= 1'b1;
        gate      = 0;
        gate_prev = 0;
        gap_left  = pick(1, 20);
        continue;
      end
      if ($urandom_range(15) == 0) begin
        eq_valid <= 1'b0;
        eq_data  <= $urandom();
        continue;
      end

      // read gate process, advanced on valid groups
      if (gate) begin
        if (gate_left == 0) begin
          gate = 0;
          gap_left = ($urandom_range(7) == 0) ? pick(1, 3) : pick(4, 60);
        end else gate_left--;
      end else begin
        if (gap_left == 0) begin
          gate = 1;
          case ($urandom_range(
              9
          ))
            0: gate_left = pick(0, 20);
            1: gate_left = pick(300, 600);
            default: gate_left = pick(15, 120);
          endcase
          bias = ($urandom_range(5) == 0) ? 2 : ($urandom_range(1) ? 1 : -1);
          if (gate_left > 300) bias = 3;
          case ($urandom_range(
              7
          ))
            0: cfg_al_skip <= 8'($urandom_range(7));
            1: cfg_al_skip <= 8'($urandom_range(255));
            2: cfg_al_skip <= 8'd8;
            default: cfg_al_skip <= 8'd64;
          endcase
        end else gap_left--;
      end

      eq_valid <= 1'b1;
      case (bias)
        3: eq_count <= 3'd5;
        2: eq_count <= 3'(pick(3, 5));
        1: eq_count <= ($urandom_range(3) == 0) ? 3'd5 : 3'd4;
        default: eq_count <= ($urandom_range(3) == 0) ? 3'd3 : 3'd4;
      endcase
      begin
        logic [39:0] data;
        logic [ 4:0] dec;
        data = {$urandom(), 8'($urandom())};
        dec  = 5'($urandom());
        for (int lane = 0; lane < 5; lane++) begin
          if ($urandom_range(20) == 0) data[8*lane+:8] = 8'h80;
          if (data[8*lane+:8] == 8'h80) dec[lane] = 1'b0;
        end
        eq_data <= data;
        eq_dec  <= dec;
      end
      eq_desc <= {$urandom(), 4'($urandom())};
      if (gate && !gate_prev) fields = {8'($urandom()), 2'($urandom()), seq};
      if (gate && !gate_prev) seq = seq + 3'd1;
      eq_sb <= {fields, 7'd0, !gate && gate_prev, gate && !gate_prev};
      gate_prev = gate;
    end

    // drain
    @(posedge clk);
    eq_valid <= 1'b0;
    repeat (400) @(posedge clk);

    $display("aligner: %0d words, %0d sectors, %0d without samples, %0d flushes cut by SOS", words,
             sectors_out, degenerate, cut_flushes);
    $display("aligner: %0d dropped groups, %0d groups with skip below 5, %0d resets, peak ring %0d",
             drops, small_skips, resets, max_occupancy);
    $display("aligner: closing pads 0/1/2/3/4: %0d/%0d/%0d/%0d/%0d", pads_seen[0], pads_seen[1],
             pads_seen[2], pads_seen[3], pads_seen[4]);
    if (words < 1000 || sectors_out < 100 || degenerate == 0 || cut_flushes == 0 || drops == 0 ||
        small_skips == 0 || pads_seen[1] == 0 || pads_seen[2] == 0 || pads_seen[3] == 0 ||
        pads_seen[4] == 0 || max_occupancy < CAP - 16) begin
      $display("FAIL aligner smoke: stimulus missed a required case");
      $fatal(1);
    end
    if (mismatches != 0) begin
      $display("FAIL aligner smoke: %0d mismatches", mismatches);
      $fatal(1);
    end
    $display("PASS aligner smoke");
    $finish;
  end

endmodule
