module tb_detector_bank;

  int seed = 11;
  localparam int FifoBeats = 1024;
  localparam int LatencyLimit = 209;
  localparam int LatencyLimitFirst = 206;
  localparam int G1 = 32;
  localparam int G2 = 0;
  localparam int MinSpacing = 56;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         fr_valid = 1'b0;
  logic [ 31:0] fr_data = '0;
  logic [ 21:0] fr_sb = '0;
  logic [ 35:0] fr_desc = '0;
  logic         tready = 1'b1;
  logic         tvalid;
  logic [ 31:0] tdata;
  logic [  3:0] tkeep;
  logic         tlast;
  logic [ 15:0] tuser;
  logic         ns_valid;
  logic [  3:0] ns_dec;
  logic [  3:0] ns_keep;
  logic         ns_first;
  logic         ns_last;
  logic [  7:0] ns_tag;
  logic         evt_llr_overflow;
  logic         evt_llr_drop;
  logic [  7:0] evt_llr_drop_tag;
  logic         evt_pool_exhausted;
  logic [  7:0] evt_pool_tag;

  // plain viterbi coefficients in every zone
  logic [319:0] zone_np_p1 = '0;
  logic [319:0] zone_np_p2 = '0;
  logic [223:0] zone_np_var = {32{7'd56}};

  always #1 clk = ~clk;

  wrc_detector_bank dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .fr_valid          (fr_valid),
      .fr_data           (fr_data),
      .fr_sb             (fr_sb),
      .fr_desc           (fr_desc),
      .sector_take       (6'd0),
      .zone_np_p1        (zone_np_p1),
      .zone_np_p2        (zone_np_p2),
      .zone_np_var       (zone_np_var),
      .m_axis_llr_tvalid (tvalid),
      .m_axis_llr_tready (tready),
      .m_axis_llr_tdata  (tdata),
      .m_axis_llr_tkeep  (tkeep),
      .m_axis_llr_tlast  (tlast),
      .m_axis_llr_tuser  (tuser),
      .ns_valid          (ns_valid),
      .ns_dec            (ns_dec),
      .ns_keep           (ns_keep),
      .ns_first          (ns_first),
      .ns_last           (ns_last),
      .ns_tag            (ns_tag),
      .snap_valid        (),
      .snap_ok           (),
      .snap_set          (),
      .pin_valid         (1'b0),
      .pin_set           (4'd0),
      .unpin_mask        (16'd0),
      .slot_length       (48'd0),
      .slot_set          (12'd0),
      .slot_start        (12'd0),
      .sb_rd_valid       (),
      .sb_rd_slot        (),
      .sb_rd_word        (),
      .sb_rd_ready       (2'b00),
      .sb_rd_data_valid  (2'b00),
      .sb_rd_data        (256'd0),
      .replay_start      (1'b0),
      .replay_slot       (2'd0),
      .replay_tag        (8'd0),
      .replay_end        (),
      .prior_entries     (11'd0),
      .prior_full        (1'b0),
      .prior_done        (1'b0),
      .prior_length_error(1'b0),
      .ring_base         (),
      .ring_rd_en        (),
      .ring_rd_entry     (),
      .ring_rd_data      (192'd0),
      .evt_llr_overflow_take(),
      .evt_replay_done   (),
      .evt_llr_overflow  (evt_llr_overflow),
      .evt_llr_drop      (evt_llr_drop),
      .evt_llr_drop_tag  (evt_llr_drop_tag),
      .evt_pool_exhausted(evt_pool_exhausted),
      .evt_pool_tag      (evt_pool_tag)
  );

  // expected codewords
  typedef struct {
    int         tag;
    int         length;
    int         received;
    bit         abort;
    bit         bits[$];
    logic [7:0] samples[$];
  } codeword_t;

  longint arrival[int][int];

  codeword_t expected[$];
  codeword_t decided[$];
  int errors = 0;
  int packets = 0;
  int beats_checked = 0;
  int bits_checked = 0;
  int decisions_checked = 0;
  int signs_checked = 0;
  int erasures_checked = 0;
  int overflow_packets = 0;
  int dropped_events = 0;
  int max_latency = 0;
  int max_latency_tag = 0;
  int max_latency_first = 0;
  int max_latency_bit = 0;
  longint cycle = 0;
  bit check_latency = 1'b1;
  bit overflow_phase = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int ideal(bit b0, bit b1, bit b2);
    int a0 = b0 ? 1 : -1;
    int a1 = b1 ? 1 : -1;
    int a2 = b2 ? 1 : -1;
    return (64 * a0 + G1 * a1 + G2 * a2) / 2;
  endfunction

  // one sector on fr_*: head, codeword and tail, or an abort at bit e
  task automatic send_sector(input int tag, input int zone, input int length, input int e,
                             input int erase_every, input int bubble_every);
    bit bits[int];
    logic [7:0] sample[int];
    int last = e;
    bit abort = (e < length + 63);
    int words = 9 + last / 4;
    codeword_t cw;
    logic [3:0] state;
    int cwe_word;

    for (int b = -36; b <= length + 67; b++) bits[b] = $urandom_range(0, 1);
    for (int b = -32; b <= length + 67; b++) begin
      sample[b] = 8'(ideal(bits[b], bits[b-1], bits[b-2]));
      if (erase_every > 0 && b >= 0 && ($urandom_range(0, erase_every - 1) == 0)) begin
        sample[b] = 8'h80;
      end
    end
    state = {bits[-4], bits[-3], bits[-2], bits[-1]};
    cwe_word = (abort && last < length - 1) ? words - 1 : (length - 1 + 32) / 4;

    cw.tag = tag;
    cw.length = length;
    cw.received = (abort && last < length - 1) ? last + 1 : length;
    cw.abort = abort;
    for (int b = 0; b < cw.received; b++) begin
      cw.bits.push_back(bits[b]);
      cw.samples.push_back(sample[b]);
    end
    expected.push_back(cw);
    decided.push_back(cw);

    last_start = cycle;
    for (int k = 0; k < words; k++) begin
      logic [21:0] sb = '0;
      // the framer sends the first nine words back to back
      if (k > 9 && bubble_every > 0 && $urandom_range(0, bubble_every - 1) == 0) begin
        fr_valid <= 1'b0;
        @(posedge clk);
      end
      sb[0] = (k == 0);
      sb[1] = (k == words - 1);
      sb[2] = (k < 8);
      sb[3] = (k == 8);
      sb[4] = (k == cwe_word);
      sb[5] = (4 * k - 32 >= length);
      sb[6] = abort && (k == words - 1);
      sb[8:7] = (k == cwe_word) ? 2'((abort && last < length - 1) ? last % 4 : (length - 1) % 4) :
          2'd0;
      sb[13:12] = 2'(zone);
      sb[21:14] = 8'(tag);
      for (int i = 0; i < 4; i++) begin
        int b = 4 * k - 32 + i;
        fr_data[8*i+:8] <= (b <= last) ? sample[b] : 8'h80;
      end
      fr_sb <= sb;
      fr_desc <= {state, 16'(length), 8'(G2), 8'(G1)};
      fr_valid <= 1'b1;
      @(posedge clk);
    end
    fr_valid <= 1'b0;
  endtask

  // codeword starts stay at least 56 cycles apart, as in the sector format
  longint last_start = -1000;
  task automatic idle(input int cycles);
    fr_valid <= 1'b0;
    repeat (cycles) @(posedge clk);
    while (cycle - last_start < MinSpacing) @(posedge clk);
  endtask

  // arrival of each bit, seen as the bank sees it
  int monitor_word = 0;
  always @(posedge clk) begin
    if (fr_valid) begin
      automatic int k = fr_sb[0] ? 0 : monitor_word;
      for (int i = 0; i < 4; i++) arrival[int'(fr_sb[21:14])][4*k-32+i] = cycle;
      monitor_word <= k + 1;
    end
  end

  // line packets against the expected codewords
  int beat_index = 0;
  bit packet_open = 1'b0;
  bit seen_beat[longint];
  always @(posedge clk) begin
    if (rst_n && tvalid && !seen_beat.exists(cycle)) begin
      seen_beat[cycle] = 1'b1;
    end
    if (!rst_n) begin
      expected.delete();
      beat_index = 0;
    end
    if (rst_n && tvalid && tready) begin
      codeword_t cw;
      int beats;
      if (expected.size() == 0) begin
        $display("ERROR: beat with no codeword expected");
        errors++;
      end else begin
        cw = expected[0];
        beats = (cw.received + 3) / 4;
        if (tuser[7:0] != 8'(cw.tag)) begin
          $display("ERROR: tag %0d, expected %0d", tuser[7:0], cw.tag);
          errors++;
        end
        if (!overflow_phase || !tuser[13]) begin
          if (tlast != (beat_index == beats - 1)) begin
            $display("ERROR: tag %0d beat %0d of %0d: tlast %0b", cw.tag, beat_index, beats, tlast);
            errors++;
          end
        end
        for (int i = 0; i < 4; i++) begin
          automatic int b = 4 * beat_index + i;
          if (tlast && tuser[13]) b = 4 * (beats - 1) + i;
          if (b < cw.received) begin
            automatic logic signed [7:0] llr = tdata[8*i+:8];
            automatic bit erased = (cw.samples[b] == 8'h80);
            if (!tkeep[i]) begin
              $display("ERROR: tag %0d bit %0d: lane %0d not kept", cw.tag, b, i);
              errors++;
            end
            if (tuser[8+i] != erased) begin
              $display("ERROR: tag %0d bit %0d: erase flag %0b", cw.tag, b, tuser[8+i]);
              errors++;
            end
            if (erased) erasures_checked++;
            if (llr < -31 || llr > 31) begin
              $display("ERROR: tag %0d bit %0d: llr %0d out of range", cw.tag, b, llr);
              errors++;
            end
            if (!near_erasure(cw, b)) begin
              if ((cw.bits[b] && llr >= 0) || (!cw.bits[b] && llr <= 0)) begin
                $display("ERROR: tag %0d bit %0d: llr %0d against bit %0b", cw.tag, b, llr,
                         cw.bits[b]);
                errors++;
              end
              signs_checked++;
            end
            bits_checked++;
          end else if (tkeep[i] || tdata[8*i+:8] != 8'd0 || tuser[8+i]) begin
            $display("ERROR: tag %0d lane %0d past the codeword: keep %0b data %h", cw.tag, i,
                     tkeep[i], tdata[8*i+:8]);
            errors++;
          end
        end
        if (tlast) begin
          if (tuser[12] != cw.abort) begin
            $display("ERROR: tag %0d: abort flag %0b, expected %0b", cw.tag, tuser[12], cw.abort);
            errors++;
          end
          if (tuser[13]) overflow_packets++;
          if (!overflow_phase && tuser[13]) begin
            $display("ERROR: tag %0d: overflow flag without overflow", cw.tag);
            errors++;
          end
        end else if (tuser[13:12] != 2'b00) begin
          $display("ERROR: tag %0d: flags on a data beat", cw.tag);
          errors++;
        end
        if (tuser[15:14] != 2'b00) begin
          $display("ERROR: reserved tuser bits set");
          errors++;
        end
        beats_checked++;
        beat_index++;
        if (tlast) begin
          void'(expected.pop_front());
          beat_index = 0;
          packets++;
        end
      end
    end
  end

  // latency from the word of a beat's last bit to the beat's first cycle on the port
  bit tvalid_prev = 1'b0;
  bit taken_prev = 1'b0;
  always @(posedge clk) begin
    tvalid_prev <= tvalid;
    taken_prev  <= tvalid && tready;
    if (rst_n && tvalid && (!tvalid_prev || taken_prev) && check_latency && expected.size() > 0)
    begin
      automatic codeword_t cw = expected[0];
      automatic int last_bit = 4 * beat_index + 3;
      int latency;
      if (last_bit >= cw.received) last_bit = cw.received - 1;
      latency = int'(cycle - arrival[cw.tag][last_bit]);
      if (last_bit < 512 && latency > max_latency_first) max_latency_first = latency;
      if (latency > max_latency) begin
        max_latency = latency;
        max_latency_tag = cw.tag;
        max_latency_bit = last_bit;
      end
    end
  end

  // decisions on ns_* against the sent bits
  int dec_index = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      decided.delete();
      dec_index = 0;
    end
    if (rst_n && ns_valid) begin
      if (decided.size() == 0) begin
        $display("ERROR: decision beat with no codeword expected");
        errors++;
      end else begin
        automatic codeword_t cw = decided[0];
        if (ns_tag != 8'(cw.tag) || ns_first != (dec_index == 0)) begin
          $display("ERROR: decision beat %0d: tag %0d first %0b", dec_index, ns_tag, ns_first);
          errors++;
        end
        for (int i = 0; i < 4; i++) begin
          automatic int b = 4 * dec_index + i;
          if (b < cw.received && !near_erasure(cw, b)) begin
            if (ns_dec[i] != cw.bits[b]) begin
              $display("ERROR: tag %0d bit %0d: decision %0b, sent %0b", cw.tag, b, ns_dec[i],
                       cw.bits[b]);
              errors++;
            end
            decisions_checked++;
          end
        end
        dec_index++;
        if (ns_last) begin
          if (dec_index != (cw.received + 3) / 4) begin
            $display("ERROR: tag %0d: %0d decision beats, expected %0d", cw.tag, dec_index,
                     (cw.received + 3) / 4);
            errors++;
          end
          void'(decided.pop_front());
          dec_index = 0;
        end
      end
    end
  end

  function automatic bit near_erasure(codeword_t cw, int b);
    for (int j = b - 6; j <= b + 6; j++) begin
      if (j >= 0 && j < cw.received && cw.samples[j] == 8'h80) return 1'b1;
    end
    return 1'b0;
  endfunction

  // overflow phase bookkeeping
  int overflow_events = 0;
  int exhausted_seen = 0;
  int exhaust_tag = -1;
  always @(posedge clk) begin
    if (rst_n && evt_llr_overflow) overflow_events++;
    if (rst_n && evt_llr_drop) begin
      dropped_events++;
      if (overflow_phase && expected.size() > 0) begin
        // a dropped codeword never reaches the port
        for (int n = 0; n < expected.size(); n++) begin
          if (expected[n].tag == int'(evt_llr_drop_tag)) begin
            expected.delete(n);
            break;
          end
        end
      end
    end
    if (rst_n && evt_pool_exhausted) begin
      exhausted_seen++;
      if (int'(evt_pool_tag) != exhaust_tag) begin
        $display("ERROR: table pool exhausted, tag %0d", evt_pool_tag);
        errors++;
      end
    end
  end

  // sink
  int ready_percent = 100;
  always @(posedge clk) begin
    tready <= ($urandom_range(0, 99) < ready_percent);
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("seed %0d", seed);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // complete sectors of assorted lengths, with random sink stalls
    check_latency = 1'b0;
    ready_percent = 95;
    send_sector(1, 0, 512, 512 + 63, 0, 0);
    idle(40);
    send_sector(2, 1, 1000, 1000 + 63, 0, 200);
    idle(30);
    send_sector(3, 2, 1537, 1537 + 63, 500, 200);
    idle(30);
    send_sector(4, 3, 4096, 4096 + 63, 300, 300);
    idle(30);

    // aborts inside a window, in an overlap, at bit 0, at a window end, in the tail
    while (expected.size() > 0) @(posedge clk);
    ready_percent = 100;
    check_latency = 1'b1;
    send_sector(5, 0, 36864, 470, 0, 0);
    idle(20);
    send_sector(6, 0, 36864, 520, 0, 0);
    idle(20);
    send_sector(7, 1, 36864, 0, 0, 0);
    idle(20);
    send_sector(8, 1, 36864, 511, 0, 0);
    idle(20);
    send_sector(9, 2, 36864, 448, 0, 0);
    idle(20);
    send_sector(10, 2, 1000, 1020, 0, 0);
    idle(20);
    send_sector(11, 3, 1000, 999, 0, 0);
    idle(20);
    send_sector(12, 3, 36864, 1023, 0, 0);
    idle(20);

    // short aborted sectors back to back
    for (int n = 0; n < 12; n++) begin
      send_sector(20 + n, n % 4, 36864, $urandom_range(0, 700), 0, 0);
      idle(14);
    end
    send_sector(40, 0, 8192, 8192 + 63, 200, 100);
    idle(40);

    // random lengths and aborts
    for (int n = 0; n < 16; n++) begin
      automatic int length = $urandom_range(512, 6000);
      automatic
      int
      last = ($urandom_range(
          0, 2
      ) == 0) ? $urandom_range(
          0, length + 62
      ) : length + 63;
      send_sector(120 + n, n % 4, length, last, $urandom_range(0, 1) * 400, 150);
      idle($urandom_range(10, 60));
    end
    idle(600);

    // a sector that starts while the previous set is still derived finds no set
    while (expected.size() > 0) @(posedge clk);
    send_sector(45, 1, 512, 0, 0, 0);
    fr_valid <= 1'b0;
    last_start = -1000;
    repeat (4) @(posedge clk);
    exhaust_tag = 46;
    send_sector(46, 1, 512, 12, 0, 0);
    void'(expected.pop_back());
    void'(decided.pop_back());
    idle(100);
    while (expected.size() > 0) @(posedge clk);
    if (exhausted_seen != 1) begin
      $display("ERROR: %0d pool exhaustion events for one sector without a set", exhausted_seen);
      errors++;
    end

    // reset in the middle of a sector, then a sector at once
    fork
      send_sector(47, 2, 4096, 4096 + 63, 0, 0);
      begin
        repeat (300) @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
      end
    join
    idle(0);
    if (tvalid || ns_valid) begin
      $display("ERROR: output left after reset");
      errors++;
    end
    send_sector(48, 3, 1024, 1024 + 63, 0, 0);
    idle(400);
    while (expected.size() > 0) @(posedge clk);

    // a reset of one cycle in the cycle of a window-start grant, then a sector at once
    fork
      send_sector(49, 0, 4096, 4096 + 63, 0, 0);
      begin
        repeat (300) @(posedge clk);
        do @(negedge clk); while (dut.start_grant == '0);
        rst_n <= 1'b0;
        @(negedge clk);
        rst_n <= 1'b1;
      end
    join
    idle(0);
    if (tvalid || ns_valid) begin
      $display("ERROR: output left after reset");
      errors++;
    end
    send_sector(50, 1, 1024, 1024 + 63, 0, 0);
    idle(400);
    while (expected.size() > 0) @(posedge clk);

    // sink stalled longer than a codeword
    overflow_phase = 1'b1;
    check_latency  = 1'b0;
    ready_percent  = 0;
    for (int n = 0; n < 4; n++) begin
      send_sector(60 + n, 0, (n == 3) ? 600 : 1500, ((n == 3) ? 600 : 1500) + 63, 0, 0);
      idle(20);
    end
    repeat (300) @(posedge clk);
    ready_percent = 100;
    repeat (2000) @(posedge clk);

    $display(
        "checked %0d packets, %0d beats, %0d bits, %0d llr signs, %0d decisions, %0d erasures",
        packets, beats_checked, bits_checked, signs_checked, decisions_checked, erasures_checked);
    $display("overflow packets %0d, codewords dropped whole %0d", overflow_packets, dropped_events);
    $display("max latency %0d cycles, codeword %0d bit %0d", max_latency, max_latency_tag,
             max_latency_bit);
    if (expected.size() != 0) begin
      $display("ERROR: %0d codewords never completed", expected.size());
      errors++;
    end
    if (overflow_packets == 0 || dropped_events == 0) begin
      $display("ERROR: the stalled sink truncated %0d and dropped %0d codewords", overflow_packets,
               dropped_events);
      errors++;
    end
    if (overflow_events != overflow_packets + dropped_events) begin
      $display("ERROR: %0d overflow events for %0d codewords", overflow_events,
               overflow_packets + dropped_events);
      errors++;
    end
    $display("max latency in window 0 %0d cycles", max_latency_first);
    if (max_latency_first > LatencyLimitFirst || max_latency_first == 0) begin
      $display("ERROR: window 0 latency %0d cycles, limit %0d", max_latency_first,
               LatencyLimitFirst);
      errors++;
    end
    if (max_latency > LatencyLimit || max_latency == 0) begin
      $display("ERROR: latency %0d cycles, limit %0d", max_latency, LatencyLimit);
      errors++;
    end
    if (errors == 0 && packets > 0) $display("PASS tb_detector_bank");
    else $display("FAIL tb_detector_bank: %0d errors", errors);
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL tb_detector_bank: timeout");
    $finish;
  end

endmodule
