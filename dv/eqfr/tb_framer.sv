module tb_framer;

  localparam int LANES = 4;
  localparam int SECTORS = 600;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        al_valid = 1'b0;
  logic [31:0] al_data = '0;
  logic [ 3:0] al_dec = '0;
  logic [21:0] al_sb = '0;
  logic [35:0] al_desc = '0;
  logic        fr_valid;
  logic [31:0] fr_data;
  logic [21:0] fr_sb;
  logic [35:0] fr_desc;
  logic [31:0] cfg_primary_mark = 32'hA3C59E0F;
  logic [31:0] cfg_alternate_mark = 32'h4D2BF1C6;
  logic [ 5:0] cfg_primary_threshold = 6'd3;
  logic [ 5:0] cfg_alternate_threshold = 6'd3;
  logic [11:0] cfg_search_window = 12'd160;
  logic [15:0] cfg_codeword_length = 16'd600;
  logic        res_valid;
  logic [ 2:0] res_seq;
  logic [ 1:0] res_code;
  logic        evt_sync_miss;
  logic        evt_abort;
  logic        evt_abort_early;
  logic        evt_alternate;

  wrc_framer dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .al_valid               (al_valid),
      .al_data                (al_data),
      .al_dec                 (al_dec),
      .al_sb                  (al_sb),
      .al_desc                (al_desc),
      .fr_valid               (fr_valid),
      .fr_data                (fr_data),
      .fr_sb                  (fr_sb),
      .fr_desc                (fr_desc),
      .cfg_primary_mark       (cfg_primary_mark),
      .cfg_alternate_mark     (cfg_alternate_mark),
      .cfg_primary_threshold  (cfg_primary_threshold),
      .cfg_alternate_threshold(cfg_alternate_threshold),
      .cfg_search_window      (cfg_search_window),
      .cfg_codeword_length    (cfg_codeword_length),
      .res_valid              (res_valid),
      .res_seq                (res_seq),
      .res_code               (res_code),
      .evt_sync_miss          (evt_sync_miss),
      .evt_abort              (evt_abort),
      .evt_abort_early        (evt_abort_early),
      .evt_alternate          (evt_alternate)
  );

  always #1 clk = ~clk;

  // stimulus changes on the falling edge, cycle k is sampled by rising edge k
  int rising_edges = 0;
  always @(posedge clk) rising_edges <= rising_edges + 1;

  typedef struct {
    logic [31:0] data;
    logic [21:0] sb;
    logic [35:0] desc;
  } fr_word_t;

  typedef struct {
    logic [2:0] seq;
    logic [1:0] code;
  } result_t;

  // expected output, with the eq word index that completes each word
  fr_word_t expected_words          [$];
  int       expected_complete       [$];
  int       expected_first          [$];
  result_t  expected_results        [$];
  int       expected_result_word    [$];
  int       expected_alternate_word [$];

  // arrival cycle of every driven eq word, by global index
  int       arrival                 [$];
  int       last_fr_cycle = -1;
  bit       cut_active = 1'b0;
  bit       between_sectors = 1'b0;

  int       errors = 0;
  int       words_checked = 0;
  int       results_checked = 0;
  int       code_count              [4];
  int       alternate_checked = 0;
  int       abort_in_tail = 0;
  int       at_threshold_hits = 0;
  int       one_above_fallbacks = 0;
  int       window_edge_hits = 0;
  int       both_at_first = 0;
  int       tight_handovers = 0;

  // a sector record created in the cycle the previous sector sends its last word
  always @(posedge clk)
    if (rst_n && dut.u_output.rec_create && dut.u_output.current_valid_reg)
      tight_handovers++;

  // sector under construction
  bit dec [$];
  int data[$];

  function automatic int distance(int end_position, logic [31:0] mark);
    int count = 0;
    for (int j = 0; j < 32; j++) if (dec[end_position-j] != mark[j]) count++;
    return count;
  endfunction

  // reference model of one sector: search, outcome and words
  task automatic model_sector(int first_word, int words, logic [21:0] sector_sb,
                              logic [15:0] target, output int code, output int start,
                              output bit alternate_used, output int hit_position);
    int last_position = 4 * words - 1;
    int window = (cfg_search_window < 32) ? 32 : int'(cfg_search_window);
    int length = (cfg_codeword_length < 512) ? 512 : (cfg_codeword_length > 36864) ? 36864 : int'(cfg_codeword_length);
    int hit = -1;
    bit primary = 1'b0;
    int decision_position;
    int last_bit;
    alternate_used = 1'b0;
    start = -1;
    for (int p = 31; p <= window - 1 && p <= last_position && hit < 0; p++) begin
      bit primary_hit = distance(p, cfg_primary_mark) <= cfg_primary_threshold;
      bit alternate_hit = distance(p, cfg_alternate_mark) <= cfg_alternate_threshold;
      if (primary_hit || alternate_hit) begin
        hit = p;
        primary = primary_hit;
      end
    end
    hit_position = hit;
    if (hit < 0) begin
      code = (window - 1 <= last_position) ? 1 : 3;
      decision_position = (code == 1) ? window - 1 : last_position;
    end else begin
      alternate_used = !primary;
      if (alternate_used) expected_alternate_word.push_back(first_word + hit / 4);
      start = primary ? hit + 33 : hit + 1;
      if (start > last_position) begin
        code = 3;
        decision_position = last_position;
      end else if (start + length + 63 <= last_position) begin
        code = 0;
        decision_position = start + length + 63;
      end else begin
        code = 2;
        decision_position = last_position;
      end
    end
    expected_results.push_back('{seq: sector_sb[11:9], code: 2'(code)});
    expected_result_word.push_back(first_word + decision_position / 4);
    if (code == 0 || code == 2) begin
      last_bit = (code == 0) ? length + 63 : last_position - start;
      for (int k = 0; k <= 8 + last_bit / 4; k++) begin
        fr_word_t word;
        int first_bit = 4 * k - 32;
        bit final_word = first_bit + 3 >= last_bit;
        int top_bit = (first_bit + 3 < last_bit) ? first_bit + 3 : last_bit;
        int complete_position = start + ((top_bit < 0) ? 0 : top_bit);
        word.sb = sector_sb & 22'h3ffe00;
        for (int lane = 0; lane < LANES; lane++) begin
          int b = first_bit + lane;
          word.data[8*lane+:8] = (b <= last_bit) ? 8'(data[start+b]) : 8'h80;
        end
        word.sb[0] = (k == 0);
        word.sb[2] = (first_bit < 0);
        word.sb[3] = (first_bit == 0);
        word.sb[5] = (first_bit >= length);
        word.sb[1] = final_word;
        word.sb[6] = final_word && code == 2;
        if (final_word && code == 2 && last_bit < length - 1) begin
          word.sb[4]   = 1'b1;
          word.sb[8:7] = 2'(last_bit % 4);
        end else if (length - 1 >= first_bit && length - 1 <= first_bit + 3) begin
          word.sb[4]   = 1'b1;
          word.sb[8:7] = 2'((length - 1) % 4);
        end
        word.desc = {cfg_alternate_mark[3:0], 16'(length), target};
        expected_words.push_back(word);
        expected_complete.push_back(first_word + complete_position / 4);
        expected_first.push_back(k == 0);
      end
    end
  endtask

  // output monitor
  always @(posedge clk) begin
    int cycle;
    fr_word_t want;
    int complete;
    int due;
    bit first;
    result_t want_result;
    int result_word;
    cycle = rising_edges;
    if (rst_n && fr_valid && !cut_active) begin
      if (expected_words.size() == 0) begin
        $display("ERROR cycle %0d: fr word with nothing expected", cycle);
        errors++;
      end else begin
        want = expected_words.pop_front();
        complete = expected_complete.pop_front();
        first = expected_first.pop_front();
        due = arrival[complete] + 4;
        if (last_fr_cycle + 1 > due) due = last_fr_cycle + 1;
        if (want.data !== fr_data || want.sb !== fr_sb || want.desc !== fr_desc || due != cycle) begin
          if (errors < 20) begin
            $display("ERROR cycle %0d (due %0d): data %h/%h sb %h/%h desc %h/%h", cycle, due,
                     fr_data, want.data, fr_sb, want.sb, fr_desc, want.desc);
          end
          errors++;
        end
        words_checked++;
      end
      last_fr_cycle = cycle;
    end
    if (rst_n && res_valid && !cut_active) begin
      if (expected_results.size() == 0) begin
        $display("ERROR cycle %0d: result with nothing expected", cycle);
        errors++;
      end else begin
        want_result = expected_results.pop_front();
        result_word = expected_result_word.pop_front();
        if (want_result.seq !== res_seq || want_result.code !== res_code || arrival[result_word] + 3 != cycle ||
            evt_sync_miss !== (res_code == 2'd1) || evt_abort !== (res_code == 2'd2) ||
            evt_abort_early !== (res_code == 2'd3)) begin
          $display("ERROR cycle %0d (due %0d): result seq %0d/%0d code %0d/%0d", cycle,
                   arrival[result_word] + 3, res_seq, want_result.seq, res_code, want_result.code);
          errors++;
        end
        code_count[want_result.code]++;
        results_checked++;
      end
    end else if (rst_n && !res_valid && (evt_sync_miss || evt_abort || evt_abort_early)) begin
      $display("ERROR cycle %0d: event without a result", cycle);
      errors++;
    end
    if (rst_n && evt_alternate && !cut_active) begin
      if (expected_alternate_word.size() == 0 || arrival[expected_alternate_word[0]] + 3 != cycle) begin
        $display("ERROR cycle %0d: unexpected alternate event", cycle);
        errors++;
      end else begin
        void'(expected_alternate_word.pop_front());
        alternate_checked++;
      end
    end
  end

  // words between a sector's EOS and the next SOS must be ignored
  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      al_valid = between_sectors && $urandom_range(9) == 0;
      al_data  = 32'($urandom);
      al_dec   = 4'($urandom);
      al_sb    = 22'($urandom) & ~22'h1;
      if (al_valid) arrival.push_back(rising_edges);
    end
  endtask

  task automatic push_bits(logic [31:0] mark, int errors_wanted);
    int flips[$];
    while (flips.size() < errors_wanted) begin
      int j = $urandom_range(31);
      bit seen = 1'b0;
      foreach (flips[f]) if (flips[f] == j) seen = 1'b1;
      if (!seen) flips.push_back(j);
    end
    for (int j = 31; j >= 0; j--) begin
      bit value = mark[j];
      foreach (flips[f]) if (flips[f] == j) value = !value;
      dec.push_back(value);
    end
  endtask

  // build and drive one sector; cut_word >= 0 ends it early with EOS on that word
  task automatic run_sector(int seq, int primary_start, int primary_errors, int alternate_errors,
                            int length_bits, int cut_word, int bubble_rate);
    logic [21:0] sector_sb;
    logic [15:0] target;
    int words;
    int code;
    int start;
    bit alternate_used;
    int hit_position;
    int first_word = arrival.size();
    dec.delete();
    data.delete();
    for (int p = 0; p < 8; p++) dec.push_back(1'b0);
    while (dec.size() < primary_start) dec.push_back((dec.size() % 4) < 2);
    push_bits(cfg_primary_mark, primary_errors);
    push_bits(cfg_alternate_mark, alternate_errors);
    repeat (length_bits + 64 + $urandom_range(40)) dec.push_back($urandom_range(1));
    while (dec.size() % 4 != 0) dec.push_back($urandom_range(1));
    words = dec.size() / 4;
    if (cut_word >= 0 && cut_word < words) words = cut_word + 1;
    for (int p = 0; p < 4 * words; p++) begin
      if (p < 8) data.push_back(-128);
      else if ($urandom_range(19) == 0) data.push_back(-128);
      else data.push_back(int'($urandom_range(254)) - 127);
    end
    sector_sb = 22'($urandom) & 22'h3ffe00;
    sector_sb[11:9] = 3'(seq);
    target = 16'($urandom);
    model_sector(first_word, words, sector_sb, target, code, start, alternate_used, hit_position);
    if (hit_position >= 0 && !alternate_used && distance(
            hit_position, cfg_primary_mark
        ) == cfg_primary_threshold)
      at_threshold_hits++;
    if (alternate_used && primary_errors == cfg_primary_threshold + 1) one_above_fallbacks++;
    if (hit_position >= 0 && hit_position == ((cfg_search_window < 32) ? 31 : cfg_search_window - 1))
      window_edge_hits++;
    if (code == 2 && 4 * words - 1 - start >= cfg_codeword_length) abort_in_tail++;
    if (hit_position == 31 && cfg_primary_threshold >= 32 && cfg_alternate_threshold >= 32)
      both_at_first++;
    for (int w = 0; w < words; w++) begin
      while ($urandom_range(99) < bubble_rate) idle(1);
      @(negedge clk);
      al_valid = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        al_data[8*lane+:8] = 8'(data[4*w+lane]);
        al_dec[lane] = dec[4*w+lane];
      end
      al_sb = sector_sb;
      al_sb[0] = (w == 0);
      al_sb[1] = (w == words - 1);
      al_desc = {20'h0, (w == 0) ? target : 16'($urandom)};
      arrival.push_back(rising_edges);
    end
    @(negedge clk);
    al_valid = 1'b0;
  endtask

  initial begin
    int seq = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int sector = 0; sector < SECTORS; sector++) begin
      int kind;
      int wide;
      int start;
      int length;
      int cut;
      int primary_errors;
      int alternate_errors;
      kind = $urandom_range(17);
      start = 40 + $urandom_range(24);
      length = 512 + $urandom_range(700);
      cut = -1;
      primary_errors = $urandom_range(2);
      alternate_errors = $urandom_range(2);
      cfg_primary_threshold = 6'(1 + $urandom_range(4));
      cfg_alternate_threshold = 6'(1 + $urandom_range(4));
      cfg_search_window = 12'(150 + $urandom_range(60));
      cfg_codeword_length = 16'(length);
      case (kind)
        0: primary_errors = cfg_primary_threshold;
        1: begin
          primary_errors   = cfg_primary_threshold + 1;
          alternate_errors = $urandom_range(1) ? cfg_alternate_threshold : 0;
        end
        2: begin
          primary_errors   = cfg_primary_threshold + 1 + $urandom_range(3);
          alternate_errors = cfg_alternate_threshold + 1 + $urandom_range(3);
        end
        3: cut = $urandom_range(40);
        4: cut = (start + 64 + $urandom_range(length)) / 4;
        5: cut = (start + 64 + length + $urandom_range(70)) / 4;
        6: begin
          // the hit falls on the last position of the window or one past it
          cfg_search_window = 12'(start + 31 + 1 + $urandom_range(1));
          primary_errors = 0;
        end
        7: cfg_codeword_length = 16'($urandom_range(511));
        8: cut = 0;
        9: begin
          cfg_search_window = 12'($urandom_range(31));
          start = 8 + $urandom_range(30);
          primary_errors = 0;
        end
        10: begin
          cfg_primary_threshold = 6'(32 + $urandom_range(31));
        end
        12: begin
          // both marks hit at the first position, the primary wins
          wide = 32 + $urandom_range(31);
          cfg_primary_threshold = 6'(wide);
          cfg_alternate_threshold = 6'(wide);
        end
        13: cfg_alternate_threshold = 6'(32 + $urandom_range(31));
        11: begin
          // a late mark in a wide window
          cfg_search_window = 12'(4095 - $urandom_range(100));
          start = 1500 + $urandom_range(2400);
          if ($urandom_range(1) == 1) primary_errors = cfg_primary_threshold + 1;
        end
        default: ;
      endcase
      if (kind == 7) length = 512;
      run_sector(seq, start, primary_errors, alternate_errors, length, cut,
                 (sector % 3 == 0) ? 0 : 15);
      seq++;
      between_sectors = 1'b1;
      idle($urandom_range(2) == 0 ? 0 : $urandom_range(6));
      between_sectors = 1'b0;

      if (sector == SECTORS / 2) run_cut_by_reset(seq);
    end

    // an abort at bit 0 followed at once by a sector whose bit 0 comes as early as it can
    for (int pair = 0; pair < 40; pair++) begin
      cfg_primary_threshold = 6'd3;
      cfg_alternate_threshold = 6'd3;
      cfg_search_window = 12'd160;
      cfg_codeword_length = 16'd512;
      run_sector(seq, 40 + pair % 4, 0, 0, 512, (40 + pair % 4 + 64 + pair % 8) / 4, 0);
      seq++;
      cfg_alternate_threshold = 6'd40;
      run_sector(seq, 40, 9, 0, 512, -1, 0);
      seq++;
    end

    // one codeword of the largest length and one above it
    cfg_primary_threshold = 6'd3;
    cfg_search_window = 12'd160;
    cfg_codeword_length = 16'd36864;
    run_sector(seq, 48, 1, 1, 36864, -1, 10);
    seq++;
    cfg_codeword_length = 16'd50000;
    run_sector(seq, 48, 1, 1, 36864, -1, 0);
    idle(40);

    if (expected_words.size() != 0 || expected_results.size() != 0 || expected_alternate_word.size() != 0) begin
      $display("ERROR: %0d words, %0d results and %0d alternate events never seen",
               expected_words.size(), expected_results.size(), expected_alternate_word.size());
      errors++;
    end
    $display(
        "checked %0d words and %0d results (hit %0d, miss %0d, abort %0d, abort before bit 0 %0d)",
        words_checked, results_checked, code_count[0], code_count[1], code_count[2], code_count[3]);
    $display(
        "checked %0d alternate events, %0d primary hits at the threshold, %0d fallbacks at one above",
        alternate_checked, at_threshold_hits, one_above_fallbacks);
    $display("checked %0d hits on the last window position, %0d aborts inside the tail, %0d ties",
             window_edge_hits, abort_in_tail, both_at_first);
    if (code_count[0] < 100 || code_count[1] < 10 || code_count[2] < 20 || code_count[3] < 20 ||
        alternate_checked < 20 || at_threshold_hits < 10 || one_above_fallbacks < 10 || window_edge_hits < 3 ||
        abort_in_tail < 3 || both_at_first < 3) begin
      $display("ERROR: coverage of the run is too small");
      errors++;
    end
    $display("records created as the previous sector ends: %0d", tight_handovers);
    if (errors == 0) $display("PASS tb_framer");
    else $display("FAIL tb_framer: %0d errors", errors);
    $finish;
  end

  // a sector cut by reset in its codeword: nothing of it may leave after the reset
  task automatic run_cut_by_reset(int seq);
    cut_active = 1'b1;
    for (int w = 0; w < 60; w++) begin
      @(negedge clk);
      al_valid = 1'b1;
      al_dec   = 4'($urandom);
      al_sb    = (w == 0) ? 22'h1 : 22'h0;
    end
    @(negedge clk);
    al_valid = 1'b0;
    rst_n    = 1'b0;
    @(negedge clk);
    expected_words.delete();
    expected_complete.delete();
    expected_first.delete();
    expected_results.delete();
    expected_result_word.delete();
    expected_alternate_word.delete();
    arrival.delete();
    cut_active = 1'b0;
    last_fr_cycle = -1;
    rst_n = 1'b1;
    run_sector(seq + 1, 44, 0, 0, 600, -1, 0);
  endtask

endmodule
