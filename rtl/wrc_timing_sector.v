module wrc_timing_sector (
    input wire clk,
    input wire rst_n,
    input wire step,

    // word at the nco and the load markers of the delay line around it
    input wire        word_valid,
    input wire [21:0] word_sb,
    input wire        word_erased,
    input wire        next_ref,
    input wire        next_eos,
    input wire        after_ref,

    // estimator results
    input wire        load_ready,
    input wire        fit_ready,
    input wire [15:0] fit_word,
    input wire        fit_clamped,

    // nco state of the cycle
    input wire signed [23:0] integrator,
    input wire        [ 7:0] cycle_number,
    input wire        [ 1:0] cycle_q,

    // settings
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

    // values latched for the sector
    output wire               sector_fit,
    output wire signed [23:0] sector_freq,
    output wire signed [15:0] sector_prog,
    output wire        [15:0] sector_clamp,
    output wire        [ 2:0] sector_seq,
    output wire        [ 7:0] sector_g1,
    output wire        [ 7:0] sector_g2,
    output wire        [ 8:0] sector_kp1,
    output wire        [ 8:0] sector_kp2,
    output wire        [ 8:0] sector_ki1,
    output wire        [ 8:0] sector_ki2,

    // loop control in the step of the nco word
    output wire               load_next,
    output wire               commit,
    output wire signed [23:0] commit_value,
    output wire               preset,
    output wire               take,
    output wire               take_first,
    output wire               take_pull,

    // control of the cycle, carried with its instants
    output wire       cycle_acq,
    output wire       cycle_link,
    output wire [4:0] cycle_use,
    output wire [4:0] cycle_label,
    output wire [4:0] cycle_track,
    output wire [4:0] cycle_acq_p,
    output wire [4:0] cycle_acq_i,
    output wire [2:0] cycle_acq_comp,

    // write-back, fit status and events
    output wire        wb_valid,
    output wire [ 2:0] wb_seq,
    output wire [15:0] wb_freq,
    output wire        st_fit_valid,
    output wire [15:0] st_fit_freq,
    output wire        evt_fit_clamp,
    output wire        evt_wb_clamp
);

  `include "wrc_defs.vh"

  localparam LANES = WRC_TR_LANES;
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

  localparam MODE_W = 2;
  localparam [MODE_W-1:0] MODE_IDLE = 2'd0;
  localparam [MODE_W-1:0] MODE_WAIT = 2'd1;
  localparam [MODE_W-1:0] MODE_ACQ = 2'd2;
  localparam [MODE_W-1:0] MODE_TRACK = 2'd3;

  integer lane;

  wire word_sos = word_valid && word_sb[WRC_SB_SOS];
  wire word_eos = word_valid && word_sb[WRC_SB_EOS];

  reg fit_reg;
  reg signed [I_W-1:0] commit_freq_reg;
  reg [FREQ_W-1:0] prog_reg;
  reg [FREQ_W-1:0] clamp_reg;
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
  assign commit_value = $signed({zone_freq, 8'd0});

  // the load is applied in the step before the load cycle, which is in the next slot
  wire open_now = word_sos || open_reg;
  assign load_next = next_ref && open_now && !word_eos && !loaded_reg && load_ready;
  wire loaded_now = !word_sos && loaded_reg;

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
  assign take = word_valid && (mode == MODE_TRACK || (mode == MODE_ACQ && fit_reg && trk_en_reg));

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
  assign commit = step && word_sos;
  wire preset_eos = next_eos || word_eos;
  wire preset_open = step && open_now && !word_sos && !preset_eos;
  assign preset = preset_open && after_ref && fit_reg && fit_ready;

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

  assign wb_valid     = wb_valid_reg;
  assign wb_seq       = wb_seq_reg;
  assign wb_freq      = wb_freq_reg;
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
      fit_valid_reg <= step && load_next && fit_reg && fit_ready;
      fit_clamp_reg <= step && load_next && fit_reg && fit_ready && fit_clamped;
      if (step && load_next && fit_reg && fit_ready) fit_status_reg <= fit_word;
    end
  end

  assign st_fit_valid  = fit_valid_reg;
  assign st_fit_freq   = fit_status_reg;
  assign evt_fit_clamp = fit_clamp_reg;

  // lanes of the cycle for the two detectors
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

  wire [ACQ_SHIFT_W-1:0] acq_shift_p = acq_first ? acq_kp1_reg : acq_kp2_reg;
  wire [ACQ_SHIFT_W-1:0] acq_shift_i = acq_first ? acq_ki1_reg : acq_ki2_reg;

  assign sector_fit     = fit_reg;
  assign sector_freq    = commit_freq_reg;
  assign sector_prog    = $signed(prog_reg);
  assign sector_clamp   = clamp_reg;
  assign sector_seq     = seq_reg;
  assign sector_g1      = g1_reg;
  assign sector_g2      = g2_reg;
  assign sector_kp1     = trk_kp1_reg;
  assign sector_kp2     = trk_kp2_reg;
  assign sector_ki1     = trk_ki1_reg;
  assign sector_ki2     = trk_ki2_reg;
  assign take_first     = trk_first;
  assign take_pull      = trk_pull;
  assign cycle_acq      = mode == MODE_ACQ;
  assign cycle_link     = link_reg;
  assign cycle_use      = use_lanes;
  assign cycle_label    = labels;
  assign cycle_track    = track_lanes;
  assign cycle_acq_p    = acq_shift_p;
  assign cycle_acq_i    = acq_shift_i;
  assign cycle_acq_comp = acq_comp_reg;

endmodule
