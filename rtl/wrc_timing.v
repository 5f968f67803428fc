module wrc_timing (
    input wire clk,
    input wire rst_n,

    // from the front end
    input wire        fe_valid,
    input wire [31:0] fe_data,
    input wire [ 3:0] fe_erase,
    input wire [21:0] fe_sb,

    // tracking error records of the equalizer
    input wire        te_valid,
    input wire [23:0] te_error,
    input wire [ 2:0] te_seq,

    // to the equalizer
    output wire        tr_valid,
    output wire [ 2:0] tr_count,
    output wire [39:0] tr_data,
    output wire [ 4:0] tr_erase,
    output wire [ 4:0] tr_track,
    output wire [21:0] tr_sb,

    // interpolation instants, for measurement only
    output wire [14:0] tr_index,
    output wire [39:0] tr_mu,

    // settings
    input wire [ 1:0] cfg_zps_skip,
    input wire        cfg_fit_en,
    input wire [15:0] cfg_freq_clamp,
    input wire [ 7:0] cfg_acq_bits,
    input wire [ 4:0] cfg_acq_gear,
    input wire [ 2:0] cfg_acq_comp,
    input wire        cfg_trk_en,
    input wire [11:0] cfg_trk_gear,
    input wire [63:0] zone_freq_init,
    input wire [ 3:0] zone_freq_learned,
    input wire [63:0] zone_freq_prog,
    input wire [31:0] zone_g1,
    input wire [31:0] zone_g2,
    input wire [19:0] zone_acq_kp1,
    input wire [19:0] zone_acq_kp2,
    input wire [19:0] zone_acq_ki1,
    input wire [19:0] zone_acq_ki2,
    input wire [35:0] zone_trk_kp1,
    input wire [35:0] zone_trk_kp2,
    input wire [35:0] zone_trk_ki1,
    input wire [35:0] zone_trk_ki2,

    // write-back, status and events
    output wire        wb_valid,
    output wire [ 2:0] wb_seq,
    output wire [15:0] wb_freq,
    output wire        st_fit_valid,
    output wire [15:0] st_fit_freq,
    output wire        evt_freq_sat,
    output wire        evt_phase_sat,
    output wire        evt_fit_clamp,
    output wire        evt_wb_clamp
);

  `include "wrc_defs.vh"

  localparam LANES = WRC_TR_LANES;
  localparam WORD_W = WRC_LANES * WRC_FE_W;
  localparam DATA_W = LANES * WRC_TR_W;
  localparam INDEX_W = 3;
  localparam MU_W = 8;
  localparam DELAY_WORDS = 24;
  localparam NUMBER_W = 8;
  localparam FREQ_W = 16;
  localparam I_W = 24;
  localparam ACQ_SHIFT_W = 5;
  localparam GAIN_W = 9;
  localparam GEAR_COUNT_W = 12;
  localparam ACQ_COUNT_W = 5;
  localparam [ACQ_COUNT_W-1:0] ACQ_COUNT_MAX = 31;
  localparam [GEAR_COUNT_W-1:0] TRK_COUNT_MAX = 4095;
  localparam [GEAR_COUNT_W-1:0] PULL_CYCLES = 128;

  // unsigned strides for the zone field selects
  localparam [31:0] FREQ_STRIDE = FREQ_W;
  localparam [31:0] ACQ_STRIDE = ACQ_SHIFT_W;
  localparam [31:0] GAIN_STRIDE = GAIN_W;
  localparam [31:0] TARGET_STRIDE = WRC_TARGET_W;

  // delay line slots around the nco word
  localparam SLOT_NCO = DELAY_WORDS - 1;
  localparam SLOT_NEXT = DELAY_WORDS - 2;
  localparam SLOT_AFTER = DELAY_WORDS - 3;

  integer                  lane;
  integer                  slot;

  wire                     step = fe_valid;

  // preamble estimator on the arriving words
  wire                     zps_ref;
  wire                     fit_ready;
  wire signed [   I_W-1:0] fit_freq;
  wire                     fit_clamped;
  wire                     load_ready;
  wire        [      24:0] load_phi;
  wire        [       1:0] load_q;

  reg                      fit_reg;
  reg signed  [   I_W-1:0] commit_freq_reg;
  reg         [FREQ_W-1:0] prog_reg;
  reg         [FREQ_W-1:0] clamp_reg;

  wrc_timing_zps u_zps (
      .clk         (clk),
      .rst_n       (rst_n),
      .fe_valid    (fe_valid),
      .fe_data     (fe_data),
      .fe_erase    (fe_erase),
      .fe_sos      (fe_sb[WRC_SB_SOS]),
      .fe_eos      (fe_sb[WRC_SB_EOS]),
      .cfg_zps_skip(cfg_zps_skip),
      .sector_fit  (fit_reg),
      .sector_freq (commit_freq_reg),
      .sector_prog ($signed(prog_reg)),
      .sector_clamp(clamp_reg),
      .zps_ref     (zps_ref),
      .fit_ready   (fit_ready),
      .fit_freq    (fit_freq),
      .fit_clamped (fit_clamped),
      .load_ready  (load_ready),
      .load_phi    (load_phi),
      .load_q      (load_q)
  );

  // delay line; the coefficients of word k are formed from its neighbours one step before its nco step
  reg                dl_valid_reg[0:DELAY_WORDS-1];
  reg                dl_ref_reg  [0:DELAY_WORDS-1];
  reg [  WORD_W-1:0] dl_data_reg [0:DELAY_WORDS-1];
  reg [         3:0] dl_erase_reg[0:DELAY_WORDS-1];
  reg [WRC_SB_W-1:0] dl_sb_reg   [0:DELAY_WORDS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < DELAY_WORDS; slot = slot + 1) begin
        dl_valid_reg[slot] <= 1'b0;
        dl_ref_reg[slot]   <= 1'b0;
        dl_data_reg[slot]  <= {WORD_W{1'b0}};
        dl_erase_reg[slot] <= 4'd0;
        dl_sb_reg[slot]    <= {WRC_SB_W{1'b0}};
      end
    end else if (step) begin
      dl_valid_reg[0] <= 1'b1;
      dl_ref_reg[0]   <= zps_ref;
      dl_data_reg[0]  <= fe_data;
      dl_erase_reg[0] <= fe_erase;
      dl_sb_reg[0]    <= fe_sb;
      for (slot = 1; slot < DELAY_WORDS; slot = slot + 1) begin
        dl_valid_reg[slot] <= dl_valid_reg[slot-1];
        dl_ref_reg[slot]   <= dl_ref_reg[slot-1];
        dl_data_reg[slot]  <= dl_data_reg[slot-1];
        dl_erase_reg[slot] <= dl_erase_reg[slot-1];
        dl_sb_reg[slot]    <= dl_sb_reg[slot-1];
      end
    end
  end

  // farrow coefficients of every base index
  wire [39:0] coef_t1;
  wire [79:0] coef_c1;
  wire [79:0] coef_c2;
  wire [79:0] coef_c3;
  wire [ 4:0] coef_erase;

  wrc_farrow_coef u_coef (
      .clk       (clk),
      .rst_n     (rst_n),
      .step      (step),
      .prev_data (dl_data_reg[SLOT_NCO][31:16]),
      .prev_erase(dl_erase_reg[SLOT_NCO][3:2]),
      .cur_data  (dl_data_reg[SLOT_NEXT]),
      .cur_erase (dl_erase_reg[SLOT_NEXT]),
      .next_data (dl_data_reg[SLOT_AFTER][15:0]),
      .next_erase(dl_erase_reg[SLOT_AFTER][1:0]),
      .coef_t1   (coef_t1),
      .coef_c1   (coef_c1),
      .coef_c2   (coef_c2),
      .coef_c3   (coef_c3),
      .coef_erase(coef_erase)
  );

  // sector sequence at the nco
  localparam MODE_W = 2;
  localparam [MODE_W-1:0] MODE_IDLE = 2'd0;
  localparam [MODE_W-1:0] MODE_WAIT = 2'd1;
  localparam [MODE_W-1:0] MODE_ACQ = 2'd2;
  localparam [MODE_W-1:0] MODE_TRACK = 2'd3;

  wire word_valid = dl_valid_reg[SLOT_NCO];
  wire [WRC_SB_W-1:0] word_sb = dl_sb_reg[SLOT_NCO];
  wire word_erased = word_valid && (dl_erase_reg[SLOT_NCO] != 4'd0);
  wire word_sos = word_valid && word_sb[WRC_SB_SOS];
  wire word_eos = word_valid && word_sb[WRC_SB_EOS];

  reg open_reg;
  reg loaded_reg;
  reg link_reg;
  reg [WRC_SEQ_W-1:0] seq_reg;
  reg [ACQ_COUNT_W-1:0] acq_count_reg;
  reg [GEAR_COUNT_W-1:0] trk_count_reg;

  reg [ACQ_SHIFT_W-1:0] acq_kp1_reg;
  reg [ACQ_SHIFT_W-1:0] acq_kp2_reg;
  reg [ACQ_SHIFT_W-1:0] acq_ki1_reg;
  reg [ACQ_SHIFT_W-1:0] acq_ki2_reg;
  reg [GAIN_W-1:0] trk_kp1_reg;
  reg [GAIN_W-1:0] trk_kp2_reg;
  reg [GAIN_W-1:0] trk_ki1_reg;
  reg [GAIN_W-1:0] trk_ki2_reg;

  wire [WRC_ZONE_W-1:0] word_zone = word_sb[WRC_SB_ZONE_LSB+:WRC_ZONE_W];
  wire [WRC_SEQ_W-1:0] word_seq = word_sb[WRC_SB_SEQ_LSB+:WRC_SEQ_W];
  wire [31:0] zone_index = {30'd0, word_zone};
  wire [FREQ_W-1:0] zone_freq = zone_freq_init[FREQ_STRIDE*zone_index+:FREQ_W];
  wire signed [I_W-1:0] commit_value = $signed({zone_freq, 8'd0});

  // the load is applied in the step before the load cycle, which is in the next slot
  wire open_now = word_sos || open_reg;
  wire load_next = dl_valid_reg[SLOT_NEXT] && dl_ref_reg[SLOT_NEXT] && open_now && !word_eos &&
                   !loaded_reg && load_ready;
  wire loaded_now = !word_sos && loaded_reg;

  wire [1:0] cycle_q;
  wire [NUMBER_W-1:0] cycle_number;
  // global fields of the sector, latched at the commit
  reg [7:0] acq_bits_reg;
  reg [4:0] acq_gear_reg;
  reg [2:0] acq_comp_reg;
  reg trk_en_reg;
  reg [11:0] trk_gear_reg;
  reg [WRC_TARGET_W-1:0] g1_reg;
  reg [WRC_TARGET_W-1:0] g2_reg;
  reg erased_reg;

  wire acq_left = cycle_number < acq_bits_reg;

  reg [MODE_W-1:0] mode;
  always @(*) begin
    if (!word_valid || !open_now || word_eos) mode = MODE_IDLE;
    else if (!loaded_now) mode = MODE_WAIT;
    else if (acq_left) mode = MODE_ACQ;
    else if (trk_en_reg) mode = MODE_TRACK;
    else mode = MODE_IDLE;
  end

  wire [ACQ_COUNT_W-1:0] acq_count = acq_count_reg;
  wire [GEAR_COUNT_W-1:0] trk_count = word_sos ? {GEAR_COUNT_W{1'b0}} : trk_count_reg;
  wire acq_first = acq_count < acq_gear_reg;
  wire trk_first = trk_count < trk_gear_reg;
  wire trk_pull = fit_reg && (trk_count < PULL_CYCLES);

  // a first read also tracks in its acquisition cycles
  wire take = word_valid && (mode == MODE_TRACK || (mode == MODE_ACQ && fit_reg && trk_en_reg));


  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg        <= 1'b0;
      loaded_reg      <= 1'b0;
      link_reg        <= 1'b0;
      seq_reg         <= {WRC_SEQ_W{1'b0}};
      acq_count_reg   <= ACQ_COUNT_MAX;
      trk_count_reg   <= {GEAR_COUNT_W{1'b0}};
      acq_kp1_reg     <= {ACQ_SHIFT_W{1'b0}};
      acq_kp2_reg     <= {ACQ_SHIFT_W{1'b0}};
      acq_ki1_reg     <= {ACQ_SHIFT_W{1'b0}};
      acq_ki2_reg     <= {ACQ_SHIFT_W{1'b0}};
      trk_kp1_reg     <= {GAIN_W{1'b0}};
      trk_kp2_reg     <= {GAIN_W{1'b0}};
      trk_ki1_reg     <= {GAIN_W{1'b0}};
      trk_ki2_reg     <= {GAIN_W{1'b0}};
      acq_bits_reg    <= 8'd0;
      acq_gear_reg    <= 5'd0;
      acq_comp_reg    <= 3'd0;
      trk_en_reg      <= 1'b0;
      trk_gear_reg    <= 12'd0;
      fit_reg         <= 1'b0;
      commit_freq_reg <= {I_W{1'b0}};
      prog_reg        <= {FREQ_W{1'b0}};
      clamp_reg       <= {FREQ_W{1'b0}};
      g1_reg          <= {WRC_TARGET_W{1'b0}};
      g2_reg          <= {WRC_TARGET_W{1'b0}};
      erased_reg      <= 1'b0;
    end else if (step && word_valid) begin
      erased_reg <= (!word_sos && erased_reg) || word_erased;
      open_reg   <= open_now && !word_eos;
      loaded_reg <= loaded_now || load_next;
      link_reg   <= mode == MODE_ACQ;
      if (load_next) acq_count_reg <= {ACQ_COUNT_W{1'b0}};
      else if (acq_count != ACQ_COUNT_MAX) acq_count_reg <= acq_count + 1'b1;
      else acq_count_reg <= ACQ_COUNT_MAX;
      if (take && trk_count != TRK_COUNT_MAX) trk_count_reg <= trk_count + 1'b1;
      else trk_count_reg <= trk_count;
      if (word_sos) begin
        seq_reg         <= word_seq;
        acq_kp1_reg     <= zone_acq_kp1[ACQ_STRIDE*zone_index+:ACQ_SHIFT_W];
        acq_kp2_reg     <= zone_acq_kp2[ACQ_STRIDE*zone_index+:ACQ_SHIFT_W];
        acq_ki1_reg     <= zone_acq_ki1[ACQ_STRIDE*zone_index+:ACQ_SHIFT_W];
        acq_ki2_reg     <= zone_acq_ki2[ACQ_STRIDE*zone_index+:ACQ_SHIFT_W];
        trk_kp1_reg     <= zone_trk_kp1[GAIN_STRIDE*zone_index+:GAIN_W];
        trk_kp2_reg     <= zone_trk_kp2[GAIN_STRIDE*zone_index+:GAIN_W];
        trk_ki1_reg     <= zone_trk_ki1[GAIN_STRIDE*zone_index+:GAIN_W];
        trk_ki2_reg     <= zone_trk_ki2[GAIN_STRIDE*zone_index+:GAIN_W];
        acq_bits_reg    <= cfg_acq_bits;
        acq_gear_reg    <= cfg_acq_gear;
        acq_comp_reg    <= cfg_acq_comp;
        trk_en_reg      <= cfg_trk_en;
        trk_gear_reg    <= cfg_trk_gear;
        fit_reg         <= cfg_fit_en && !zone_freq_learned[word_zone];
        commit_freq_reg <= commit_value;
        prog_reg        <= zone_freq_prog[FREQ_STRIDE*zone_index+:FREQ_W];
        clamp_reg       <= cfg_freq_clamp;
        g1_reg          <= zone_g1[TARGET_STRIDE*zone_index+:WRC_TARGET_W];
        g2_reg          <= zone_g2[TARGET_STRIDE*zone_index+:WRC_TARGET_W];
      end
    end
  end

  // commit, first-read preset and write-back
  wire commit = step && word_sos;
  wire preset_word = dl_valid_reg[SLOT_AFTER] && dl_ref_reg[SLOT_AFTER];
  wire preset_eos = (dl_valid_reg[SLOT_NEXT] && dl_sb_reg[SLOT_NEXT][WRC_SB_EOS]) || word_eos;
  wire preset_open = step && open_now && !word_sos && !preset_eos;
  wire preset = preset_open && preset_word && fit_reg && fit_ready;

  wire signed [23:0] correction;
  wire signed [23:0] integrator;

  // learned frequency clamped to the window around the programmed word
  localparam WINDOW_W = FREQ_W + 2;
  localparam signed [WINDOW_W-1:0] FREQ_MAX = (1 <<< (FREQ_W - 1)) - 1;
  localparam signed [WINDOW_W-1:0] FREQ_MIN = -(1 <<< (FREQ_W - 1));

  wire signed [WINDOW_W-1:0] learned = $signed(
      {{2{integrator[I_W-1]}}, integrator[I_W-1:I_W-FREQ_W]}
  );
  wire signed [WINDOW_W-1:0] window_low = $signed(
      {{2{prog_reg[FREQ_W-1]}}, prog_reg}
  ) - $signed(
      {2'b00, clamp_reg}
  );
  wire signed [WINDOW_W-1:0] window_high = $signed(
      {{2{prog_reg[FREQ_W-1]}}, prog_reg}
  ) + $signed(
      {2'b00, clamp_reg}
  );
  wire signed [WINDOW_W-1:0] learned_windowed = (learned < window_low) ? window_low :
                                                (learned > window_high) ? window_high : learned;
  wire signed [WINDOW_W-1:0] learned_saturated = (learned_windowed > FREQ_MAX) ? FREQ_MAX :
                                                 (learned_windowed < FREQ_MIN) ? FREQ_MIN : learned_windowed;
  wire wb_now = step && word_eos && open_reg && !erased_reg && !word_erased;

  reg wb_valid_reg;
  reg [WRC_SEQ_W-1:0] wb_seq_reg;
  reg [FREQ_W-1:0] wb_freq_reg;
  reg wb_clamp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_reg <= 1'b0;
      wb_seq_reg   <= {WRC_SEQ_W{1'b0}};
      wb_freq_reg  <= {FREQ_W{1'b0}};
      wb_clamp_reg <= 1'b0;
    end else begin
      wb_valid_reg <= wb_now;
      wb_clamp_reg <= wb_now && (learned_saturated != learned);
      if (wb_now) begin
        wb_seq_reg  <= seq_reg;
        wb_freq_reg <= learned_saturated[FREQ_W-1:0];
      end
    end
  end

  assign wb_valid = wb_valid_reg;
  assign wb_seq = wb_seq_reg;
  assign wb_freq = wb_freq_reg;
  assign evt_wb_clamp = wb_clamp_reg;

  // fit status in the cycle after a first-read load
  reg fit_valid_reg;
  reg fit_clamp_reg;
  reg [FREQ_W-1:0] fit_status_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fit_valid_reg  <= 1'b0;
      fit_clamp_reg  <= 1'b0;
      fit_status_reg <= {FREQ_W{1'b0}};
    end else begin
      fit_valid_reg <= step && load_next && fit_reg;
      fit_clamp_reg <= step && load_next && fit_reg && fit_clamped;
      if (step && load_next && fit_reg) fit_status_reg <= fit_freq[I_W-1:I_W-FREQ_W];
    end
  end

  assign st_fit_valid  = fit_valid_reg;
  assign st_fit_freq   = fit_status_reg;
  assign evt_fit_clamp = fit_clamp_reg;

  // nco
  wire [ 2:0] inst_count;
  wire [14:0] inst_index;
  wire [39:0] inst_mu;
  wire [25:0] nco_phase;

  wrc_nco u_nco (
      .clk           (clk),
      .rst_n         (rst_n),
      .step          (step),
      .cycle_valid   (word_valid),
      .sector_start  (word_sos),
      .load          (load_next),
      .load_phi      (load_phi),
      .load_q        (load_q),
      .correction    (correction),
      .integrator    (integrator),
      .inst_count_reg(inst_count),
      .inst_index_reg(inst_index),
      .inst_mu_reg   (inst_mu),
      .cycle_q       (cycle_q),
      .cycle_number  (cycle_number),
      .phase         (nco_phase)
  );

  // cycle control, carried with the instants
  localparam CTL_W = 1 + 1 + 1 + LANES + LANES + LANES + 2 * ACQ_SHIFT_W + WRC_SB_W;
  localparam CTL_SB_LSB = 0;
  localparam CTL_AI_LSB = CTL_SB_LSB + WRC_SB_W;
  localparam CTL_AP_LSB = CTL_AI_LSB + ACQ_SHIFT_W;
  localparam CTL_TRACKS_LSB = CTL_AP_LSB + ACQ_SHIFT_W;
  localparam CTL_LABEL_LSB = CTL_TRACKS_LSB + LANES;
  localparam CTL_USE_LSB = CTL_LABEL_LSB + LANES;
  localparam CTL_LINK = CTL_USE_LSB + LANES;
  localparam CTL_ACQ = CTL_LINK + 1;
  localparam CTL_VALID = CTL_ACQ + 1;

  reg [LANES-1:0] use_lanes;
  reg [LANES-1:0] track_lanes;
  reg [LANES-1:0] labels;
  reg [      1:0] label_phase;
  reg [      8:0] lane_number;

  // preamble bit phases 0 and 1 are the positive half of the pattern
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_number = {1'b0, cycle_number} + lane[8:0];
      use_lanes[lane] = lane_number < {1'b0, acq_bits_reg};
      track_lanes[lane] = (mode == MODE_ACQ || mode == MODE_TRACK) && trk_en_reg && (fit_reg || !use_lanes[lane]);
      label_phase = cycle_q + lane[1:0];
      labels[lane] = label_phase < 2'd2;
    end
  end

  wire [CTL_W-1:0] ctl_now = {
    word_valid,
    mode == MODE_ACQ,
    link_reg,
    use_lanes,
    labels,
    track_lanes,
    acq_first ? acq_kp1_reg : acq_kp2_reg,
    acq_first ? acq_ki1_reg : acq_ki2_reg,
    word_sb
  };

  reg [CTL_W-1:0] ctl1_reg;
  reg [CTL_W-1:0] ctl2_reg;
  reg [CTL_W-1:0] ctl3_reg;
  reg [CTL_W-1:0] ctl4_reg;

  reg [2:0] count2_reg;
  reg [2:0] count3_reg;
  reg [14:0] index2_reg;
  reg [14:0] index3_reg;
  reg [39:0] mu2_reg;
  reg [39:0] mu3_reg;

  reg tr_valid_reg;
  reg [2:0] tr_count_reg;
  reg [14:0] tr_index_reg;
  reg [39:0] tr_mu_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl1_reg     <= {CTL_W{1'b0}};
      ctl2_reg     <= {CTL_W{1'b0}};
      ctl3_reg     <= {CTL_W{1'b0}};
      ctl4_reg     <= {CTL_W{1'b0}};
      count2_reg   <= 3'd0;
      count3_reg   <= 3'd0;
      index2_reg   <= 15'd0;
      index3_reg   <= 15'd0;
      mu2_reg      <= 40'd0;
      mu3_reg      <= 40'd0;
      tr_valid_reg <= 1'b0;
      tr_count_reg <= 3'd0;
      tr_index_reg <= 15'd0;
      tr_mu_reg    <= 40'd0;
    end else begin
      tr_valid_reg <= step && ctl3_reg[CTL_W-1];
      if (step) begin
        ctl1_reg     <= ctl_now;
        ctl2_reg     <= ctl1_reg;
        ctl3_reg     <= ctl2_reg;
        ctl4_reg     <= ctl3_reg;
        count2_reg   <= inst_count;
        count3_reg   <= count2_reg;
        index2_reg   <= inst_index;
        index3_reg   <= index2_reg;
        mu2_reg      <= inst_mu;
        mu3_reg      <= mu2_reg;
        tr_count_reg <= count3_reg;
        tr_index_reg <= index3_reg;
        tr_mu_reg    <= mu3_reg;
      end
    end
  end

  // interpolator lanes
  wire [DATA_W-1:0] lane_sample;
  wire [ LANES-1:0] lane_erase;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      wrc_farrow_lane u_lane (
          .clk       (clk),
          .rst_n     (rst_n),
          .step      (step),
          .coef_t1   (coef_t1),
          .coef_c1   (coef_c1),
          .coef_c2   (coef_c2),
          .coef_c3   (coef_c3),
          .coef_erase(coef_erase),
          .lane_on   (g < inst_count),
          .index     (inst_index[INDEX_W*g+:INDEX_W]),
          .mu        (inst_mu[MU_W*g+:MU_W]),
          .sample_reg(lane_sample[WRC_TR_W*g+:WRC_TR_W]),
          .erase_reg (lane_erase[g])
      );
    end
  endgenerate

  // lanes past the count read as zero
  reg [DATA_W-1:0] out_data;
  reg [ LANES-1:0] out_erase;
  reg [ LANES-1:0] out_track;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      out_data[WRC_TR_W*lane+:WRC_TR_W] = (lane[2:0] < tr_count_reg) ? lane_sample[WRC_TR_W*lane+:WRC_TR_W] :
                                                                        {WRC_TR_W{1'b0}};
      out_erase[lane] = (lane[2:0] < tr_count_reg) && lane_erase[lane];
      out_track[lane] = (lane[2:0] < tr_count_reg) && ctl4_reg[CTL_TRACKS_LSB+lane];
    end
  end

  assign tr_valid = tr_valid_reg;
  assign tr_count = tr_count_reg;
  assign tr_data  = out_data;
  assign tr_erase = out_erase;
  assign tr_track = out_track;
  assign tr_sb    = ctl4_reg[WRC_SB_W-1:0];
  assign tr_index = tr_index_reg;
  assign tr_mu    = tr_mu_reg;

  // tracking take in the nco step of a tracking cycle, with that cycle's gear
  wire signed [37:0] track_product_p;
  wire signed [37:0] track_product_i;
  wire        [ 5:0] track_shift_p;
  wire        [ 5:0] track_shift_i;

  wrc_timing_dd u_dd (
      .clk          (clk),
      .rst_n        (rst_n),
      .step         (step),
      .te_valid     (te_valid),
      .te_error     (te_error),
      .te_seq       (te_seq),
      .sector_seq   (seq_reg),
      .sector_g1    (g1_reg),
      .sector_g2    (g2_reg),
      .sector_kp1   (trk_kp1_reg),
      .sector_kp2   (trk_kp2_reg),
      .sector_ki1   (trk_ki1_reg),
      .sector_ki2   (trk_ki2_reg),
      .take         (take),
      .take_first   (trk_first),
      .take_pull    (trk_pull),
      .product_p_reg(track_product_p),
      .product_i_reg(track_product_i),
      .shift_p_reg  (track_shift_p),
      .shift_i_reg  (track_shift_i)
  );

  // loop filter
  wrc_timing_loop u_loop (
      .clk              (clk),
      .rst_n            (rst_n),
      .step             (step),
      .track_product_p  (track_product_p),
      .track_product_i  (track_product_i),
      .track_shift_p    (track_shift_p),
      .track_shift_i    (track_shift_i),
      .cycle_valid      (ctl4_reg[CTL_VALID]),
      .cycle_acq        (ctl4_reg[CTL_ACQ]),
      .cycle_link       (ctl4_reg[CTL_LINK]),
      .cycle_use        (ctl4_reg[CTL_USE_LSB+:LANES]),
      .cycle_label      (ctl4_reg[CTL_LABEL_LSB+:LANES]),
      .cycle_count      (tr_count_reg),
      .cycle_data       (out_data),
      .cycle_erase      (out_erase),
      .acq_shift_p      (ctl4_reg[CTL_AP_LSB+:ACQ_SHIFT_W]),
      .acq_shift_i      (ctl4_reg[CTL_AI_LSB+:ACQ_SHIFT_W]),
      .cfg_acq_comp     (acq_comp_reg),
      .clear            (step && load_next),
      .commit           (commit),
      .commit_value     (commit_value),
      .preset           (preset),
      .preset_value     (fit_freq),
      .correction       (correction),
      .integrator       (integrator),
      .evt_freq_sat_reg (evt_freq_sat),
      .evt_phase_sat_reg(evt_phase_sat)
  );

endmodule
