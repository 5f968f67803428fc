module tb_timing;

  import "DPI-C" function int tbt_open(
    real offset,
    real phase,
    real snr_db,
    int  seed,
    int  cw_len,
    int  sectors,
    real lsb_per_unit,
    int  track,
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
    int index,
    int mu
  );
  import "DPI-C" function void tbt_word_end(int eos);
  import "DPI-C" function void tbt_reset();
  import "DPI-C" function int tbt_cycle();
  import "DPI-C" function int tbt_sector_interrupted(int sector);
  import "DPI-C" function int tbt_sector_dropped(int sector);
  import "DPI-C" function int tbt_sector_count();
  import "DPI-C" function void tbt_sector_peak(
    int sector,
    output real peak,
    output int samples
  );
  import "DPI-C" function void tbt_sector_result(
    int sector,
    output real rms,
    output int scored,
    output int slips,
    output real track_rms
  );

  // the equalizer taps of the results document are scaled for 24 LSB per saturation unit
  localparam real LSB_PER_UNIT = 24.0;
  localparam real TARGET_RMS = 0.04;
  // peak error after the preamble for a fit residual of 0.25 %, from the chapter's pull-in section
  localparam real PULL_RESIDUAL = 0.0025;
  localparam real PULL_PEAK = 0.30;
  localparam logic [191:0] TAPS = {
    -12'sd1,
    12'sd1,
    -12'sd2,
    12'sd9,
    -12'sd32,
    12'sd24,
    12'sd305,
    12'sd540,
    -12'sd222,
    12'sd35,
    12'sd6,
    -12'sd7,
    12'sd5,
    -12'sd1,
    12'sd1,
    12'sd0
  };

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        fe_valid = 1'b0;
  logic [31:0] fe_data = '0;
  logic [ 3:0] fe_erase = '0;
  logic [21:0] fe_sb = '0;

  logic        tr_valid;
  logic [ 2:0] tr_count;
  logic [39:0] tr_data;
  logic [ 4:0] tr_erase;
  logic [ 4:0] tr_track;
  logic [21:0] tr_sb;
  logic [14:0] tr_index;
  logic [39:0] tr_mu;
  logic        te_valid;
  logic [ 2:0] te_seq;
  logic [23:0] te_error;
  logic        wb_valid;
  logic [ 2:0] wb_seq;
  logic [15:0] wb_freq;
  logic        st_fit_valid;
  logic [15:0] st_fit_freq;
  logic        evt_freq_sat;
  logic        evt_phase_sat;
  logic        evt_fit_clamp;
  logic        evt_wb_clamp;

  // reset values of the timing chapter; only the zone's frequency memory changes
  logic [15:0] freq_memory = 16'd0;
  logic        freq_learned = 1'b0;
  logic [15:0] freq_clamp = 16'd3146;
  logic [15:0] freq_prog = 16'd0;
  // first-gear fields, raised by 20 % with +gain_high=1
  logic [ 8:0] trk_kp1_field = {4'd15, 5'd13};
  logic [ 8:0] trk_ki1_field = {4'd10, 5'd18};
  int          written_back = 0;
  int          fits = 0;
  int          fit_words[$];
  int          record_words[$];
  int          record_clamps[$];

  // erasure burst injected into one sector, by input word since its sos
  int          erase_sector = -1;
  int          erase_first = 300;
  int          erase_last = 307;
  logic [ 3:0] erase_lanes = 4'hf;
  int          input_sector = -1;
  int          input_cycle = 0;

  always #1 clk = ~clk;

  wrc_timing dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .fe_valid         (fe_valid),
      .fe_data          (fe_data),
      .fe_erase         (fe_erase),
      .fe_sb            (fe_sb),
      // the channel's words come at fixed afe codes, so no word is marked
      .fe_afe_step      (1'b0),
      .te_valid         (te_valid),
      .te_error         (te_error),
      .te_seq           (te_seq),
      .tr_valid         (tr_valid),
      .tr_count         (tr_count),
      .tr_data          (tr_data),
      .tr_erase         (tr_erase),
      .tr_track         (tr_track),
      .tr_sb            (tr_sb),
      .tr_index         (tr_index),
      .tr_mu            (tr_mu),
      .cfg_zps_skip     (2'd1),
      .cfg_fit_en       (1'b1),
      .cfg_freq_clamp   (freq_clamp),
      .cfg_acq_bits     (8'd94),
      .cfg_acq_gear     (5'd4),
      .cfg_acq_comp     (3'd0),
      .cfg_trk_en       (1'b1),
      .cfg_trk_gear     (12'd512),
      .zone_freq_init   ({4{freq_memory}}),
      .zone_freq_learned({4{freq_learned}}),
      .zone_freq_prog   ({4{freq_prog}}),
      .zone_g1          ({4{8'sd54}}),
      .zone_g2          ({4{8'sd18}}),
      .zone_acq_kp1     ({4{5'd6}}),
      .zone_acq_kp2     ({4{5'd7}}),
      .zone_acq_ki1     ({4{5'd0}}),
      .zone_acq_ki2     ({4{5'd0}}),
      .zone_trk_kp1     ({4{trk_kp1_field}}),
      .zone_trk_kp2     ({4{4'd10, 5'd13}}),
      .zone_trk_ki1     ({4{trk_ki1_field}}),
      .zone_trk_ki2     ({4{4'd10, 5'd20}}),
      .wb_valid         (wb_valid),
      .wb_seq           (wb_seq),
      .wb_freq          (wb_freq),
      .st_fit_valid     (st_fit_valid),
      .st_fit_freq      (st_fit_freq),
      .evt_freq_sat     (evt_freq_sat),
      .evt_phase_sat    (evt_phase_sat),
      .evt_fit_clamp    (evt_fit_clamp),
      .evt_wb_clamp     (evt_wb_clamp)
  );

  // the design's own equalizer and tentative detector close the tracking loop, adaptation off
  /* verilator lint_off PINCONNECTEMPTY */
  wrc_equalizer u_equalizer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tr_valid            (tr_valid),
      .tr_count            (tr_count),
      .tr_data             (tr_data),
      .tr_erase            (tr_erase),
      .tr_track            (tr_track),
      .tr_sb               (tr_sb),
      .eq_valid            (),
      .eq_count            (),
      .eq_data             (),
      .eq_dec              (),
      .eq_sb               (),
      .eq_desc             (),
      .te_valid            (te_valid),
      .te_seq              (te_seq),
      .te_error            (te_error),
      .te_count            (),
      .dd_valid            (),
      .dd_seq              (),
      .dd_dc_error         (),
      .dd_agc_error        (),
      .zone_taps           ({4{TAPS}}),
      .zone_g1             ({4{8'sd54}}),
      .zone_g2             ({4{8'sd18}}),
      .zone_eq_tap_shift   ('0),
      .zone_eq_target_shift('0),
      .cfg_eq_adapt_taps   (1'b0),
      .cfg_eq_adapt_target (1'b0),
      .cfg_eq_freeze       (1'b0),
      .wb_valid            (),
      .wb_seq              (),
      .wb_taps             (),
      .wb_g1               (),
      .wb_g2               (),
      .evt_saturation      (),
      .evt_adapt_limit     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // stimulus and capture, both on the clock edge
  bit running = 0;
  bit use_memory = 0;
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
    cycle <= cycle + 1;
    // stand in for the register block: an applied record sets the learned frequency
    if (use_memory && rst_n && wb_valid) begin
      freq_memory  <= wb_freq;
      freq_learned <= 1'b1;
      written_back++;
    end
    if (rst_n && wb_valid) begin
      record_words.push_back(int'($signed(wb_freq)));
      record_clamps.push_back(int'(evt_wb_clamp));
    end
    if (rst_n && st_fit_valid) begin
      fits++;
      fit_words.push_back(int'($signed(st_fit_freq)));
    end
    if (trace_fd != 0 && rst_n)
      $fdisplay(trace_fd, "%0d %h %h %h %0d %0d %h %h %h %h %h %0d %h", cycle, fe_valid, fe_data,
                fe_sb, tr_valid, tr_count, tr_data, tr_index, tr_mu, tr_sb, tr_track, te_valid,
                te_error);
    if (!rst_n) out_words <= 0;
    if (running && (!rst_n || $urandom_range(99) >= gap_percent)) begin
      data = tbt_step(int'(!rst_n), sb);
      fe_valid <= 1'b1;
      fe_data <= data;
      fe_sb <= sb[21:0];
      if (sb[0]) begin
        input_sector = input_sector + 1;
        input_cycle  = 0;
      end else begin
        input_cycle = input_cycle + 1;
      end
      fe_erase <= (input_sector == erase_sector && input_cycle >= erase_first && input_cycle <= erase_last) ?
          erase_lanes : 4'h0;
      // the word driven at the last edge in reset is the first one accepted
      if (!rst_n) word_base <= tbt_cycle() - 1;
    end else begin
      fe_valid <= 1'b0;
    end
    if (running && rst_n && tr_valid) begin
      for (int lane = 0; lane < 5; lane++) begin
        if (lane < tr_count)
          tbt_lane(word_base + out_words, (lane == 0) ? int'(tr_sb[0]) : 0,
                   int'($signed(tr_index[3*lane+:3])), int'(tr_mu[8*lane+:8]));
      end
      tbt_word_end(int'(tr_sb[1]));
      out_words <= out_words + 1;
    end
  end

  task automatic run_channel_reset_counters();
    input_sector = -1;
    input_cycle  = 0;
    record_words.delete();
    record_clamps.delete();
    fit_words.delete();
  endtask

  task automatic run_channel(input real offset, input real phase, input real snr, input int seed,
                             input int cw_len, input int sectors, input int track, input int cycles);
    rst_n   = 1'b0;
    running = 0;
    run_channel_reset_counters();
    repeat (3) @(posedge clk);
    if (tbt_open(
            offset, phase, snr, seed, cw_len, sectors, LSB_PER_UNIT, track, drop_bit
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
    real worst;
    real sum_sq;
    int runs;
    real rms;
    real track_rms;
    int scored;
    int slips;
    bit per_run = 0;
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
      if ($value$plusargs("memory=%d", value)) use_memory = value[0];
      if ($value$plusargs("reset_at=%d", value)) reset_at = value;
      if ($value$plusargs("drop=%d", value)) drop_bit = value;
      if ($value$plusargs("per_run=%d", value)) per_run = value[0];
      if ($value$plusargs("gain_high=%d", value) && value != 0) begin
        trk_kp1_field = {4'd9, 5'd12};
        trk_ki1_field = {4'd12, 5'd18};
      end
    end

    if (test == "acq") begin
      // a learned frequency (the exact word) and a first read, from every phase
      for (int learned = 1; learned >= 0; learned--) begin
        worst  = 0.0;
        sum_sq = 0.0;
        runs   = 0;
        $display("acquisition, %s: %0d phases at -0.3%%, 0 and +0.3%%, snr %0.1f dB, limit %0.3f T",
                 learned ? "learned frequency" : "first read", phases, snr, TARGET_RMS);
        foreach (offsets[o]) begin
          for (int p = 0; p < phases; p++) begin
            freq_learned = learned[0];
            freq_memory  = learned ? 16'($rtoi($floor((1.0 / (1.0 + offsets[o]) - 1.0) * 1048576.0 + 0.5))) : 16'd0;
            run_channel(offsets[o], 0.1 + real'(p) / real'(phases), snr, 100 * o + p + 1, 512, 1, 0,
                        360);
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
            if (scored < 15 || slips != 0 || (per_run && rms >= TARGET_RMS)) begin
              failures++;
              $display("  offset %0.4f phase %0.3f: rms %0.4f T over %0d samples, %0d slips",
                       offsets[o], 0.1 + real'(p) / phases, rms, scored, slips);
            end
          end
        end
        rms = (runs > 0) ? $sqrt(sum_sq / runs) : 1.0;
        $display("  %0d runs, rms over runs %0.4f T, worst run %0.4f T", runs, rms, worst);
        if (runs != 3 * phases || rms >= TARGET_RMS) failures++;
      end
      if (fits != 3 * phases) begin
        $display("  %0d first-read fits reported, expected %0d", fits, 3 * phases);
        failures++;
      end
    end else if (test == "slip") begin
      int sectors;
      if (!$value$plusargs("sectors=%d", sectors)) sectors = 3;
      $display("tracking: %0d sectors of 36864 bits at -0.3%% and +0.3%%, snr %0.2f dB, reset gains, equalizer decisions%s",
               sectors, snr, use_memory ? ", frequency written back" : "");
      for (int o = 0; o < 3; o += 2) begin
        freq_memory  = 16'd0;
        freq_learned = 1'b0;
        written_back = 0;
        run_channel(offsets[o], 0.37, snr, 77 + o, 36864, sectors, 1, sectors * 9400 + 400);
        for (int s = 0; s < tbt_sector_count(); s++) begin
          tbt_sector_result(s, rms, scored, slips, track_rms);
          if (tbt_sector_interrupted(s) != 0) begin
            $display("  offset %0.4f sector %0d: reset in mid-sector, not checked", offsets[o], s);
            continue;
          end
          if (tbt_sector_dropped(s) != 0) begin
            $display("  offset %0.4f sector %0d: read gate dropped, not checked", offsets[o], s);
            continue;
          end
          $display(
              "  offset %0.4f sector %0d: preamble rms %0.4f T, codeword rms %0.4f T, %0d slips",
              offsets[o], s, rms, track_rms, slips);
          if (slips != 0) failures++;
        end
        $display("  offset %0.4f: %0d records written back, frequency word %0d", offsets[o],
                 written_back, $signed(freq_memory));
        if (tbt_sector_count() != sectors) begin
          $display("  offset %0.4f: %0d of %0d sectors on the output", offsets[o],
                   tbt_sector_count(), sectors);
          failures++;
        end
        if (use_memory && written_back == 0) failures++;
      end
    end else if (test == "pullin") begin
      // a zero clamp holds the fit at a programmed word the residual away from the true word
      static real residuals[2] = '{-PULL_RESIDUAL, PULL_RESIDUAL};
      real peak;
      int peaked;
      int truth;
      $display("pull-in: first reads at -0.3%% and +0.3%%, fit residual %0.2f%% and %0.2f%%, %0d phases, snr %0.1f dB, limit %0.2f T",
               -100.0 * PULL_RESIDUAL, 100.0 * PULL_RESIDUAL, phases, snr, PULL_PEAK);
      worst = 0.0;
      runs  = 0;
      for (int o = 0; o < 3; o += 2) begin
        foreach (residuals[r]) begin
          for (int p = 0; p < phases; p++) begin
            truth = $rtoi($floor((1.0 / (1.0 + offsets[o]) - 1.0) * 1048576.0 + 0.5));
            freq_memory  = 16'd0;
            freq_learned = 1'b0;
            freq_clamp   = 16'd0;
            freq_prog    = 16'(truth + $rtoi($floor(residuals[r] * 1048576.0 + 0.5)));
            run_channel(offsets[o], 0.2 + real'(p) / real'(phases), snr, 300 + 10 * o + 4 * r + p, 4096,
                        1, 1, 1400);
            runs++;
            if (tbt_sector_count() != 1) begin
              $display("  offset %0.4f residual %0.4f phase %0d: no sector on the output", offsets[o],
                       residuals[r], p);
              failures++;
              continue;
            end
            tbt_sector_result(0, rms, scored, slips, track_rms);
            tbt_sector_peak(0, peak, peaked);
            if (peak > worst) worst = peak;
            $display("  offset %0.4f residual %0.4f phase %0d: peak %0.3f T over %0d samples, %0d slips",
                     offsets[o], residuals[r], p, peak, peaked, slips);
            if (peaked < 900 || slips != 0 || peak >= PULL_PEAK) failures++;
          end
        end
      end
      $display("  %0d runs, worst peak %0.3f T, %0d fits", runs, worst, fits);
      if (fits != runs) failures++;
    end else if (test == "fit_erase") begin
      // erased lanes in the estimator window: window word i is input word i + 1 with zps_skip 1
      static int firsts[4] = '{1, 22, 22, 18};
      static int lasts[4] = '{1, 22, 22, 22};
      static logic [3:0] lanes[4] = '{4'hf, 4'hf, 4'h1, 4'hf};
      $display("erased window: first reads at -0.3%%, 0 and +0.3%%, %0d phases, snr %0.1f dB", phases, snr);
      runs = 0;
      foreach (firsts[e]) begin
        foreach (offsets[o]) begin
          for (int p = 0; p < phases; p++) begin
            freq_memory  = 16'd0;
            freq_learned = 1'b0;
            erase_sector = 0;
            erase_first  = firsts[e];
            erase_last   = lasts[e];
            erase_lanes  = lanes[e];
            run_channel(offsets[o], 0.15 + real'(p) / real'(phases), snr, 500 + 20 * e + 5 * o + p, 4096, 1, 1,
                        1400);
            runs++;
            if (tbt_sector_count() != 1) begin
              $display("  words %0d to %0d lanes %h offset %0.4f phase %0d: no sector on the output", firsts[e],
                       lasts[e], lanes[e], offsets[o], p);
              failures++;
              continue;
            end
            tbt_sector_result(0, rms, scored, slips, track_rms);
            if (slips != 0) begin
              $display("  words %0d to %0d lanes %h offset %0.4f phase %0d: %0d slips", firsts[e], lasts[e],
                       lanes[e], offsets[o], p, slips);
              failures++;
            end
          end
        end
      end
      $display("  %0d runs, %0d fits reported (none expected)", runs, fits);
      if (fits != 0) failures++;
    end else if (test == "learn") begin
      // first read, then a sector with an adc gap, then a learned sector with a narrow clamp
      int truth;
      truth = $rtoi($floor((1.0 / (1.0 + 0.002) - 1.0) * 1048576.0 + 0.5));
      $display("learned frequency: four sectors at +0.2%% (word %0d), snr %0.1f dB", truth, snr);
      use_memory   = 1;
      freq_memory  = 16'd0;
      freq_learned = 1'b0;
      freq_clamp   = 16'd3146;
      erase_sector = 1;
      fork
        run_channel(0.002, 0.61, snr, 41, 4096, 4, 1, 4 * 1240 + 400);
        begin
          // narrow the clamp once the third sector starts at the input
          wait (input_sector == 2);
          freq_clamp = 16'd1000;
        end
      join
      $display("  records %p, clamp events %p, fits %p", record_words, record_clamps, fit_words);
      if (fit_words.size() != 1) begin
        $display("  expected exactly one first-read fit");
        failures++;
      end else if (fit_words[0] < truth - 300 || fit_words[0] > truth + 300) begin
        $display("  fit %0d is more than 300 from the true word", fit_words[0]);
        failures++;
      end
      // sector 1 is erased and presents no record
      if (record_words.size() != 3) begin
        $display("  expected records of sectors 0, 2 and 3 only");
        failures++;
      end else begin
        if (record_words[0] < truth - 100 || record_words[0] > truth + 100 || record_clamps[0] != 0) begin
          $display("  record of sector 0 is %0d", record_words[0]);
          failures++;
        end
        if (record_words[1] != -1000 || record_clamps[1] != 1 || record_words[2] != -1000 ||
            record_clamps[2] != 1) begin
          $display("  records of sectors 2 and 3 are not clamped to -1000 with the event");
          failures++;
        end
      end
      for (int s = 0; s < tbt_sector_count(); s++) begin
        tbt_sector_result(s, rms, scored, slips, track_rms);
        if (slips != 0) begin
          $display("  sector %0d: %0d slips", s, slips);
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
