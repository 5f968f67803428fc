// unit testbench of wrc_noise_stats with a reference written from the noise statistics chapter
module tb_noise_stats;

  localparam int PATTERNS = 8;
  localparam int MAX_BITS = 4096;
  localparam int REPORT_DELAY = 12;
  localparam int SLOTS = 3;
  // decisions of a bit come no earlier than this after the word that completes its line
  localparam int LINE_LEAD = 24;

  // sideband positions of the framer stream
  localparam int SB_SOS = 0;
  localparam int SB_EOS = 1;
  localparam int SB_HEAD = 2;
  localparam int SB_CWS = 3;
  localparam int SB_CWE = 4;
  localparam int SB_TAIL = 5;
  localparam int SB_ABORT = 6;
  localparam int SB_SEQ = 9;
  localparam int SB_ZONE = 12;
  localparam int SB_TAG = 14;

  logic clk = 0;
  logic rst_n = 0;
  int cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic         fr_valid = 0;
  logic [ 31:0] fr_data = '0;
  logic [ 21:0] fr_sb = '0;
  logic [ 35:0] fr_desc = '0;
  logic         ns_valid = 0;
  logic [  3:0] ns_dec = '0;
  logic [  3:0] ns_keep = '0;
  logic         ns_first = 0;
  logic         ns_last = 0;
  logic [  7:0] ns_tag = '0;
  logic         evt_pool_exhausted = 0;
  logic         sos_pulse = 0;
  logic [  2:0] sos_seq = '0;
  logic [319:0] zone_np_p1 = '0;
  logic [319:0] zone_np_p2 = '0;
  logic [223:0] zone_np_var = '0;
  logic         cfg_ns_freeze = 0;
  logic [ 11:0] zone_ns_fine_step = {4{3'd2}};
  logic [ 11:0] zone_ns_coarse_step = {4{3'd4}};
  logic [  3:0] zone_ns_coarse = '0;
  logic [ 11:0] zone_ns_epoch = '0;
  logic [  3:0] cfg_ns_var_shift = 4'd8;
  logic [  3:0] cfg_ns_snr_margin = 4'd4;

  wire          wb_valid;
  wire  [  2:0] wb_seq;
  wire  [ 79:0] wb_p1;
  wire  [ 79:0] wb_p2;
  wire  [ 55:0] wb_var;
  wire          stat_valid;
  wire  [  2:0] stat_seq;
  wire  [  1:0] stat_zone;
  wire  [ 15:0] stat_snr;
  wire  [ 16:0] stat_bits;
  wire  [191:0] stat_mse;
  wire          evt_done;
  wire          evt_discard;
  wire          evt_withheld;
  wire          evt_reused;

  // sample buffer, with replay reads competing for its port
  wire          rb_valid;
  wire          rb_ready;
  wire  [  1:0] rb_slot;
  wire  [ 10:0] rb_word;
  wire          rb_data_valid;
  wire  [255:0] rb_data;
  wire  [  1:0] wr_slot;
  logic [  1:0] rd_valid = '0;
  logic [  3:0] rd_slot = '0;
  logic [ 21:0] rd_word = '0;
  wire  [  1:0] rd_ready;

  wrc_sample_buffer buffer (
      .clk               (clk),
      .rst_n             (rst_n),
      .fr_valid          (fr_valid),
      .fr_data           (fr_data),
      .fr_sb             (fr_sb),
      .fr_desc           (fr_desc),
      .snap_valid        (1'b0),
      .snap_ok           (1'b0),
      .snap_set          (4'd0),
      .pin_valid         (),
      .pin_set           (),
      .unpin_mask        (),
      .overflow_valid    (1'b0),
      .overflow_take     (6'd0),
      .lookup_valid      (1'b0),
      .lookup_tag        (8'd0),
      .lookup_hit        (),
      .lookup_slot       (),
      .lookup_refused    (),
      .reserve_clear     (1'b0),
      .lock_valid        (1'b0),
      .lock_slot         (2'd0),
      .unlock_valid      (1'b0),
      .slot_state        (),
      .slot_locked       (),
      .slot_reserved     (),
      .slot_age          (),
      .slot_tag          (),
      .slot_length       (),
      .slot_start        (),
      .slot_set          (),
      .slot_superseded   (),
      .rd_valid          (rd_valid),
      .rd_slot           (rd_slot),
      .rd_word           (rd_word),
      .rd_ready          (rd_ready),
      .rd_data_valid     (),
      .rd_data           (),
      .rb_valid          (rb_valid),
      .rb_ready          (rb_ready),
      .rb_slot           (rb_slot),
      .rb_word           (rb_word),
      .rb_data_valid     (rb_data_valid),
      .rb_data           (rb_data),
      .wr_slot           (wr_slot),
      .wr_take           (),
      .evt_slot_lost     (),
      .evt_not_replayable()
  );

  wrc_noise_stats dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .fr_valid          (fr_valid),
      .fr_data           (fr_data),
      .fr_sb             (fr_sb),
      .fr_desc           (fr_desc),
      .ns_valid          (ns_valid),
      .ns_dec            (ns_dec),
      .ns_keep           (ns_keep),
      .ns_first          (ns_first),
      .ns_last           (ns_last),
      .ns_tag            (ns_tag),
      .evt_pool_exhausted(evt_pool_exhausted),
      .sos_pulse         (sos_pulse),
      .sos_seq           (sos_seq),
      .zone_np_p1        (zone_np_p1),
      .zone_np_p2        (zone_np_p2),
      .zone_np_var       (zone_np_var),
      .cfg_ns_freeze     (cfg_ns_freeze),
      .zone_ns_fine_step (zone_ns_fine_step),
      .zone_ns_coarse_step(zone_ns_coarse_step),
      .zone_ns_coarse    (zone_ns_coarse),
      .zone_ns_epoch     (zone_ns_epoch),
      .cfg_ns_var_shift  (cfg_ns_var_shift),
      .cfg_ns_snr_margin (cfg_ns_snr_margin),
      .rb_valid          (rb_valid),
      .rb_ready          (rb_ready),
      .rb_slot           (rb_slot),
      .rb_word           (rb_word),
      .rb_data_valid     (rb_data_valid),
      .rb_data           (rb_data),
      .wr_slot           (wr_slot),
      .wb_valid          (wb_valid),
      .wb_seq            (wb_seq),
      .wb_p1             (wb_p1),
      .wb_p2             (wb_p2),
      .wb_var            (wb_var),
      .stat_valid        (stat_valid),
      .stat_seq          (stat_seq),
      .stat_zone         (stat_zone),
      .stat_snr          (stat_snr),
      .stat_bits         (stat_bits),
      .stat_mse          (stat_mse),
      .evt_done          (evt_done),
      .evt_withheld      (evt_withheld),
      .evt_discard       (evt_discard),
      .evt_reused        (evt_reused)
  );

  // one sector of the stimulus
  typedef struct {
    int          zone;
    int          seq;
    int          tag;
    int          g1;
    int          g2;
    int          state;
    int          length;
    int          last_bit;
    bit          abort;
    bit          drop;
    int          history[2];
    logic [7:0]  sample[MAX_BITS+64];
    bit          decision[MAX_BITS];
    // taken at the sector start by the monitor
    int          p1[PATTERNS];
    int          p2[PATTERNS];
    int          var_code[PATTERNS];
    bit          freeze;
    int          step;
    int          shift;
    int          margin;
    int          epoch;
  } sector_t;

  typedef struct {
    bit          record;
    bit          status;
    bit          discard;
    int          seq;
    int          zone;
    int          margin;
    int          epoch;
    int          take;
    int          p1[PATTERNS];
    int          p2[PATTERNS];
    int          var_code[PATTERNS];
    longint      mse[PATTERNS];
    int          snr;
    int          bits;
  } report_t;

  sector_t sectors[$];
  int errors = 0;
  int checks = 0;
  int reports_seen = 0;
  int records_seen = 0;
  int reused_seen = 0;
  int commits_moved = 0;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // reference arithmetic
  function automatic longint floor_shift(longint value, int shift);
    return value >>> shift;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic int sign(longint value);
    return value > 0 ? 1 : (value < 0 ? -1 : 0);
  endfunction

  function automatic int reference_log(longint value);
    int table_value[32] = '{1, 2, 3, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21,
                            22, 23, 24, 25, 25, 26, 27, 28, 29, 29, 30, 31, 32};
    int top = -1;
    longint fraction;
    if (value == 0) return 0;
    for (int b = 0; b < 40; b++) if (value[b]) top = b;
    if (top >= 5) fraction = (value >> (top - 5)) & 31;
    else fraction = (value << (5 - top)) & 31;
    return 32 * top + table_value[fraction];
  endfunction

  function automatic int code_of(longint state);
    return int'(clamp(floor_shift(state + 128, 8), -512, 511));
  endfunction

  function automatic longint variance_of(int code);
    int mantissa[8] = '{256, 279, 304, 332, 362, 395, 431, 470};
    return longint'(mantissa[code % 8]) << (code / 8);
  endfunction

  function automatic int level_of(int a0, int a1, int a2, int g1, int g2);
    return 64 * (2 * a0 - 1) + g1 * (2 * a1 - 1) + g2 * (2 * a2 - 1);
  endfunction

  function automatic report_t reference(sector_t s);
    report_t r;
    int bits_received = s.abort ? s.last_bit + 1 : s.length;
    int count = bits_received < s.length ? bits_received : s.length;
    int blocks = (count + 63) / 64;
    // index 0 holds the state after the previous block, index 1 the one before
    longint q1[2][PATTERNS];
    longint q2[2][PATTERNS];
    longint v[2][PATTERNS];
    longint se = 0;
    longint si = 0;
    int used_bits = 0;
    int s_use = s.shift < 7 ? 7 : s.shift;
    for (int c = 0; c < PATTERNS; c++) begin
      for (int h = 0; h < 2; h++) begin
        q1[h][c] = longint'(s.p1[c]) * 256;
        q2[h][c] = longint'(s.p2[c]) * 256;
        v[h][c]  = variance_of(s.var_code[c]);
      end
    end
    for (int b = 0; b < blocks; b++) begin
      longint s1[PATTERNS];
      longint s2[PATTERNS];
      longint x[PATTERNS];
      longint n[PATTERNS];
      foreach (s1[c]) begin
        s1[c] = 0;
        s2[c] = 0;
        x[c]  = 0;
        n[c]  = 0;
      end
      for (int k = 64 * b; k < 64 * b + 64 && k < count; k++) begin
        int a[5];
        int y[3];
        longint e[3];
        int c;
        longint w;
        longint rounded;
        for (int j = 0; j < 5; j++) begin
          int bit_index = k - j;
          a[j] = bit_index >= 0 ? s.decision[bit_index] : (s.state >> (-bit_index - 1)) & 1;
        end
        for (int j = 0; j < 3; j++) begin
          int bit_index = k - j;
          y[j] = bit_index >= 0 ? $signed(s.sample[bit_index]) : s.history[bit_index+2];
        end
        if (y[0] == -128 || y[1] == -128 || y[2] == -128) continue;
        for (int j = 0; j < 3; j++)
        e[j] = 2 * y[j] - level_of(a[j], a[j+1], a[j+2], s.g1, s.g2);
        c = a[0] + 2 * a[1] + 4 * a[2];
        w = 256 * e[0] - longint'(code_of(q1[1][c])) * e[1] - longint'(code_of(q2[1][c])) * e[2];
        rounded = clamp(floor_shift(w + 128, 8), -1023, 1023);
        s1[c] += sign(w) * sign(e[1]);
        s2[c] += sign(w) * sign(e[2]);
        x[c] += rounded * rounded;
        n[c] += 1;
        se += e[0] * e[0];
        si += longint'(level_of(a[0], a[1], a[2], s.g1, s.g2)) ** 2;
        used_bits++;
      end
      for (int c = 0; c < PATTERNS; c++) begin
        longint q1_new = q1[0][c];
        longint q2_new = q2[0][c];
        longint v_new = v[0][c];
        if (!s.freeze) begin
          q1_new = clamp(q1[0][c] + s1[c] * (1 << s.step), -131072, 131071);
          q2_new = clamp(q2[0][c] + s2[c] * (1 << s.step), -131072, 131071);
          v_new  = clamp(v[0][c] + floor_shift(64 * x[c] - n[c] * v[1][c], s_use), 0, 16777215);
        end
        q1[1][c] = q1[0][c];
        q2[1][c] = q2[0][c];
        v[1][c]  = v[0][c];
        q1[0][c] = q1_new;
        q2[0][c] = q2_new;
        v[0][c]  = v_new;
      end
    end
    r.seq = s.seq;
    r.zone = s.zone;
    r.margin = s.margin;
    r.epoch = s.epoch;
    r.discard = s.abort;
    r.status = !s.abort;
    r.record = !s.abort && !s.freeze;
    for (int c = 0; c < PATTERNS; c++) begin
      r.p1[c] = code_of(q1[0][c]);
      r.p2[c] = code_of(q2[0][c]);
      r.var_code[c] = int'(clamp(floor_shift(reference_log(v[0][c]) - 254, 2), 0, 127));
      r.mse[c] = v[0][c];
    end
    r.snr = int'(floor_shift(1541 * longint'(reference_log(si) - reference_log(se)) + 512, 10));
    r.bits = used_bits;
    return r;
  endfunction

  // stimulus
  int seed = 1;
  int seq_count = 0;
  int words_sent[$];
  bit eos_sent[$];
  report_t expected[$];
  int expected_due[$];
  bit running = 0;

  // the cycle in which each line of a sector was completed, and the sector's place in the
  // slot rotation of the sample buffer since reset
  int line_cycle[int][int];
  int eos_cycle[int];
  int rotation[int];
  int rotation_count = 0;
  int lost_seen = 0;
  int pause_sector = -1;

  // the line of a later sector in the same slot overwrote this one before the beat
  function automatic bit overwritten(int index, int line, int beat_cycle);
    int later = index + SLOTS;
    if (!rotation.exists(later) || rotation[later] != rotation[index] + SLOTS) return 0;
    if (line_cycle[later].exists(line) && line_cycle[later][line] < beat_cycle) return 1;
    return eos_cycle.exists(later) && eos_cycle[later] < beat_cycle;
  endfunction

  // running snr estimate of each zone, from the reports
  int estimate[4];
  int estimate_epoch[4];
  bit estimate_known[4];
  int withheld_seen = 0;
  int epoch_changes_seen = 0;

  function automatic int clip_sample(int value);
    return value > 127 ? 127 : (value < -127 ? -127 : value);
  endfunction

  function automatic sector_t make_sector(int length, bit abort, bit drop, int erase_percent,
                                          int noise);
    sector_t s;
    s.zone = $urandom_range(0, 3);
    s.tag = $urandom_range(0, 255);
    s.g1 = $urandom_range(0, 1) ? $urandom_range(0, 40) : -$urandom_range(0, 128);
    s.g2 = $urandom_range(0, 127) - 64;
    if ($urandom_range(0, 7) == 0) begin
      s.g1 = $urandom_range(0, 1) ? 127 : -128;
      s.g2 = $urandom_range(0, 1) ? 127 : -128;
    end
    s.state = $urandom_range(0, 15);
    s.length = length;
    s.abort = abort;
    s.drop = drop;
    s.last_bit = abort ? $urandom_range(0, length + 62) : length + 63;
    for (int k = 0; k < MAX_BITS; k++) s.decision[k] = $urandom_range(0, 1);
    for (int k = -2; k < length + 64; k++) begin
      int a0 = k >= 0 && k < MAX_BITS ? s.decision[k] : (k < 0 ? (s.state >> (-k - 1)) & 1 : 0);
      int a1 = k - 1 >= 0 && k - 1 < MAX_BITS ? s.decision[k-1] : (s.state >> (-(k - 1) - 1)) & 1;
      int a2 = k - 2 >= 0 && k - 2 < MAX_BITS ? s.decision[k-2] : (s.state >> (-(k - 2) - 1)) & 1;
      int ideal = level_of(a0, a1, a2, s.g1, s.g2) / 2;
      int value = clip_sample(ideal + $urandom_range(0, 2 * noise) - noise);
      if ($urandom_range(0, 99) < erase_percent) value = -128;
      if ($urandom_range(0, 199) == 0) value = $urandom_range(0, 1) ? 127 : -127;
      if (k < 0) s.history[k+2] = value;
      else s.sample[k] = 8'(value);
    end
    return s;
  endfunction

  // sector starts at the front end take the seq values in turn, and each is logged
  int start_cycle[$];
  int start_seq[$];
  int take_cycle[int];

  always @(posedge clk) begin
    if (rst_n && sos_pulse) begin
      start_cycle.push_back(cycle);
      start_seq.push_back(sos_seq);
    end
  end

  task automatic next_start(output int seq);
    seq = seq_count;
    seq_count = (seq_count + 1) % 8;
    sos_pulse = 1;
    sos_seq = 3'(seq);
  endtask

  // read-gate pulses that fall before bit 0 start a sector that never reaches the unit
  task automatic short_starts(int count);
    int seq;
    for (int n = 0; n < count; n++) begin
      repeat ($urandom_range(0, 2)) @(negedge clk);
      next_start(seq);
      @(negedge clk);
      sos_pulse = 0;
    end
  endtask

  function automatic bit seq_restarted(int seq, int from, int to);
    for (int i = 0; i < start_cycle.size(); i++)
    if (start_seq[i] == seq && start_cycle[i] >= from && start_cycle[i] <= to) return 1;
    return 0;
  endfunction

  // the register fields are committed two cycles after the sos word, like the detector bank's set
  int commit_index = -1;
  int commit_cycle = -1;

  always @(posedge clk) begin : p_commit
    sector_t s;
    int step;
    bit moved;
    if (rst_n && commit_index >= 0 && cycle == commit_cycle) begin
      s = sectors[commit_index];
      moved = 0;
      for (int c = 0; c < PATTERNS; c++) begin
        if (s.var_code[c] != zone_np_var[7*(8*s.zone+c)+:7]) moved = 1;
        s.p1[c] = $signed(zone_np_p1[10*(8*s.zone+c)+:10]);
        s.p2[c] = $signed(zone_np_p2[10*(8*s.zone+c)+:10]);
        s.var_code[c] = zone_np_var[7*(8*s.zone+c)+:7];
      end
      s.freeze = cfg_ns_freeze;
      step = zone_ns_coarse[s.zone] ? zone_ns_coarse_step[3*s.zone+:3] :
          zone_ns_fine_step[3*s.zone+:3];
      s.step = step;
      s.shift = cfg_ns_var_shift;
      s.margin = cfg_ns_snr_margin;
      s.epoch = zone_ns_epoch[3*s.zone+:3];
      sectors[commit_index] = s;
      commits_moved += moved;
      commit_index = -1;
    end
  end

  // steps and gear of every zone, and now and then a new epoch for one of them
  task automatic set_gear_fields();
    int zone = $urandom_range(0, 3);
    zone_ns_fine_step = 12'($urandom);
    zone_ns_coarse_step = 12'($urandom);
    zone_ns_coarse = 4'($urandom);
    if ($urandom_range(0, 4) == 0) zone_ns_epoch[3*zone+:3] = zone_ns_epoch[3*zone+:3] + 3'd1;
  endtask

  task automatic set_zone_fields();
    for (int i = 0; i < 32; i++) begin
      zone_np_p1[10*i+:10] = 10'($urandom_range(0, 1023));
      zone_np_p2[10*i+:10] = 10'($urandom_range(0, 1023));
      zone_np_var[7*i+:7]  = 7'($urandom_range(0, 127));
      if ($urandom_range(0, 3) != 0) begin
        zone_np_p1[10*i+:10] = 10'($urandom_range(0, 160) - 80);
        zone_np_p2[10*i+:10] = 10'($urandom_range(0, 80) - 40);
        zone_np_var[7*i+:7]  = 7'($urandom_range(40, 70));
      end
    end
  endtask

  function automatic logic [7:0] word_sample(sector_t s, int bit_index);
    if (bit_index > s.last_bit) return 8'h80;
    if (bit_index == -2) return 8'(s.history[0]);
    if (bit_index == -1) return 8'(s.history[1]);
    if (bit_index < 0) return 8'($urandom_range(0, 255));
    return s.sample[bit_index];
  endfunction

  task automatic drive_sector(int index);
    sector_t s = sectors[index];
    int words = 9 + s.last_bit / 4;
    for (int k = 0; k < words; k++) begin
      int first_bit = 4 * k - 32;
      logic [21:0] sb = '0;
      while ($urandom_range(0, 3) == 0) @(negedge clk);
      if (k == 0) begin
        rotation[index] = rotation_count;
        rotation_count++;
        if ($urandom_range(0, 1)) set_zone_fields();
        cfg_ns_freeze = $urandom_range(0, 5) == 0;
        set_gear_fields();
        cfg_ns_var_shift = 4'($urandom_range(0, 15));
        cfg_ns_snr_margin = $urandom_range(0, 3) == 0 ? 4'($urandom_range(0, 15)) : 4'd4;
        // the values at the sos word, to count the sectors whose commit sees a later change
        for (int c = 0; c < PATTERNS; c++) s.var_code[c] = zone_np_var[7*(8*s.zone+c)+:7];
        next_start(s.seq);
        sectors[index] = s;
        commit_index = index;
        commit_cycle = cycle + 2;
      end
      if (k == 8) take_cycle[index] = cycle;
      sb[SB_SOS] = (k == 0);
      sb[SB_HEAD] = (k < 8);
      sb[SB_CWS] = (k == 8);
      if (s.abort && s.last_bit < s.length - 1) sb[SB_CWE] = (k == words - 1);
      else sb[SB_CWE] = (first_bit <= s.length - 1) && (s.length - 1 <= first_bit + 3);
      sb[SB_TAIL] = (first_bit >= s.length);
      sb[SB_ABORT] = s.abort && (k == words - 1);
      sb[SB_EOS] = (k == words - 1);
      sb[SB_SEQ+:3] = 3'(s.seq);
      sb[SB_ZONE+:2] = 2'(s.zone);
      sb[SB_TAG+:8] = 8'(s.tag);
      fr_valid = 1;
      fr_sb = sb;
      fr_desc = {4'(s.state), 16'(s.length), 8'(s.g2), 8'(s.g1)};
      for (int i = 0; i < 4; i++) fr_data[8*i+:8] = word_sample(s, first_bit + i);
      if (k % 8 == 7 || k == words - 1) line_cycle[index][k/8] = cycle;
      if (k == words - 1) eos_cycle[index] = cycle;
      @(negedge clk);
      fr_valid = 0;
      fr_sb = '0;
      sos_pulse = 0;
      // words between valid ones carry no meaning
      fr_data = $urandom();
      // the loader drops the sector two cycles after its start word
      if (k == 0 && s.drop) begin
        @(negedge clk);
        evt_pool_exhausted = 1;
        @(negedge clk);
        evt_pool_exhausted = 0;
      end
      if ($urandom_range(0, 3) == 0) zone_np_var = ~zone_np_var;
      if ($urandom_range(0, 3) == 0) begin
        zone_ns_coarse = ~zone_ns_coarse;
        zone_ns_epoch = ~zone_ns_epoch;
      end
      words_sent[index] = k + 1;
    end
    eos_sent[index] = 1;
  endtask

  task automatic drive_decisions(int index);
    sector_t s;
    int count;
    int beats;
    bit lost = 0;
    while (words_sent[index] == 0) @(negedge clk);
    s = sectors[index];
    count = s.abort && s.last_bit < s.length - 1 ? s.last_bit + 1 : s.length;
    beats = (count + 3) / 4;
    for (int k = 0; k < beats; k++) begin
      int line = 1 + k / 8;
      while (!((line_cycle[index].exists(line) && cycle >= line_cycle[index][line] + LINE_LEAD) ||
               (eos_cycle.exists(index) && cycle >= eos_cycle[index] + LINE_LEAD)) ||
             (k == beats - 1 && !eos_sent[index]) || $urandom_range(0, 4) == 0)
      @(negedge clk);
      // a long pause, so that later sectors take the slots back
      if (k == 0 && index == pause_sector) repeat (1500) @(negedge clk);
      lost |= overwritten(index, line, cycle);
      ns_valid = 1;
      ns_first = (k == 0);
      ns_last = (k == beats - 1);
      ns_tag = 8'(s.tag);
      for (int i = 0; i < 4; i++) begin
        ns_keep[i] = (4 * k + i < count);
        ns_dec[i] = ns_keep[i] ? s.decision[4*k+i] : 1'($urandom_range(0, 1));
      end
      if (ns_last) begin
        report_t r = reference(sectors[index]);
        if (lost && !r.discard) begin
          r.discard = 1;
          r.status = 0;
          r.record = 0;
          lost_seen++;
        end
        r.take = take_cycle[index];
        expected.push_back(r);
        expected_due.push_back(cycle + REPORT_DELAY);
      end
      @(negedge clk);
      ns_valid = 0;
      ns_first = 0;
      ns_last = 0;
    end
  endtask

  logic [1:0] rd_ready_seen = '0;
  always @(posedge clk) rd_ready_seen <= rd_ready & rd_valid;

  // replay reads on both streams, at most two back to back and then one in 16 cycles
  for (genvar stream = 0; stream < 2; stream++) begin : g_replay
    initial begin
      forever begin
        @(negedge clk);
        if (rst_n && $urandom_range(0, 99) < 30) begin
          int burst = $urandom_range(0, 3) == 0 ? 2 : 1;
          for (int n = 0; n < burst; n++) begin
            rd_valid[stream] = 1;
            rd_slot[2*stream+:2] = 2'($urandom_range(0, 2));
            rd_word[11*stream+:11] = 11'($urandom_range(0, 1154));
            do @(negedge clk); while (!rd_ready_seen[stream]);
            rd_valid[stream] = 0;
          end
          repeat (16) @(negedge clk);
        end
      end
    end
  end

  // compare the outputs every cycle
  always @(negedge clk) begin
    if (running && rst_n) begin
      bit due;
      bit estimate_holds;
      bit withheld;
      bit reused;
      report_t r;
      due = expected_due.size() > 0 && expected_due[0] == cycle;
      if (!due) begin
        if (wb_valid || stat_valid || evt_done || evt_discard || evt_withheld || evt_reused)
          fail($sformatf("report with none expected in this cycle (next due %0d)", expected_due.size() ? expected_due[0] : -1));
      end else begin
        r = expected.pop_front();
        void'(expected_due.pop_front());
        estimate_holds = estimate_known[r.zone] && estimate_epoch[r.zone] == r.epoch;
        withheld = r.record && r.margin != 0 && estimate_holds &&
            r.snr < estimate[r.zone] - 8 * r.margin;
        if (withheld) begin
          r.record = 0;
          withheld_seen++;
        end
        // a start with the seq from the take to the cycle before the report replaces the sector
        reused = r.record && seq_restarted(r.seq, r.take, cycle - 1);
        if ($test$plusargs("trace"))
          $display("cycle %0d: report seq %0d taken %0d record %0d reused %0d, last start %0d seq %0d",
                   cycle, r.seq, r.take, r.record, reused,
                   start_cycle.size() ? start_cycle[start_cycle.size()-1] : -1,
                   start_seq.size() ? start_seq[start_seq.size()-1] : -1);
        if (reused) begin
          r.record = 0;
          reused_seen++;
        end
        checks++;
        if (evt_reused !== reused)
          fail($sformatf("seq %0d: reused event %0d, expected %0d", r.seq, evt_reused, reused));
        if (r.status && r.bits != 0) begin
          if (estimate_known[r.zone] && !estimate_holds) epoch_changes_seen++;
          estimate[r.zone] = estimate_holds ?
              estimate[r.zone] + int'(floor_shift(r.snr - estimate[r.zone], 2)) : r.snr;
          estimate_epoch[r.zone] = r.epoch;
          estimate_known[r.zone] = 1;
        end
        checks++;
        if (evt_withheld !== withheld)
          fail($sformatf("seq %0d: withheld event %0d, expected %0d", r.seq, evt_withheld, withheld));
        checks++;
        if (wb_valid !== r.record || stat_valid !== r.status || evt_done !== r.status ||
            evt_discard !== r.discard)
          fail($sformatf("seq %0d: flags record %0d status %0d discard %0d, expected %0d %0d %0d",
                         r.seq, wb_valid, stat_valid, evt_discard, r.record, r.status, r.discard));
        if (r.record) begin
          records_seen++;
          if (wb_seq !== 3'(r.seq)) fail($sformatf("record seq %0d, expected %0d", wb_seq, r.seq));
          for (int c = 0; c < PATTERNS; c++) begin
            checks += 3;
            if ($signed(wb_p1[10*c+:10]) !== r.p1[c])
              fail($sformatf("seq %0d p1[%0d] %0d, expected %0d", r.seq, c,
                             $signed(wb_p1[10*c+:10]), r.p1[c]));
            if ($signed(wb_p2[10*c+:10]) !== r.p2[c])
              fail($sformatf("seq %0d p2[%0d] %0d, expected %0d", r.seq, c,
                             $signed(wb_p2[10*c+:10]), r.p2[c]));
            if (int'(wb_var[7*c+:7]) !== r.var_code[c])
              fail($sformatf("seq %0d var[%0d] %0d, expected %0d", r.seq, c, wb_var[7*c+:7],
                             r.var_code[c]));
          end
        end
        if (r.status) begin
          reports_seen++;
          checks += 3;
          if (stat_seq !== 3'(r.seq)) fail($sformatf("status seq %0d, expected %0d", stat_seq, r.seq));
          if (stat_zone !== 2'(r.zone))
            fail($sformatf("seq %0d status zone %0d, expected %0d", r.seq, stat_zone, r.zone));
          if ($signed(stat_snr) !== r.snr)
            fail($sformatf("seq %0d snr %0d, expected %0d", r.seq, $signed(stat_snr), r.snr));
          if (int'(stat_bits) !== r.bits)
            fail($sformatf("seq %0d bits %0d, expected %0d", r.seq, stat_bits, r.bits));
          for (int c = 0; c < PATTERNS; c++) begin
            checks++;
            if (longint'(stat_mse[24*c+:24]) !== r.mse[c])
              fail($sformatf("seq %0d mse[%0d] %0d, expected %0d", r.seq, c, stat_mse[24*c+:24],
                             r.mse[c]));
          end
        end
      end
    end
  end

  task automatic run_sectors(int count, int min_length, int max_length, int erase_percent,
                             int pause = -1, bit short_pulses = 0);
    int first = sectors.size();
    pause_sector = pause < 0 ? -1 : first + pause;
    for (int i = 0; i < count; i++) begin
      bit abort = i != pause && $urandom_range(0, 5) == 0;
      bit drop = i != pause && !abort && $urandom_range(0, 7) == 0;
      int noise = $urandom_range(0, 3) == 0 ? 60 : $urandom_range(2, 20);
      // the framer sends codewords of at least 512 bits, only an abort cuts them shorter
      int low = abort ? min_length : (min_length < 512 ? 512 : min_length);
      int high = max_length < low ? low : max_length;
      sectors.push_back(make_sector(4 * $urandom_range(low / 4, high / 4), abort, drop,
                                    erase_percent, noise));
      words_sent.push_back(0);
      eos_sent.push_back(0);
    end
    fork
      begin
        for (int i = first; i < first + count; i++) begin
          drive_sector(i);
          // six or seven short sectors bring the seq round to this sector's, or one short of it
          if (short_pulses) short_starts($urandom_range(6, 7));
          repeat ($urandom_range(0, short_pulses ? 10 : 30)) @(negedge clk);
        end
      end
      begin
        for (int i = first; i < first + count; i++) if (!sectors[i].drop) drive_decisions(i);
      end
    join
    repeat (REPORT_DELAY + 4) @(negedge clk);
    checks++;
    if (expected.size() != 0) fail($sformatf("%0d reports never came", expected.size()));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    set_zone_fields();
    repeat (5) @(negedge clk);
    rst_n = 1;
    running = 1;

    // short and full-length sectors, aborts, drops, erasures, extreme samples
    run_sectors(30, 64, 700, 2);
    run_sectors(4, 1400, 2100, 0);
    // long runs
    run_sectors(3, 3600, 4000, 1);
    run_sectors(10, 512, 1200, 25);
    // decisions that come too late for the slot
    run_sectors(6, 512, 600, 0, 1);
    // short read-gate pulses between sectors, so a seq is taken again before its record leaves
    run_sectors(16, 512, 900, 0, -1, 1);

    // a reset in mid-traffic drops the sector in flight
    sectors.push_back(make_sector(800, 0, 0, 1, 10));
    words_sent.push_back(0);
    eos_sent.push_back(0);
    fork
      drive_sector(sectors.size() - 1);
      drive_decisions(sectors.size() - 1);
      begin
        repeat (180) @(negedge clk);
      end
    join_any
    disable fork;
    running = 0;
    rst_n = 0;
    fr_valid = 0;
    ns_valid = 0;
    ns_first = 0;
    ns_last = 0;
    expected.delete();
    expected_due.delete();
    estimate_known = '{default: 0};
    rotation_count = 0;
    seq_count = 0;
    sos_pulse = 0;
    commit_index = -1;
    start_cycle.delete();
    start_seq.delete();
    repeat (3) @(negedge clk);
    checks++;
    if (wb_valid || stat_valid || evt_done || evt_discard || evt_withheld || evt_reused)
      fail("report during reset");
    rst_n = 1;
    running = 1;
    run_sectors(12, 64, 900, 3);

    if (errors == 0 && reports_seen > 30 && records_seen > 20 && withheld_seen > 2 &&
        lost_seen > 0 && epoch_changes_seen > 0 && reused_seen > 2 && commits_moved > 2)
      $display(
          "PASS tb_noise_stats: %0d checks, %0d reports, %0d records, %0d withheld, %0d lost, %0d new epochs, %0d reused, %0d late commits",
          checks, reports_seen, records_seen, withheld_seen, lost_seen, epoch_changes_seen,
          reused_seen, commits_moved);
    else
      $display(
          "FAIL tb_noise_stats: %0d errors in %0d checks, %0d reports, %0d records, %0d withheld, %0d lost, %0d new epochs, %0d reused, %0d late commits",
          errors, checks, reports_seen, records_seen, withheld_seen, lost_seen, epoch_changes_seen,
          reused_seen, commits_moved);
    $finish;
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle > 400000) begin
      $display("FAIL tb_noise_stats: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

endmodule
