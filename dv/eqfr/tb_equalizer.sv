module tb_equalizer;

  localparam int LANES = 5;
  localparam int TAPS = 16;
  localparam int SECTORS = 120;
  localparam int MAX_CYCLES = 200000;
  localparam int RESET_SECTOR = 70;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         tr_valid = 1'b0;
  logic [  2:0] tr_count = 3'd4;
  logic [ 39:0] tr_data = '0;
  logic [  4:0] tr_erase = '0;
  logic [  4:0] tr_track = '0;
  logic [ 21:0] tr_sb = '0;
  logic         eq_valid;
  logic [  2:0] eq_count;
  logic [ 39:0] eq_data;
  logic [  4:0] eq_dec;
  logic [ 21:0] eq_sb;
  logic [ 35:0] eq_desc;
  logic         te_valid;
  logic [  2:0] te_seq;
  logic [ 23:0] te_error;
  logic [  2:0] te_count;
  logic         dd_valid;
  logic [  2:0] dd_seq;
  logic [ 12:0] dd_dc_error;
  logic [ 12:0] dd_agc_error;
  logic [767:0] zone_taps = '0;
  logic [ 31:0] zone_g1 = '0;
  logic [ 31:0] zone_g2 = '0;
  logic [ 19:0] zone_eq_tap_shift = '0;
  logic [ 19:0] zone_eq_target_shift = '0;
  logic         cfg_eq_adapt_taps = 1'b0;
  logic         cfg_eq_adapt_target = 1'b0;
  logic         cfg_eq_freeze = 1'b0;
  logic         wb_valid;
  logic [  2:0] wb_seq;
  logic [191:0] wb_taps;
  logic [  7:0] wb_g1;
  logic [  7:0] wb_g2;
  logic         evt_saturation;
  logic         evt_adapt_limit;

  wrc_equalizer dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tr_valid            (tr_valid),
      .tr_count            (tr_count),
      .tr_data             (tr_data),
      .tr_erase            (tr_erase),
      .tr_track            (tr_track),
      .tr_sb               (tr_sb),
      .eq_valid            (eq_valid),
      .eq_count            (eq_count),
      .eq_data             (eq_data),
      .eq_dec              (eq_dec),
      .eq_sb               (eq_sb),
      .eq_desc             (eq_desc),
      .te_valid            (te_valid),
      .te_seq              (te_seq),
      .te_error            (te_error),
      .te_count            (te_count),
      .dd_valid            (dd_valid),
      .dd_seq              (dd_seq),
      .dd_dc_error         (dd_dc_error),
      .dd_agc_error        (dd_agc_error),
      .zone_taps           (zone_taps),
      .zone_g1             (zone_g1),
      .zone_g2             (zone_g2),
      .zone_eq_tap_shift   (zone_eq_tap_shift),
      .zone_eq_target_shift(zone_eq_target_shift),
      .cfg_eq_adapt_taps   (cfg_eq_adapt_taps),
      .cfg_eq_adapt_target (cfg_eq_adapt_target),
      .cfg_eq_freeze       (cfg_eq_freeze),
      .wb_valid            (wb_valid),
      .wb_seq              (wb_seq),
      .wb_taps             (wb_taps),
      .wb_g1               (wb_g1),
      .wb_g2               (wb_g2),
      .evt_saturation      (evt_saturation),
      .evt_adapt_limit     (evt_adapt_limit)
  );

  always #1 clk = ~clk;

  // reference model of the equalizer chapter, one position at a time
  int x_of[$];
  bit erase_of[$];
  bit track_of[$];
  int y_of[$];
  bit d_of[$];
  int level_of[$];
  bit ok_of[$];

  int work[TAPS];
  int g1_work;
  int target_sum;
  int held_before[TAPS];
  int seq_latched;
  int tap_shift;
  int target_shift;
  bit adapt_taps;
  bit adapt_target;
  int desc_target;

  typedef struct {
    int cycle;
    bit valid;
    int count;
    logic [39:0] data;
    logic [4:0] dec;
    logic [21:0] sb;
    logic [35:0] desc;
    bit saturated;
  } word_t;

  typedef struct {
    int cycle;
    int seq;
    int te;
    int te_terms;
    int dc;
    int agc;
  } record_t;

  typedef struct {
    int cycle;
    int seq;
    bit eos;
    int gradient[TAPS];
    int g1_gradient;
    int g2_gradient;
  } update_t;

  typedef struct {
    int cycle;
    int seq;
    logic [191:0] taps;
    logic [7:0] g1;
    logic [7:0] g2;
  } wb_t;

  word_t   words[$];
  record_t records[$];
  update_t updates[$];
  wb_t     writebacks[$];
  int      limit_cycles[$];

  int cycle = 0;
  int errors = 0;
  int checked_words = 0;
  int checked_updates = 0;
  int checked_writebacks = 0;
  int limit_events = 0;
  int saturation_events = 0;

  function automatic int sample_x(int n);
    return (n < 0) ? 0 : x_of[n];
  endfunction

  function automatic bit sample_erase(int n);
    return (n < 0) ? 1'b1 : erase_of[n];
  endfunction

  function automatic bit sample_track(int n);
    return (n < 0) ? 1'b0 : track_of[n];
  endfunction

  function automatic bit decision(int m);
    return (m < 0) ? 1'b0 : d_of[m];
  endfunction

  function automatic int level_at(int m);
    return (m < 0) ? 0 : level_of[m];
  endfunction

  function automatic int y_at(int m);
    return (m < 0) ? 0 : y_of[m];
  endfunction

  function automatic bit ok_at(int m);
    return (m < 0) ? 1'b0 : ok_of[m];
  endfunction

  function automatic int level_sign(int v);
    return (v > 0) ? 1 : (v < 0) ? -1 : 0;
  endfunction

  function automatic int code12(int v);
    return v >>> 12;
  endfunction

  function automatic int sat(int v, int bits);
    int hi = (1 <<< (bits - 1)) - 1;
    int lo = -(1 <<< (bits - 1));
    return (v > hi) ? hi : (v < lo) ? lo : v;
  endfunction

  function automatic int signed8(logic [7:0] v);
    return int'($signed(v));
  endfunction

  task automatic reference_reset();
    x_of.delete();
    erase_of.delete();
    track_of.delete();
    y_of.delete();
    d_of.delete();
    level_of.delete();
    ok_of.delete();
    for (int j = 0; j < TAPS; j++) work[j] = 0;
    g1_work = 0;
    target_sum = 0;
    for (int j = 0; j < TAPS; j++) held_before[j] = 0;
    seq_latched = 0;
    tap_shift = 0;
    target_shift = 0;
    adapt_taps = 0;
    adapt_target = 0;
    desc_target = 0;
    words.delete();
    records.delete();
    updates.delete();
    writebacks.delete();
    limit_cycles.delete();
  endtask

  // one clock cycle of the reference, in the order the chapter gives
  function automatic int g2_code(int g1);
    return sat(target_sum - g1, 8);
  endfunction

  task automatic reference_cycle();
    bit commit;
    int leak_source[TAPS];
    commit = tr_valid && tr_sb[0];

    // the leakage takes the working set of the cycle before the update
    for (int j = 0; j < TAPS; j++) begin
      leak_source[j] = held_before[j];
      held_before[j] = work[j];
    end

    // update due at the end of this cycle
    if (updates.size() > 0 && updates[0].cycle == cycle) begin
      update_t u = updates.pop_front();
      bit clamped = 0;
      if (!cfg_eq_freeze && !commit && u.seq == seq_latched) begin
        if (adapt_taps) begin
          for (int j = 0; j < TAPS; j++) begin
            int next;
            if (j >= 7 && j <= 9) continue;
            next = work[j] - ((u.gradient[j] * 4096) >>> tap_shift) - (leak_source[j] >>> tap_shift);
            if (next != sat(next, 24)) clamped = 1;
            work[j] = sat(next, 24);
          end
        end
        if (adapt_target) begin
          int next;
          next = g1_work + (((u.g1_gradient - u.g2_gradient) * 4096) >>> (target_shift + 1));
          if (next != sat(next, 20)) clamped = 1;
          g1_work = sat(next, 20);
          if (target_sum - code12(g1_work) != g2_code(code12(g1_work))) clamped = 1;
        end
      end
      if (clamped) limit_cycles.push_back(cycle + 1);
      if (u.eos && !commit && u.seq == seq_latched) begin
        wb_t w;
        int rounded_g1 = sat((g1_work + 2048) >>> 12, 8);
        w.cycle = cycle + 2;
        w.seq = u.seq;
        for (int j = 0; j < TAPS; j++) w.taps[12*j+:12] = 12'(sat((work[j] + 2048) >>> 12, 12));
        w.g1 = 8'(rounded_g1);
        w.g2 = 8'(g2_code(rounded_g1));
        writebacks.push_back(w);
      end
    end

    // commit
    if (commit) begin
      int zone = int'(tr_sb[13:12]);
      for (int j = 0; j < TAPS; j++) work[j] = int'($signed(zone_taps[192*zone+12*j+:12])) * 4096;
      g1_work = signed8(zone_g1[8*zone+:8]) * 4096;
      target_sum = signed8(zone_g1[8*zone+:8]) + signed8(zone_g2[8*zone+:8]);
      seq_latched = int'(tr_sb[11:9]);
      tap_shift = int'(zone_eq_tap_shift[5*zone+:5]);
      target_shift = int'(zone_eq_target_shift[5*zone+:5]);
      adapt_taps = cfg_eq_adapt_taps;
      adapt_target = cfg_eq_adapt_target;
      desc_target = int'(zone_g1[8*zone+:8]) | (int'(zone_g2[8*zone+:8]) << 8);
    end

    if (tr_valid) reference_word();
  endtask

  task automatic reference_word();
    int first = x_of.size();
    int count = int'(tr_count);
    int g1 = code12(g1_work);
    int g2 = g2_code(code12(g1_work));
    word_t w;
    record_t r;
    update_t u;

    for (int i = 0; i < count; i++) begin
      x_of.push_back(tr_erase[i] ? 0 : signed8(tr_data[8*i+:8]));
      erase_of.push_back(tr_erase[i]);
      track_of.push_back(tr_track[i]);
    end

    w.cycle = cycle + 6;
    w.valid = 1;
    w.count = count;
    w.data = '0;
    w.dec = '0;
    w.sb = tr_sb & 22'h3ffe03;
    w.desc = 36'(desc_target);
    w.saturated = 0;
    r.cycle = cycle + 8;
    r.seq = int'(tr_sb[11:9]);
    r.te = 0;
    r.te_terms = 0;
    r.dc = 0;
    r.agc = 0;
    u.cycle = cycle + 9;
    u.seq = int'(tr_sb[11:9]);
    u.eos = tr_sb[1];
    for (int j = 0; j < TAPS; j++) u.gradient[j] = 0;
    u.g1_gradient = 0;
    u.g2_gradient = 0;

    for (int i = 0; i < count; i++) begin
      int m = first + i - 8;
      int acc = 0;
      int q;
      int y;
      int s1;
      int s2;
      bit d;
      int level;
      int difference;
      bit ok;
      int sign;

      for (int j = 0; j < TAPS; j++) acc += code12(work[j]) * sample_x(m + 8 - j);
      q = (acc + 512) >>> 10;
      if (sample_erase(m)) y = -128;
      else y = (q > 127) ? 127 : (q < -127) ? -127 : q;
      if (!sample_erase(m) && (q > 127 || q < -127)) w.saturated = 1;

      s1 = 2 * decision(m - 1) - 1;
      s2 = 2 * decision(m - 2) - 1;
      d = (y != -128) && (2 * y - s1 * g1 - s2 * g2 >= 0);
      level = 64 * (2 * d - 1) + g1 * s1 + g2 * s2;
      difference = 2 * y - level;
      ok = sample_track(m);
      for (int n = m - 7; n <= m + 8; n++) if (sample_erase(n)) ok = 0;

      if (m >= 0) begin
        y_of.push_back(y);
        d_of.push_back(d);
        level_of.push_back(level);
        ok_of.push_back(ok);
      end

      w.data[8*i+:8] = 8'(y);
      w.dec[i] = d;

      if (ok) begin
        r.dc += difference;
        r.agc -= level_sign(level) * difference;
      end
      if (ok && ok_at(m - 1)) begin
        r.te += y * level_at(m - 1) - y_at(m - 1) * level;
        r.te_terms++;
      end

      sign = ok ? level_sign(difference) : 0;
      for (int j = 0; j < TAPS; j++) u.gradient[j] += sign * sample_x(m + 8 - j);
      u.g1_gradient += sign * s1;
      u.g2_gradient += sign * s2;
    end

    words.push_back(w);
    records.push_back(r);
    updates.push_back(u);
  endtask

  // compare the outputs of this cycle with the reference
  task automatic compare_cycle();
    bit want_word = (words.size() > 0 && words[0].cycle == cycle);
    bit want_record = (records.size() > 0 && records[0].cycle == cycle);
    bit want_wb = (writebacks.size() > 0 && writebacks[0].cycle == cycle);
    bit want_limit = (limit_cycles.size() > 0 && limit_cycles[0] == cycle);

    if (eq_valid !== want_word) begin
      errors++;
      if (errors < 20) $display("cycle %0d: eq_valid %b, expected %b", cycle, eq_valid, want_word);
    end
    if (want_word) begin
      word_t w = words.pop_front();
      checked_words++;
      if (eq_count !== 3'(w.count) || eq_data !== w.data || eq_dec !== w.dec || eq_sb !== w.sb ||
          eq_desc !== w.desc || evt_saturation !== w.saturated) begin
        errors++;
        if (errors < 20)
          $display(
              "cycle %0d: eq word %0d %h %b %h %h sat %b, expected %0d %h %b %h %h sat %b",
              cycle, eq_count, eq_data, eq_dec, eq_sb, eq_desc, evt_saturation, w.count, w.data,
              w.dec, w.sb, w.desc, w.saturated);
      end
      if (w.saturated) saturation_events++;
    end else if (evt_saturation) begin
      errors++;
      if (errors < 20) $display("cycle %0d: saturation event without a word", cycle);
    end

    if (te_valid !== want_record || dd_valid !== want_record) begin
      errors++;
      if (errors < 20) $display("cycle %0d: record valid %b %b, expected %b", cycle, te_valid,
                                dd_valid, want_record);
    end
    if (want_record) begin
      record_t r = records.pop_front();
      if (te_seq !== 3'(r.seq) || dd_seq !== 3'(r.seq) || $signed(te_error) !== 24'(r.te) ||
          te_count !== 3'(r.te_terms) || $signed(dd_dc_error) !== 13'(r.dc) ||
          $signed(dd_agc_error) !== 13'(r.agc)) begin
        errors++;
        if (errors < 20)
          $display("cycle %0d: record te %0d/%0d dc %0d agc %0d, expected %0d/%0d %0d %0d", cycle,
                   $signed(te_error), te_count, $signed(dd_dc_error), $signed(dd_agc_error), r.te,
                   r.te_terms, r.dc, r.agc);
      end
      if (r.te_terms > 0) checked_updates++;
    end

    if (wb_valid !== want_wb) begin
      errors++;
      if (errors < 20) $display("cycle %0d: wb_valid %b, expected %b", cycle, wb_valid, want_wb);
    end
    if (want_wb) begin
      wb_t w = writebacks.pop_front();
      checked_writebacks++;
      if (wb_seq !== 3'(w.seq) || wb_taps !== w.taps || wb_g1 !== w.g1 || wb_g2 !== w.g2) begin
        errors++;
        if (errors < 20)
          $display("cycle %0d: write-back %0d %h %h %h, expected %0d %h %h %h", cycle, wb_seq,
                   wb_taps, wb_g1, wb_g2, w.seq, w.taps, w.g1, w.g2);
      end
    end

    if (evt_adapt_limit !== want_limit) begin
      errors++;
      if (errors < 20) $display("cycle %0d: evt_adapt_limit %b, expected %b", cycle,
                                evt_adapt_limit, want_limit);
    end
    if (want_limit) begin
      void'(limit_cycles.pop_front());
      limit_events++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      reference_reset();
    end else begin
      compare_cycle();
      reference_cycle();
    end
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $display("FAIL tb_equalizer: cycle watchdog");
      $finish;
    end
  end

  // stimulus: a synthetic channel through a short response, with sectors,
  // erasure bursts, gaps and random coefficients
  int bits[$];
  int erase_left = 0;

  task automatic randomize_zones(bit wild);
    for (int zone = 0; zone < 4; zone++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        int value;
        if (wild) value = int'($urandom_range(4095)) - 2048;
        else if (tap == 8) value = 800 + int'($urandom_range(400));
        else if (tap == 7 || tap == 9) value = int'($urandom_range(300)) - 150;
        else value = int'($urandom_range(80)) - 40;
        zone_taps[192*zone+12*tap+:12] = 12'(value);
      end
      zone_g1[8*zone+:8] = wild ? 8'($urandom) : 8'(int'($urandom_range(80)) - 16);
      zone_g2[8*zone+:8] = wild ? 8'($urandom) : 8'(int'($urandom_range(40)) - 20);
      zone_eq_tap_shift[5*zone+:5] = 5'(wild ? $urandom_range(31) : 4 + $urandom_range(8));
      // the leakage keeps the taps off their range, so the clamps are reached through the target
      zone_eq_target_shift[5*zone+:5] = 5'(wild ? $urandom_range(3) : 4 + $urandom_range(8));
    end
  endtask

  function automatic int channel_sample();
    int value;
    bits.push_back($urandom_range(1) ? 1 : -1);
    if (bits.size() > 3) void'(bits.pop_front());
    value = 40 * bits[bits.size()-1];
    if (bits.size() > 1) value += 28 * bits[bits.size()-2];
    if (bits.size() > 2) value += 6 * bits[bits.size()-3];
    value += int'($urandom_range(24)) - 12;
    return (value > 127) ? 127 : (value < -128) ? -128 : value;
  endfunction

  task automatic drive_word(logic [21:0] sb, bit track, int erase_rate);
    int count = 4;
    int pick = $urandom_range(99);
    if (pick < 8) count = 3;
    else if (pick < 16) count = 5;
    tr_valid = 1'b1;
    tr_count = 3'(count);
    tr_sb = sb;
    tr_data = 40'($urandom) << 8 | 40'($urandom);
    tr_erase = 5'($urandom);
    tr_track = 5'($urandom);
    for (int i = 0; i < count; i++) begin
      if (erase_left == 0 && $urandom_range(999) < erase_rate) erase_left = 1 + $urandom_range(12);
      tr_data[8*i+:8] = 8'(channel_sample());
      tr_erase[i] = erase_left > 0;
      tr_track[i] = track;
      if (erase_left > 0) erase_left--;
    end
    @(negedge clk);
    tr_valid = 1'b0;
    tr_data  = 40'($urandom) << 8 | 40'($urandom);
    tr_sb    = 22'($urandom);
    tr_count = 3'($urandom);
  endtask

  // one erased lane between kept ones, so a decision follows a 1 and an erasure
  task automatic drive_isolated_erasure(logic [21:0] sb);
    tr_valid = 1'b1;
    tr_count = 3'd4;
    tr_sb = sb;
    tr_track = 5'b01111;
    tr_erase = 5'b00100;
    for (int i = 0; i < 4; i++) tr_data[8*i+:8] = 8'(channel_sample());
    tr_data[39:32] = 8'($urandom);
    @(negedge clk);
    tr_valid = 1'b0;
    tr_erase = '0;
  endtask

  // a zone whose only nonzero tap sits one code below the top of its range and
  // climbs by one fraction step per update until the working value reaches its maximum
  task automatic drive_climb(int index);
    logic [21:0] fields = {8'($urandom), 2'd3, 3'(index), 9'd0};
    for (int tap = 0; tap < TAPS; tap++) zone_taps[192*3+12*tap+:12] = 12'(tap == 0 ? 2047 : 0);
    zone_g1[8*3+:8] = 8'd0;
    zone_g2[8*3+:8] = 8'd0;
    zone_eq_tap_shift[5*3+:5] = 5'd31;
    cfg_eq_adapt_taps   = 1'b1;
    cfg_eq_adapt_target = 1'b0;
    cfg_eq_freeze       = 1'b0;
    for (int k = 0; k < 4300; k++) begin
      tr_valid = 1'b1;
      tr_count = 3'd4;
      tr_sb    = fields | (k == 0 ? 22'h1 : 22'h0);
      tr_track = k >= 8 ? 5'b11111 : 5'b00000;
      tr_erase = '0;
      tr_data  = {8'd0, 8'd15, 8'd15, 8'd15, 8'd15};
      @(negedge clk);
    end
    tr_valid = 1'b0;
    drive_word(fields | 22'h2, 1'b0, 0);
    for (int k = 0; k < 8; k++) drive_word(fields, 1'b0, 0);
  endtask

  task automatic drive_sector(int index);
    int words = 20 + $urandom_range(300);
    int acquire = 4 + $urandom_range(20);
    logic [2:0] seq = 3'(index);
    logic [1:0] zone = 2'($urandom);
    logic [7:0] tag = 8'($urandom);
    logic [21:0] fields = {tag, zone, seq, 9'd0};
    int erase_rate = ($urandom_range(3) == 0) ? 6 : 0;
    bit wild = ($urandom_range(7) == 0);

    randomize_zones(wild);
    cfg_eq_adapt_taps   = $urandom_range(3) != 0;
    cfg_eq_adapt_target = $urandom_range(3) != 0;
    drive_word(fields | 22'h1, 1'b0, erase_rate);
    randomize_zones(wild);
    for (int k = 1; k < words; k++) begin
      if ($urandom_range(15) == 0) cfg_eq_freeze = $urandom_range(2) == 0;
      cfg_eq_adapt_taps   = 1'($urandom);
      cfg_eq_adapt_target = 1'($urandom);
      drive_word(fields, k >= acquire, erase_rate);
    end
    cfg_eq_freeze = 1'b0;
    drive_word(fields | 22'h2, 1'b0, erase_rate);
    // flush and gap, sometimes with bubbles
    for (int k = 0; k < 4 + $urandom_range(20); k++) begin
      if ($urandom_range(4) == 0) @(negedge clk);
      else drive_word(fields, 1'b0, 0);
    end
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    randomize_zones(1'b0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    // words right after the release
    for (int k = 0; k < 6; k++) drive_word(22'($urandom) & 22'h3ffc00, 1'b0, 0);
    drive_climb(7);
    for (int s = 0; s < SECTORS; s++) begin
      if (s == RESET_SECTOR) begin
        // reset in the middle of traffic with an EOS word in every stage, then a
        // word in the first cycle after it
        for (int k = 0; k < 30; k++) drive_word(22'h2, 1'b1, 0);
        rst_n = 1'b0;
        drive_word(22'h2, 1'b1, 0);
        drive_word(22'h2, 1'b1, 0);
        rst_n = 1'b1;
        // before the first commit: the reset target decides, and an EOS word of
        // SEQ 0 gives a record of the reset working set
        for (int k = 0; k < 6; k++) drive_word(22'h0, 1'b1, 0);
        for (int k = 0; k < 4; k++) drive_isolated_erasure(22'h0);
        drive_word(22'h2, 1'b1, 0);
        for (int k = 0; k < 12; k++) drive_word(22'h0, 1'b0, 0);
      end
      drive_sector(s);
    end
    repeat (20) @(negedge clk);
    $display("tb_equalizer: %0d words, %0d records with timing terms, %0d write-backs, %0d saturation and %0d limit events",
             checked_words, checked_updates, checked_writebacks, saturation_events, limit_events);
    if (checked_words < 10000 || checked_writebacks < 40 || limit_events == 0 || saturation_events == 0)
    begin
      errors++;
      $display("tb_equalizer: too little coverage");
    end
    if (errors == 0) $display("PASS tb_equalizer");
    else $display("FAIL tb_equalizer: %0d errors", errors);
    $finish;
  end

endmodule
