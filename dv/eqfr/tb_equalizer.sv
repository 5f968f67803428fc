module tb_equalizer;

  localparam int LANES = 4;
  localparam int TAPS = 16;
  localparam int CURSOR = 8;
  localparam int LATENCY = 6;
  localparam int SECTORS = 400;
  localparam int MAX_CYCLES = 200000;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         al_valid = 1'b0;
  logic [ 31:0] al_data = '0;
  logic [  3:0] al_erase = '0;
  logic [ 21:0] al_sb = '0;
  logic         eq_valid;
  logic [ 31:0] eq_data;
  logic [  3:0] eq_dec;
  logic [ 43:0] eq_error;
  logic [ 21:0] eq_sb;
  logic [ 35:0] eq_desc;
  logic [767:0] zone_taps = '0;
  logic [ 31:0] zone_g1 = '0;
  logic [ 31:0] zone_g2 = '0;
  logic         freeze = 1'b0;
  logic         wb_valid;
  logic [  2:0] wb_seq;
  logic [191:0] wb_taps;
  logic [  7:0] wb_g1;
  logic [  7:0] wb_g2;
  logic         evt_saturation;

  wrc_equalizer dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .al_valid      (al_valid),
      .al_data       (al_data),
      .al_erase      (al_erase),
      .al_sb         (al_sb),
      .eq_valid      (eq_valid),
      .eq_data       (eq_data),
      .eq_dec        (eq_dec),
      .eq_error      (eq_error),
      .eq_sb         (eq_sb),
      .eq_desc       (eq_desc),
      .zone_taps     (zone_taps),
      .zone_g1       (zone_g1),
      .zone_g2       (zone_g2),
      .freeze        (freeze),
      .wb_valid      (wb_valid),
      .wb_seq        (wb_seq),
      .wb_taps       (wb_taps),
      .wb_g1         (wb_g1),
      .wb_g2         (wb_g2),
      .evt_saturation(evt_saturation)
  );

  always #1 clk = ~clk;

  typedef struct {
    int          cycle;
    logic [31:0] data;
    logic [3:0]  dec;
    logic [43:0] error;
    logic [21:0] sb;
    logic [35:0] desc;
    logic        saturated;
  } word_t;

  typedef struct {
    int           cycle;
    logic [2:0]   seq;
    logic [191:0] taps;
    logic [7:0]   g1;
    logic [7:0]   g2;
  } wb_t;

  word_t expected[$];
  wb_t   expected_wb[$];

  int    errors = 0;
  bit    cut_active = 1'b0;
  int    words_checked = 0;
  int    decisions_one = 0;
  int    erased_checked = 0;
  int    saturated_checked = 0;
  int    wb_checked = 0;
  bit    freeze_plan[MAX_CYCLES];

  // model state of the sector being driven
  int    x[$];
  bit    erased[$];
  int    taps_now[TAPS];
  int    g1_now;
  int    g2_now;
  int    dec_history[2];

  // stimulus changes on the falling edge, cycle k is sampled by rising edge k
  int rising_edges = 0;
  always @(posedge clk) rising_edges <= rising_edges + 1;

  function automatic int now_cycle();
    return rising_edges;
  endfunction

  function automatic int sext(int value, int width);
    return (value >= (1 << (width - 1))) ? value - (1 << width) : value;
  endfunction

  function automatic int floor_div1024(longint value);
    return int'(value >>> 10);
  endfunction

  // one output word from the model, for input word w of the sector
  function automatic word_t model_word(int w, logic [21:0] sb, int drive_cycle);
    word_t result;
    result.cycle = drive_cycle + LATENCY;
    result.sb = sb & ((22'h1 << 0) | (22'h1 << 1) | (22'h7 << 9) | (22'h3 << 12) | (22'hff << 14));
    result.desc = {20'h0, 8'(g2_now), 8'(g1_now)};
    result.data = '0;
    result.dec = '0;
    result.error = '0;
    result.saturated = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      int position;
      int y;
      int decision;
      int s1;
      int s2;
      int error;
      bit lane_erased;
      position = 4 * (w - 2) + lane;
      lane_erased = (position < 0) || erased[position];
      s1 = 2 * dec_history[0] - 1;
      s2 = 2 * dec_history[1] - 1;
      if (lane_erased) begin
        y = -128;
        decision = 0;
        error = 0;
      end else begin
        longint accumulator = 0;
        int quotient;
        for (int tap = 0; tap < TAPS; tap++) begin
          int source = position + CURSOR - tap;
          if (source >= 0 && !erased[source]) accumulator += longint'(taps_now[tap]) * x[source];
        end
        quotient = floor_div1024(accumulator + 512);
        y = quotient;
        if (quotient > 127) y = 127;
        if (quotient < -127) y = -127;
        if (quotient > 127 || quotient < -127) result.saturated = 1'b1;
        decision = (2 * y - s1 * g1_now - s2 * g2_now >= 0) ? 1 : 0;
        error = 2 * y - 64 * (2 * decision - 1) - s1 * g1_now - s2 * g2_now;
        if (freeze_plan[drive_cycle+LATENCY-1]) error = 0;
      end
      dec_history[1] = dec_history[0];
      dec_history[0] = decision;
      result.data[8*lane+:8] = 8'(y);
      result.dec[lane] = decision[0];
      result.error[11*lane+:11] = 11'(error);
    end
    return result;
  endfunction

  // output monitor
  always @(posedge clk) begin
    int cycle;
    word_t want;
    wb_t want_wb;
    cycle = now_cycle();
    if (rst_n && eq_valid && cut_active) begin
      // words of the sector that the reset cuts
    end else if (rst_n && eq_valid) begin
      if (expected.size() == 0) begin
        $display("ERROR cycle %0d: eq word with nothing expected", cycle);
        errors++;
      end else begin
        want = expected.pop_front();
        if (want.cycle != cycle || want.data !== eq_data || want.dec !== eq_dec || want.error !== eq_error ||
            want.sb !== eq_sb || want.desc !== eq_desc || want.saturated !== evt_saturation) begin
          if (errors < 20) begin
            $display(
                "ERROR cycle %0d (expected %0d): data %h/%h dec %b/%b error %h/%h sb %h/%h desc %h/%h sat %b/%b",
                cycle, want.cycle, eq_data, want.data, eq_dec, want.dec, eq_error, want.error,
                eq_sb, want.sb, eq_desc, want.desc, evt_saturation, want.saturated);
          end
          errors++;
        end
        words_checked++;
        for (int lane = 0; lane < LANES; lane++) begin
          if (want.data[8*lane+:8] == 8'h80) erased_checked++;
          if (want.dec[lane]) decisions_one++;
        end
        if (want.saturated) saturated_checked++;
      end
    end else if (rst_n && evt_saturation) begin
      $display("ERROR cycle %0d: saturation event without a word", cycle);
      errors++;
    end
    if (rst_n && wb_valid) begin
      if (expected_wb.size() == 0) begin
        $display("ERROR cycle %0d: write-back with nothing expected", cycle);
        errors++;
      end else begin
        want_wb = expected_wb.pop_front();
        if (want_wb.cycle != cycle || want_wb.seq !== wb_seq || want_wb.taps !== wb_taps || want_wb.g1 !== wb_g1 ||
            want_wb.g2 !== wb_g2) begin
          $display("ERROR cycle %0d (expected %0d): write-back seq %0d/%0d", cycle, want_wb.cycle,
                   wb_seq, want_wb.seq);
          errors++;
        end
        wb_checked++;
      end
    end
  end

  always @(negedge clk) freeze = freeze_plan[now_cycle()];

  task automatic randomize_zones();
    for (int zone = 0; zone < 4; zone++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        int value;
        case ($urandom_range(
            3
        ))
          0: value = $urandom_range(4095);
          1: value = $urandom_range(256) - 128;
          default: value = (tap == CURSOR) ? 700 + $urandom_range(600) : $urandom_range(80) - 40;
        endcase
        zone_taps[12*(16*zone+tap)+:12] = 12'(value);
      end
      zone_g1[8*zone+:8] = 8'($urandom);
      zone_g2[8*zone+:8] = 8'($urandom);
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      al_valid = 1'b0;
      al_data  = 32'($urandom);
      al_erase = 4'($urandom);
      al_sb    = 22'($urandom);
      if ($urandom_range(7) == 0) randomize_zones();
    end
  endtask

  task automatic drive_sector(int words, logic [2:0] seq, logic [1:0] zone, logic [7:0] tag,
                              int erase_rate);
    x.delete();
    erased.delete();
    dec_history[0] = 0;
    dec_history[1] = 0;
    for (int w = 0; w < words; w++) begin
      logic [31:0] data;
      logic [3:0] erase;
      logic [21:0] sb;
      word_t want;
      while ($urandom_range(4) == 0) idle(1);
      @(negedge clk);
      if ($urandom_range(3) == 0) randomize_zones();
      for (int lane = 0; lane < LANES; lane++) begin
        int value;
        case ($urandom_range(
            9
        ))
          0: value = 127;
          1: value = -128;
          default: value = int'($urandom_range(200)) - 100;
        endcase
        data[8*lane+:8] = 8'(value);
        erase[lane] = ($urandom_range(99) < erase_rate);
        x.push_back(value);
        erased.push_back(erase[lane]);
      end
      sb = 22'($urandom);
      sb[0] = (w == 0);
      sb[1] = (w == words - 1);
      sb[11:9] = seq;
      sb[13:12] = zone;
      sb[21:14] = tag;
      if (w == 0) begin
        for (int tap = 0; tap < TAPS; tap++)
        taps_now[tap] = sext(int'(zone_taps[12*(16*zone+tap)+:12]), 12);
        g1_now = sext(int'(zone_g1[8*zone+:8]), 8);
        g2_now = sext(int'(zone_g2[8*zone+:8]), 8);
      end
      want = model_word(w, sb, now_cycle());
      expected.push_back(want);
      if (w == words - 1) begin
        wb_t record;
        record.cycle = now_cycle() + 1;
        record.seq   = seq;
        for (int tap = 0; tap < TAPS; tap++) record.taps[12*tap+:12] = 12'(taps_now[tap]);
        record.g1 = 8'(g1_now);
        record.g2 = 8'(g2_now);
        expected_wb.push_back(record);
      end
      al_valid = 1'b1;
      al_data  = data;
      al_erase = erase;
      al_sb    = sb;
    end
    @(negedge clk);
    al_valid = 1'b0;
  endtask

  initial begin
    int seq = 0;
    int words;
    for (int i = 0; i < MAX_CYCLES; i++) freeze_plan[i] = ($urandom_range(9) == 0);
    randomize_zones();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int sector = 0; sector < SECTORS; sector++) begin
      case ($urandom_range(
          9
      ))
        0: words = 1;
        1: words = 2 + $urandom_range(2);
        2: words = 60 + $urandom_range(60);
        default: words = 5 + $urandom_range(30);
      endcase
      drive_sector(words, 3'(seq), 2'($urandom), 8'($urandom), (sector % 5 == 0) ? 30 : 3);
      seq++;
      idle($urandom_range(3) == 0 ? 0 : $urandom_range(8));

      // reset in the middle of a sector, then start clean
      if (sector == SECTORS / 2) begin
        drive_sector_cut();
      end
    end
    idle(20);

    if (expected.size() != 0 || expected_wb.size() != 0) begin
      $display("ERROR: %0d words and %0d write-backs never seen", expected.size(),
               expected_wb.size());
      errors++;
    end
    $display(
        "checked %0d words (%0d erased lanes, %0d words with saturation, %0d decisions of 1), %0d write-backs",
        words_checked, erased_checked, saturated_checked, decisions_one, wb_checked);
    if (words_checked < 5000 || erased_checked < 1000 || saturated_checked < 100 || decisions_one < 1000 ||
        wb_checked != SECTORS + 1) begin
      $display("ERROR: coverage of the run is too small");
      errors++;
    end
    if (errors == 0) $display("PASS tb_equalizer");
    else $display("FAIL tb_equalizer: %0d errors", errors);
    $finish;
  end

  // a sector cut by reset: nothing of it may leave after the reset
  task automatic drive_sector_cut();
    cut_active = 1'b1;
    for (int w = 0; w < 6; w++) begin
      @(negedge clk);
      al_valid = 1'b1;
      al_data  = 32'($urandom);
      al_erase = 4'h0;
      al_sb    = (w == 0) ? 22'h1 : 22'h0;
    end
    @(negedge clk);
    al_valid = 1'b0;
    rst_n    = 1'b0;
    @(negedge clk);
    expected.delete();
    expected_wb.delete();
    cut_active = 1'b0;
    rst_n = 1'b1;
    // the first cycle after reset carries a new sector
    drive_sector(12, 3'd5, 2'd2, 8'h5a, 3);
  endtask

endmodule
