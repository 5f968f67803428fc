`timescale 1ns / 1ps

// extrinsic input against packet outcomes worked out from the interface rules
module tb_ext_in;

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] WRITING = 2'd1;
  localparam logic [1:0] READY = 2'd2;
  localparam logic [1:0] LOST = 2'd3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic         tvalid = 1'b0;
  logic         tready;
  logic [ 31:0] tdata = '0;
  logic         tlast = 1'b0;
  logic [ 15:0] tuser = '0;
  logic         lookup_valid;
  logic [  7:0] lookup_tag;
  logic         lookup_hit;
  logic [  1:0] lookup_slot;
  logic         lookup_refused;
  logic         reserve_clear;
  logic         lock_valid;
  logic [  1:0] lock_slot;
  logic         unlock_valid;
  logic [  5:0] slot_state;
  logic [ 47:0] slot_length;
  logic         replay_start;
  logic [  1:0] replay_slot;
  logic [  7:0] replay_tag;
  logic         replay_end = 1'b0;
  logic [ 10:0] ring_base = '0;
  logic         ring_rd_en = 1'b0;
  logic [  5:0] ring_rd_entry = '0;
  logic [191:0] ring_rd_data;
  logic [ 10:0] prior_entries;
  logic         prior_full;
  logic         prior_done;
  logic         prior_length_error;
  logic         evt_ext_drop;
  logic [  7:0] evt_ext_drop_tag;
  logic         evt_ext_length;
  logic [  7:0] evt_ext_length_tag;
  logic         evt_replay_start;
  logic [  7:0] evt_replay_tag;

  wrc_ext_in dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_ext_tvalid (tvalid),
      .s_axis_ext_tready (tready),
      .s_axis_ext_tdata  (tdata),
      .s_axis_ext_tkeep  (4'hf),
      .s_axis_ext_tlast  (tlast),
      .s_axis_ext_tuser  (tuser),
      .lookup_valid      (lookup_valid),
      .lookup_tag        (lookup_tag),
      .lookup_hit        (lookup_hit),
      .lookup_slot       (lookup_slot),
      .lookup_refused    (lookup_refused),
      .reserve_clear     (reserve_clear),
      .lock_valid        (lock_valid),
      .lock_slot         (lock_slot),
      .unlock_valid      (unlock_valid),
      .slot_state        (slot_state),
      .slot_length       (slot_length),
      .slot_superseded   (slot_superseded),
      .replay_start      (replay_start),
      .replay_slot       (replay_slot),
      .replay_tag        (replay_tag),
      .replay_end        (replay_end),
      .ring_base         (ring_base),
      .ring_rd_en        (ring_rd_en),
      .ring_rd_entry     (ring_rd_entry),
      .ring_rd_data      (ring_rd_data),
      .prior_entries     (prior_entries),
      .prior_full        (prior_full),
      .prior_done        (prior_done),
      .prior_length_error(prior_length_error),
      .evt_ext_drop      (evt_ext_drop),
      .evt_ext_drop_tag  (evt_ext_drop_tag),
      .evt_ext_length    (evt_ext_length),
      .evt_ext_length_tag(evt_ext_length_tag),
      .evt_replay_start  (evt_replay_start),
      .evt_replay_tag    (evt_replay_tag)
  );

  // slot table stand-in
  logic [1:0] s_state[3];
  logic [7:0] s_tag[3];
  int         s_length[3];
  logic       s_reserved[3];
  logic       s_locked[3];
  logic       refuse_now = 1'b0;
  logic [2:0] slot_superseded = '0;

  assign slot_state = {s_state[2], s_state[1], s_state[0]};
  assign slot_length = {16'(s_length[2]), 16'(s_length[1]), 16'(s_length[0])};

  always_comb begin
    lookup_hit  = 1'b0;
    lookup_slot = 2'd0;
    for (int slot = 0; slot < 3; slot++) begin
      if ((s_state[slot] == WRITING || s_state[slot] == READY) && s_tag[slot] == lookup_tag) begin
        lookup_hit  = 1'b1;
        lookup_slot = 2'(slot);
      end
    end
  end
  assign lookup_refused = refuse_now & lookup_hit;

  int errors = 0;
  int checks = 0;
  int replays = 0;
  int drops = 0;
  int lengths = 0;
  int supersedes = 0;

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("ERROR %0t: %s", $time, what);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < 3; slot++) begin
        s_reserved[slot] <= 1'b0;
        s_locked[slot] <= 1'b0;
      end
    end else begin
      if (lookup_valid && lookup_hit && !lookup_refused) s_reserved[lookup_slot] <= 1'b1;
      if (reserve_clear) for (int slot = 0; slot < 3; slot++) s_reserved[slot] <= 1'b0;
      if (unlock_valid) for (int slot = 0; slot < 3; slot++) s_locked[slot] <= 1'b0;
      if (lock_valid) begin
        checks++;
        if (!s_reserved[lock_slot] || s_state[lock_slot] != READY || slot_superseded[lock_slot])
          fail($sformatf("lock of slot %0d that is not reserved and ready", lock_slot));
        s_locked[lock_slot] <= 1'b1;
        s_reserved[lock_slot] <= 1'b0;
      end
    end
  end

  // tready is a register, low from the first edge in reset and in the cycle after the release
  logic reset_seen = 1'b0;
  always @(posedge clk) begin
    reset_seen <= !rst_n;
    if (reset_seen) begin
      checks++;
      if (tready) fail("tready high in reset after its first edge or in the first cycle after it");
    end
  end

  // expected events, queued by the packet driver
  typedef struct {
    int kind;  // 0 drop, 1 replay
    logic [7:0] tag;
    int slot;
    logic length_error;
  } outcome_t;
  outcome_t expected[$];
  outcome_t expected_drops[$];
  // priors of every replay, keyed by replay number and bit
  logic [5:0] ring_capture[longint];
  int expected_beats;
  int queued_replays = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (evt_ext_drop) begin
        checks++;
        if (expected_drops.size() == 0) fail("unexpected drop");
        else if (evt_ext_drop_tag !== expected_drops[0].tag) fail("drop tag");
        else begin
          void'(expected_drops.pop_front());
          drops++;
        end
      end
      if (evt_replay_start) begin
        checks++;
        if (expected.size() == 0) fail("unexpected replay");
        else if (evt_replay_tag !== expected[0].tag || replay_slot !== 2'(expected[0].slot))
          fail("replay tag or slot");
      end
      if (evt_ext_length) begin
        checks++;
        if (expected.size() == 0 || !expected[0].length_error)
          fail("unexpected length error");
        else if (evt_ext_length_tag !== expected[0].tag) fail("length error tag");
      end
    end
  end

  // bank stand-in: reads every entry of the replay once it is written, keeps the ring base
  // a few entries behind, and ends the replay after the packet is complete
  task automatic bank();
    forever begin
      int entries_needed;
      int next_entry;
      forever begin
        @(negedge clk);
        if (rst_n && replay_start) break;
      end
      @(posedge clk);
      entries_needed = (expected_beats + 7) / 8;
      next_entry = 0;
      ring_base <= '0;
      while (next_entry < entries_needed) begin
        @(posedge clk);
        if (!rst_n) break;
        if ((next_entry < prior_entries) && ($urandom_range(0, 2) == 0)) begin
          ring_rd_en <= 1'b1;
          ring_rd_entry <= 6'(next_entry);
          @(posedge clk);
          ring_rd_en <= 1'b0;
          @(negedge clk);
          checks++;
          for (int lane = 0; lane < 32; lane++) begin
            int bit_index = 32 * next_entry + lane;
            longint key = longint'(replays) * 65536 + bit_index;
            logic [5:0] want = ring_capture.exists(key) ? ring_capture[key] : 6'd0;
            if (ring_rd_data[6*lane+:6] !== want)
              fail($sformatf("ring entry %0d lane %0d: %0d, expected %0d", next_entry, lane,
                             $signed(ring_rd_data[6*lane+:6]), $signed(want)));
          end
          next_entry++;
          if (next_entry > 4) ring_base <= 11'(next_entry - 4);
        end else if (prior_done && next_entry >= prior_entries) begin
          // a short packet leaves the rest of the priors at zero
          break;
        end
      end
      while (!prior_done && rst_n) @(posedge clk);
      checks++;
      if (!prior_full) fail("priors complete without prior_full");
      if (prior_length_error !== expected[0].length_error) fail("length error flag");
      repeat ($urandom_range(1, 30)) @(posedge clk);
      replay_end <= 1'b1;
      @(posedge clk);
      replay_end <= 1'b0;
      ring_base <= '0;
      void'(expected.pop_front());
      replays++;
    end
  endtask

  // packet driver
  task automatic send_packet(input logic [7:0] tag, input int beats, input int stall,
                             input int capture_beats, input int replay_number, input logic drop);
    int waited;
    for (int k = 0; k < beats; k++) begin
      logic [31:0] data;
      for (int lane = 0; lane < 4; lane++) data[8*lane+:8] = 8'($urandom);
      if ($urandom_range(0, 7) == 0) data[7:0] = 8'sd127;
      if ($urandom_range(0, 7) == 0) data[15:8] = 8'h80;
      while ($urandom_range(0, 99) < stall) begin
        tvalid <= 1'b0;
        @(posedge clk);
      end
      tvalid <= 1'b1;
      tdata <= data;
      tlast <= (k == beats - 1);
      tuser <= {8'($urandom), (k == 0) ? tag : 8'($urandom)};
      // tready is sampled half a cycle before the edge that takes the beat
      waited = 0;
      forever begin
        @(negedge clk);
        if (tready) break;
        waited++;
      end
      @(posedge clk);
      // a dropped packet is taken two cycles after its first beat is shown, then one beat a cycle
      if (drop) begin
        checks++;
        if (waited != ((k == 0) ? 2 : 0))
          fail($sformatf("dropped packet beat %0d waited %0d cycles on tready", k, waited));
      end
      if (k < capture_beats) begin
        for (int lane = 0; lane < 4; lane++) begin
          logic signed [7:0] value = data[8*lane+:8];
          ring_capture[longint'(replay_number) * 65536 + 4 * k + lane] =
              (value > 31) ? 6'd31 : (value < -31) ? 6'h21 : value[5:0];
        end
      end
    end
    tvalid <= 1'b0;
    tlast <= 1'b0;
    @(posedge clk);
  endtask


  initial begin
    int seed;
    int packets;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("packets=%d", packets)) packets = 150;
    s_state = '{READY, WRITING, LOST};
    s_tag = '{8'd10, 8'd11, 8'd12};
    s_length = '{600, 1000, 700};
    fork
      bank();
    join_none
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int n = 0; n < packets; n++) begin
      logic [7:0] tag;
      int slot;
      int beats;
      int kind;
      logic length_error;
      int stall;

      // reshape the table between packets
      for (int s = 0; s < 3; s++) begin
        if (!s_locked[s] && !s_reserved[s] && $urandom_range(0, 3) == 0) begin
          s_state[s] = 2'($urandom_range(1, 3));
          s_tag[s] = 8'($urandom_range(10, 16));
          s_length[s] = $urandom_range(512, 3000);
        end
      end
      for (int s = 0; s < 3; s++)
        for (int o = 0; o < s; o++)
          if (s_tag[s] == s_tag[o] && s_state[o] inside {WRITING, READY} && s_state[s] inside {WRITING, READY})
            s_state[o] = LOST;

      tag = 8'($urandom_range(10, 17));
      if ($urandom_range(0, 9) < 6) tag = s_tag[$urandom_range(0, 2)];
      slot = -1;
      for (int s = 0; s < 3; s++) if ((s_state[s] == WRITING || s_state[s] == READY) && s_tag[s] == tag) slot = s;
      stall = $urandom_range(0, 1) ? 0 : $urandom_range(5, 60);
      refuse_now = ($urandom_range(0, 5) == 0);
      kind = (slot < 0) ? 0 : 1;
      // a slot being written ends ready or not replayable while the packet waits
      if (slot >= 0 && s_state[slot] == WRITING) begin
        automatic logic [1:0] final_state = $urandom_range(0, 1) ? READY : LOST;
        automatic int target = slot;
        fork
          begin
            repeat ($urandom_range(20, 200)) @(posedge clk);
            s_state[target] = final_state;
          end
        join_none
        if (final_state == LOST) kind = 2;
      end
      // a new sector of the tag supersedes the ready slot in the packet's first cycle after the lookup
      if (kind == 1 && s_state[slot] == READY && $urandom_range(0, 4) == 0) begin
        automatic int target = slot;
        kind = 2;
        supersedes++;
        fork
          begin
            forever begin
              @(posedge clk);
              if (lookup_valid && lookup_hit && !lookup_refused && lookup_slot == 2'(target)) break;
            end
            slot_superseded[target] <= 1'b1;
            @(posedge clk);
            slot_superseded[target] <= 1'b0;
            s_state[target] = LOST;
          end
        join_none
      end
      expected_beats = (slot >= 0) ? (s_length[slot] + 3) / 4 : 0;
      case ($urandom_range(0, 3))
        0: beats = $urandom_range(1, expected_beats + 1);
        1: beats = expected_beats + $urandom_range(1, 20);
        default: beats = expected_beats;
      endcase
      if (slot < 0) beats = $urandom_range(1, 300);
      length_error = (beats != expected_beats);
      if (kind == 1) expected.push_back('{1, tag, slot, length_error});
      else expected_drops.push_back('{0, tag, -1, 1'b0});
      if (kind == 1) lengths += length_error;

      fork
        begin
          repeat (3) @(posedge clk);
          refuse_now = 1'b0;
        end
      join_none
      if ($test$plusargs("verbose"))
        $display("%0t packet %0d tag %0d slot %0d kind %0d beats %0d of %0d", $time, n, tag, slot, kind,
                 beats, expected_beats);
      // the bank compares against the capture, which fills as beats are accepted
      send_packet(tag, beats, stall, (kind == 1) ? expected_beats : 0, queued_replays,
                  (kind == 0) && !refuse_now);
      if (kind == 1) queued_replays++;

      // at most one replay loads while the next packet is sent
      while (expected.size() > 1 || expected_drops.size() > 0) @(posedge clk);

      // a reset in mid-traffic, with a packet presented in the first cycle after it
      if (n == packets / 2) begin
        while (expected.size() > 0 || expected_drops.size() > 0) @(posedge clk);
        rst_n <= 1'b0;
        repeat (2) @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    while (expected.size() > 0 || expected_drops.size() > 0) @(posedge clk);
    repeat (20) @(posedge clk);
    if (replays < 20 || drops < 20 || lengths < 5 || supersedes < 5 || checks < 1000)
      fail($sformatf("too little covered: %0d replays, %0d drops, %0d superseded, %0d checks", replays, drops,
                     supersedes, checks));
    if (errors == 0)
      $display("PASS tb_ext_in: %0d replays (%0d with a length error), %0d drops (%0d superseded at the start), %0d checks",
               replays, lengths, drops, supersedes, checks);
    else $display("FAIL tb_ext_in: %0d errors", errors);
    $finish;
  end

  initial begin
    #20000000;
    $display("FAIL tb_ext_in: watchdog");
    $finish;
  end

endmodule
