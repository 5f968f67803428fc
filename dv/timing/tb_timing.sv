module tb_timing;

  import "DPI-C" function int tbt_open(
    real offset,
    real phase,
    real snr_db,
    int  seed,
    int  cw_len,
    int  sectors,
    real lsb_per_unit,
    int  feed,
    int  eq_delay,
    int  drop_bit
  );
  import "DPI-C" function void tbt_close();
  import "DPI-C" function int tbt_step(
    input  int in_reset,
    output int sb
  );
  import "DPI-C" function void tbt_lane(
    int word,
    int sos,
    int seq,
    int index,
    int mu,
    int value,
    int cycle
  );
  import "DPI-C" function void tbt_word_end(int eos);
  import "DPI-C" function void tbt_reset();
  import "DPI-C" function int tbt_cycle();
  import "DPI-C" function int tbt_sector_interrupted(int sector);
  import "DPI-C" function int tbt_sector_dropped(int sector);
  import "DPI-C" function int tbt_eq(
    int cycle,
    output int data,
    output int dec,
    output int sb
  );
  import "DPI-C" function int tbt_sector_count();
  import "DPI-C" function void tbt_sector_result(
    int sector,
    output real rms,
    output int scored,
    output int slips,
    output real track_rms
  );

  // reference preamble amplitude of the front end: 64 quarter LSB
  localparam real LSB_PER_UNIT = 26.0;
  localparam real TARGET_RMS = 0.04;
  int          eq_delay = 30;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        fe_valid = 1'b0;
  logic [31:0] fe_data = '0;
  logic [ 3:0] fe_erase = '0;
  logic [21:0] fe_sb = '0;
  logic        eq_valid = 1'b0;
  logic [31:0] eq_data = '0;
  logic [ 3:0] eq_dec = '0;
  logic [21:0] eq_sb = '0;
  logic [35:0] eq_desc = '0;

  logic        tr_valid;
  logic [ 2:0] tr_count;
  logic [39:0] tr_data;
  logic [ 4:0] tr_erase;
  logic [21:0] tr_sb;
  logic [14:0] tr_index;
  logic [39:0] tr_mu;
  logic        wb_valid;
  logic [ 2:0] wb_seq;
  logic [15:0] wb_freq;
  logic        evt_freq_sat;
  logic        evt_phase_sat;

  // settings, reset values of the chapter unless overridden
  logic [ 1:0] zps_skip = 2'd1;
  logic        freq_preset = 1'b1;
  logic        freq_refine = 1'b1;
  logic [ 2:0] acq_comp = 3'd2;
  logic [ 4:0] acq_gear = 5'd10;
  logic [ 4:0] acq_kp1 = 5'd3;
  logic [ 4:0] acq_kp2 = 5'd4;
  logic [ 4:0] acq_ki1 = 5'd0;
  logic [ 4:0] acq_ki2 = 5'd0;
  logic        trk_en = 1'b1;
  logic [ 8:0] trk_kp1 = {4'd8, 5'd10};
  logic [ 8:0] trk_kp2 = {4'd8, 5'd12};
  logic [ 8:0] trk_ki1 = {4'd8, 5'd16};
  logic [ 8:0] trk_ki2 = {4'd8, 5'd19};
  int          freeze_percent = 0;
  bit          use_memory = 0;
  logic [15:0] freq_memory = 16'd0;
  logic        freeze = 1'b0;
  int          freeze_left = 0;
  int          freeze_steps = 0;

  always #1 clk = ~clk;

  wrc_timing dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .fe_valid       (fe_valid),
      .fe_data        (fe_data),
      .fe_erase       (fe_erase),
      .fe_sb          (fe_sb),
      .eq_valid       (eq_valid),
      .eq_data        (eq_data),
      .eq_dec         (eq_dec),
      .eq_sb          (eq_sb),
      .eq_desc        (eq_desc),
      .freeze         (freeze),
      .tr_valid       (tr_valid),
      .tr_count       (tr_count),
      .tr_data        (tr_data),
      .tr_erase       (tr_erase),
      .tr_sb          (tr_sb),
      .tr_index       (tr_index),
      .tr_mu          (tr_mu),
      .cfg_zps_skip   (zps_skip),
      .cfg_freq_preset(freq_preset),
      .cfg_freq_refine(freq_refine),
      .cfg_acq_bits   (8'd94),
      .cfg_acq_gear   (acq_gear),
      .cfg_acq_comp   (acq_comp),
      .cfg_trk_en     (trk_en),
      .cfg_trk_gear   (12'd512),
      .zone_freq_init ({4{freq_memory}}),
      .zone_acq_kp1   ({4{acq_kp1}}),
      .zone_acq_kp2   ({4{acq_kp2}}),
      .zone_acq_ki1   ({4{acq_ki1}}),
      .zone_acq_ki2   ({4{acq_ki2}}),
      .zone_trk_kp1   ({4{trk_kp1}}),
      .zone_trk_kp2   ({4{trk_kp2}}),
      .zone_trk_ki1   ({4{trk_ki1}}),
      .zone_trk_ki2   ({4{trk_ki2}}),
      .wb_valid       (wb_valid),
      .wb_seq         (wb_seq),
      .wb_freq        (wb_freq),
      .evt_freq_sat   (evt_freq_sat),
      .evt_phase_sat  (evt_phase_sat)
  );

  // stimulus and capture, both on the clock edge
  bit running = 0;
  int gap_percent = 0;
  int trace_fd = 0;
  int cycle = 0;
  int out_words = 0;
  int word_base = 0;
  int reset_at = 0;
  int drop_bit = 0;

  always @(posedge clk) begin
    int sb;
    int data;
    int dec;
    int eq_word_sb;
    cycle <= cycle + 1;
    // freeze in bursts of 8 to 40 cycles, as an asperity would
    if (freeze_left > 0) begin
      freeze_left = freeze_left - 1;
      if (freeze_left == 0) freeze <= 1'b0;
    end else if (running && freeze_percent > 0 && $urandom_range(9999) < freeze_percent) begin
      freeze_left = $urandom_range(40, 8);
      freeze <= 1'b1;
    end
    if (freeze) freeze_steps <= freeze_steps + 1;
    // stand in for the register block: keep the written-back frequency, and preset only a zone
    // without frequency memory
    if (use_memory && rst_n && wb_valid) begin
      freq_memory <= wb_freq;
      freq_preset <= 1'b0;
      freq_refine <= 1'b0;
    end
    if (trace_fd != 0 && rst_n)
      $fdisplay(
          trace_fd,
          "%0d %h %h %h %0d %0d %h %h %h %h %0d %h %h %h",
          cycle,
          fe_valid,
          fe_data,
          fe_sb,
          tr_valid,
          tr_count,
          tr_data,
          tr_index,
          tr_mu,
          tr_sb,
          eq_valid,
          eq_data,
          eq_dec,
          eq_sb
      );
    if (!rst_n) out_words <= 0;
    if (running && (!rst_n || $urandom_range(99) >= gap_percent)) begin
      data = tbt_step(int'(!rst_n), sb);
      fe_valid <= 1'b1;
      fe_data <= data;
      fe_sb <= sb[21:0];
      // the word driven at the last edge in reset is the first one accepted
      if (!rst_n) word_base <= tbt_cycle() - 1;
    end else begin
      fe_valid <= 1'b0;
    end
    if (running && tbt_eq(cycle, data, dec, eq_word_sb) != 0) begin
      eq_valid <= 1'b1;
      eq_data <= data;
      eq_dec <= dec[3:0];
      eq_sb <= eq_word_sb[21:0];
    end else begin
      eq_valid <= 1'b0;
    end
    if (running && rst_n && tr_valid) begin
      for (int lane = 0; lane < 5; lane++) begin
        if (lane < tr_count)
          tbt_lane(word_base + out_words, (lane == 0) ? int'(tr_sb[0]) : 0, int'(tr_sb[11:9]),
                   int'($signed(tr_index[3*lane+:3])), int'(tr_mu[8*lane+:8]), int'($signed(
                   tr_data[8*lane+:8])), cycle);
      end
      tbt_word_end(int'(tr_sb[1]));
      out_words <= out_words + 1;
    end
  end

  task automatic run_channel(input real offset, input real phase, input real snr, input int seed,
                             input int cw_len, input int sectors, input int feed, input int cycles);
    rst_n   = 1'b0;
    running = 0;
    repeat (3) @(posedge clk);
    if (tbt_open(
            offset, phase, snr, seed, cw_len, sectors, LSB_PER_UNIT, feed, eq_delay, drop_bit
        ) != 0) begin
      $display("FAIL tb_timing: channel model did not open");
      $finish;
    end
    // the first word is driven at the last edge in reset, so it is accepted in the first cycle after
    running = 1;
    @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      @(posedge clk);
      if (reset_at != 0 && c == reset_at) begin
        // reset in mid-traffic: the words keep coming, and the next word is the first after release
        @(negedge clk);
        rst_n = 1'b0;
        tbt_reset();
        repeat (3) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    running = 0;
    @(posedge clk);
  endtask

  initial begin
    string test;
    real snr;
    int phases;
    int failures = 0;
    real worst = 0.0;
    real sum_sq = 0.0;
    int runs = 0;
    real rms;
    real track_rms;
    int scored;
    int slips;
    static real offsets[3] = '{-0.003, 0.0, 0.003};

    if (!$value$plusargs("test=%s", test)) test = "acq";
    if (!$value$plusargs("snr=%f", snr)) snr = 30.0;
    if (!$value$plusargs("phases=%d", phases)) phases = 16;
    if (!$value$plusargs("gaps=%d", gap_percent)) gap_percent = 0;
    begin
      string trace_name;
      if ($value$plusargs("trace=%s", trace_name)) trace_fd = $fopen(trace_name, "w");
    end
    void'($urandom(1));
    begin
      int value;
      if ($value$plusargs("preset=%d", value)) freq_preset = value[0];
      if ($value$plusargs("refine=%d", value)) freq_refine = value[0];
      if ($value$plusargs("comp=%d", value)) acq_comp = value[2:0];
      if ($value$plusargs("gear=%d", value)) acq_gear = value[4:0];
      if ($value$plusargs("eq_delay=%d", value)) eq_delay = value;
      if ($value$plusargs("freeze=%d", value)) freeze_percent = value;
      if ($value$plusargs("memory=%d", value)) use_memory = value[0];
      if ($value$plusargs("reset_at=%d", value)) reset_at = value;
      if ($value$plusargs("drop=%d", value)) drop_bit = value;
      if ($value$plusargs("skip=%d", value)) zps_skip = value[1:0];
      if ($value$plusargs("kp1=%d", value)) acq_kp1 = value[4:0];
      if ($value$plusargs("kp2=%d", value)) acq_kp2 = value[4:0];
      if ($value$plusargs("ki1=%d", value)) acq_ki1 = value[4:0];
      if ($value$plusargs("ki2=%d", value)) acq_ki2 = value[4:0];
      if ($value$plusargs("trk_kp1=%d", value)) trk_kp1 = value[8:0];
      if ($value$plusargs("trk_kp2=%d", value)) trk_kp2 = value[8:0];
      if ($value$plusargs("trk_ki1=%d", value)) trk_ki1 = value[8:0];
      if ($value$plusargs("trk_ki2=%d", value)) trk_ki2 = value[8:0];
    end

    if (test == "acq") begin
      $display(
          "acquisition: %0d phases at offsets -0.3%%, 0 and +0.3%%, snr %0.1f dB, rms limit %0.3f T",
          phases, snr, TARGET_RMS);
      foreach (offsets[o]) begin
        for (int p = 0; p < phases; p++) begin
          run_channel(offsets[o], 0.1 + real'(p) / real'(phases), snr, 100 * o + p + 1, 512, 1, 0,
                      320);
          if (tbt_sector_count() != 1) begin
            $display("  offset %0.4f phase %0.3f: no sector on the output", offsets[o],
                     real'(p) / phases);
            failures++;
            continue;
          end
          tbt_sector_result(0, rms, scored, slips, track_rms);
          runs++;
          sum_sq += rms * rms;
          if (rms > worst) worst = rms;
          if (scored < 15 || rms >= TARGET_RMS || slips != 0) begin
            failures++;
            $display("  offset %0.4f phase %0.3f: rms %0.4f T over %0d samples, %0d slips",
                     offsets[o], 0.1 + real'(p) / phases, rms, scored, slips);
          end
        end
      end
      $display("acquisition: %0d runs, worst rms %0.4f T, rms over runs %0.4f T", runs, worst,
               (runs > 0) ? $sqrt(sum_sq / runs) : 1.0);
      if (runs != 3 * phases) failures++;
    end else if (test == "slip") begin
      int sectors;
      if (!$value$plusargs("sectors=%d", sectors)) sectors = 3;
      $display(
          "tracking: %0d sectors of 36864 bits at -0.3%% and +0.3%%, snr %0.1f dB, ideal decisions%s",
          sectors, snr, use_memory ? ", frequency written back" : "");
      for (int o = 0; o < 3; o += 2) begin
        freeze_steps = 0;
        freq_memory  = 16'd0;
        freq_preset  = 1'b1;
        freq_refine  = 1'b1;
        run_channel(offsets[o], 0.37, snr, 77 + o, 36864, sectors, 1, sectors * 9400 + 200);
        for (int s = 0; s < tbt_sector_count(); s++) begin
          tbt_sector_result(s, rms, scored, slips, track_rms);
          if (tbt_sector_interrupted(s) != 0) begin
            $display("  offset %0.4f sector %0d: reset in mid-sector, not checked", offsets[o], s);
            continue;
          end
          if (tbt_sector_dropped(s) != 0) begin
            $display("  offset %0.4f sector %0d: read gate dropped in the preamble, not checked",
                     offsets[o], s);
            continue;
          end
          runs++;
          $display(
              "  offset %0.4f sector %0d: preamble rms %0.4f T, codeword rms %0.4f T, %0d slips",
              offsets[o], s, rms, track_rms, slips);
          if (slips != 0) failures++;
        end
        $display("  offset %0.4f: %0d cycles with freeze", offsets[o], freeze_steps);
        if (tbt_sector_count() != sectors) begin
          $display("  offset %0.4f: %0d of %0d sectors on the output", offsets[o],
                   tbt_sector_count(), sectors);
          failures++;
        end
      end
    end else begin
      $display("FAIL tb_timing: unknown test %s", test);
      $finish;
    end
    tbt_close();
    if (failures == 0) $display("PASS tb_timing %s", test);
    else $display("FAIL tb_timing %s: %0d failing runs", test, failures);
    $finish;
  end

endmodule
