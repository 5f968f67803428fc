module wrc_equalizer (
    input wire clk,
    input wire rst_n,

    // interpolated samples
    input wire        tr_valid,
    input wire [ 2:0] tr_count,
    input wire [39:0] tr_data,
    input wire [ 4:0] tr_erase,
    input wire [ 4:0] tr_track,
    input wire [21:0] tr_sb,

    // equalized samples and tentative decisions
    output wire        eq_valid,
    output wire [ 2:0] eq_count,
    output wire [39:0] eq_data,
    output wire [ 4:0] eq_dec,
    output wire [21:0] eq_sb,
    output wire [35:0] eq_desc,

    // tracking timing error
    output wire        te_valid,
    output wire [ 2:0] te_seq,
    output wire [23:0] te_error,
    output wire [ 2:0] te_count,

    // decision-directed dc and agc errors
    output wire        dd_valid,
    output wire [ 2:0] dd_seq,
    output wire [12:0] dd_dc_error,
    output wire [12:0] dd_agc_error,

    // zone coefficients and settings
    input wire [767:0] zone_taps,
    input wire [ 31:0] zone_g1,
    input wire [ 31:0] zone_g2,
    input wire [ 19:0] zone_eq_tap_shift,
    input wire [ 19:0] zone_eq_target_shift,
    input wire         cfg_eq_adapt_taps,
    input wire         cfg_eq_adapt_target,
    input wire         cfg_eq_freeze,

    // write-back
    output wire         wb_valid,
    output wire [  2:0] wb_seq,
    output wire [191:0] wb_taps,
    output wire [  7:0] wb_g1,
    output wire [  7:0] wb_g2,

    output wire evt_saturation,
    output wire evt_adapt_limit
);

  `include "wrc_defs.vh"

  localparam LANES = WRC_TR_LANES;
  localparam TAPS = 16;
  localparam TAP_W = 12;
  localparam TAPS_W = TAPS * TAP_W;
  localparam SHIFT_W = 5;
  localparam LEVEL_W = 10;
  localparam TARGET_PAIR_W = 2 * WRC_TARGET_W;
  localparam WORD_W = LANES * WRC_EQ_W;

  // the line holds the 15 samples before the word and its five lanes
  localparam HISTORY = 15;
  localparam LINE_SAMPLES = HISTORY + LANES;
  localparam LINE_W = LINE_SAMPLES * WRC_EQ_W;
  localparam HISTORY_W = HISTORY * WRC_EQ_W;

  // output lane i holds the sample at line position LOOKBACK + i
  localparam LOOKBACK = 7;

  // sideband bits that pass through
  localparam [WRC_SB_W-1:0] SB_PASS_MASK = (22'h1 << WRC_SB_SOS) | (22'h1 << WRC_SB_EOS) |
      (22'h7 << WRC_SB_SEQ_LSB) | (22'h3 << WRC_SB_ZONE_LSB) | (22'hff << WRC_SB_TAG_LSB);

  // fir sideband: count, usable lanes, sideband word, committed target
  localparam SIDE_W = WRC_COUNT_W + LANES + WRC_SB_W + TARGET_PAIR_W;
  localparam SIDE_DESC_LSB = 0;
  localparam SIDE_SB_LSB = TARGET_PAIR_W;
  localparam SIDE_USABLE_LSB = SIDE_SB_LSB + WRC_SB_W;
  localparam SIDE_COUNT_LSB = SIDE_USABLE_LSB + LANES;

  wire                  sos = tr_sb[WRC_SB_SOS];
  wire [WRC_ZONE_W-1:0] zone = tr_sb[WRC_SB_ZONE_LSB+:WRC_ZONE_W];
  wire                  commit = tr_valid && sos;

  // input lanes, erased samples enter as zero
  reg  [    WORD_W-1:0] masked_data;

  always @* begin : p_mask
    integer lane;

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      masked_data[lane*WRC_EQ_W+:WRC_EQ_W] =
          tr_erase[lane] ? {WRC_EQ_W{1'b0}} : tr_data[lane*WRC_EQ_W+:WRC_EQ_W];
    end
  end

  // sample history, shifted by the count
  reg [    HISTORY_W-1:0] history_data_reg;
  reg [      HISTORY-1:0] history_erase_reg;
  reg [      HISTORY-1:0] history_track_reg;
  reg [    HISTORY_W-1:0] history_data_next;
  reg [      HISTORY-1:0] history_erase_next;
  reg [      HISTORY-1:0] history_track_next;

  wire [       LINE_W-1:0] line_data = {masked_data, history_data_reg};
  wire [ LINE_SAMPLES-1:0] line_erase = {tr_erase, history_erase_reg};
  wire [ LINE_SAMPLES-1:0] line_track = {tr_track, history_track_reg};

  always @* begin
    case (tr_count)
      3'd3: begin
        history_data_next  = line_data[3*WRC_EQ_W+:HISTORY_W];
        history_erase_next = line_erase[3+:HISTORY];
        history_track_next = line_track[3+:HISTORY];
      end
      3'd5: begin
        history_data_next  = line_data[5*WRC_EQ_W+:HISTORY_W];
        history_erase_next = line_erase[5+:HISTORY];
        history_track_next = line_track[5+:HISTORY];
      end
      default: begin
        history_data_next  = line_data[4*WRC_EQ_W+:HISTORY_W];
        history_erase_next = line_erase[4+:HISTORY];
        history_track_next = line_track[4+:HISTORY];
      end
    endcase
  end

  // line register, one cycle after tr_*
  reg                     line_valid_reg;
  reg [ WRC_COUNT_W-1:0] line_count_reg;
  reg [    WRC_SB_W-1:0] line_sb_reg;
  reg [      LINE_W-1:0] line_data_reg;
  reg [LINE_SAMPLES-1:0] line_erase_reg;
  reg [LINE_SAMPLES-1:0] line_track_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      history_data_reg  <= {HISTORY_W{1'b0}};
      history_erase_reg <= {HISTORY{1'b1}};
      history_track_reg <= {HISTORY{1'b0}};
      line_valid_reg    <= 1'b0;
    end else begin
      line_valid_reg <= tr_valid;
      if (tr_valid) begin
        history_data_reg  <= history_data_next;
        history_erase_reg <= history_erase_next;
        history_track_reg <= history_track_next;
      end
    end
  end

  always @(posedge clk) begin
    if (tr_valid) begin
      line_count_reg <= tr_count;
      line_sb_reg    <= tr_sb & SB_PASS_MASK;
      line_data_reg  <= line_data;
      line_erase_reg <= line_erase;
      line_track_reg <= line_track;
    end
  end

  // own erasure and usable lanes
  reg [LANES-1:0] own_erase;
  reg [LANES-1:0] usable;

  always @* begin : p_usable
    integer lane;

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      own_erase[lane] = line_erase_reg[LOOKBACK+lane];
      usable[lane] = lane[WRC_COUNT_W-1:0] < line_count_reg && line_track_reg[LOOKBACK+lane] &&
          !(|line_erase_reg[lane+:TAPS]);
    end
  end

  // zone selection for the commit
  reg [       TAPS_W-1:0] commit_taps;
  reg [TARGET_PAIR_W-1:0] commit_target;
  reg [      SHIFT_W-1:0] commit_tap_shift;
  reg [      SHIFT_W-1:0] commit_target_shift;

  always @* begin : p_zone
    integer zone_index;

    commit_taps         = zone_taps[0+:TAPS_W];
    commit_target       = {zone_g2[0+:WRC_TARGET_W], zone_g1[0+:WRC_TARGET_W]};
    commit_tap_shift    = zone_eq_tap_shift[0+:SHIFT_W];
    commit_target_shift = zone_eq_target_shift[0+:SHIFT_W];
    for (zone_index = 1; zone_index < WRC_ZONES; zone_index = zone_index + 1) begin
      if (zone == zone_index[WRC_ZONE_W-1:0]) begin
        commit_taps = zone_taps[zone_index*TAPS_W+:TAPS_W];
        commit_target = {
          zone_g2[zone_index*WRC_TARGET_W+:WRC_TARGET_W],
          zone_g1[zone_index*WRC_TARGET_W+:WRC_TARGET_W]
        };
        commit_tap_shift = zone_eq_tap_shift[zone_index*SHIFT_W+:SHIFT_W];
        commit_target_shift = zone_eq_target_shift[zone_index*SHIFT_W+:SHIFT_W];
      end
    end
  end

  // committed target for the descriptor
  reg [TARGET_PAIR_W-1:0] desc_target_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_target_reg <= {TARGET_PAIR_W{1'b0}};
    end else if (commit) begin
      desc_target_reg <= commit_target;
    end
  end

  // working set
  wire [       TAPS_W-1:0] work_taps;
  wire [TARGET_PAIR_W-1:0] work_target;

  // filter
  wire                     fir_valid;
  wire [       WORD_W-1:0] fir_data;
  wire [        LANES-1:0] fir_saturated;
  wire [  SIDE_W+TARGET_PAIR_W-1:0] fir_side;

  wrc_equalizer_fir #(
      .SIDE_W(SIDE_W + TARGET_PAIR_W)
  ) u_fir (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (line_valid_reg),
      .s_line     (line_data_reg),
      .s_erase    (own_erase),
      .s_side     ({work_target, line_count_reg, usable, line_sb_reg, desc_target_reg}),
      .taps       (work_taps),
      .m_valid    (fir_valid),
      .m_data     (fir_data),
      .m_saturated(fir_saturated),
      .m_side     (fir_side)
  );

  // tentative detector
  wire                     slice_valid;
  wire [  WRC_COUNT_W-1:0] slice_count;
  wire [       WORD_W-1:0] slice_data;
  wire [        LANES-1:0] slice_dec;
  wire [  LANES*LEVEL_W-1:0] slice_level;
  wire [       SIDE_W-WRC_COUNT_W-1:0] slice_side;

  wrc_tentative_slicer #(
      .SIDE_W(SIDE_W - WRC_COUNT_W)
  ) u_slicer (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (fir_valid),
      .s_count       (fir_side[SIDE_COUNT_LSB+:WRC_COUNT_W]),
      .s_data        (fir_data),
      .s_saturated   (fir_saturated),
      .s_target      (fir_side[SIDE_W+:TARGET_PAIR_W]),
      .s_side        (fir_side[0+:SIDE_COUNT_LSB]),
      .m_valid       (slice_valid),
      .m_count       (slice_count),
      .m_data        (slice_data),
      .m_dec         (slice_dec),
      .m_level       (slice_level),
      .m_side        (slice_side),
      .evt_saturation(evt_saturation)
  );

  wire [WRC_SB_W-1:0] slice_sb = slice_side[SIDE_SB_LSB+:WRC_SB_W];

  assign eq_valid = slice_valid;
  assign eq_count = slice_count;
  assign eq_data  = slice_data;
  assign eq_dec   = slice_dec;
  assign eq_sb    = slice_sb;
  assign eq_desc  = {{(WRC_DESC_W - TARGET_PAIR_W) {1'b0}}, slice_side[SIDE_DESC_LSB+:TARGET_PAIR_W]};

  // loop errors
  wire             sign_valid;
  wire [LANES-1:0] sign_nonzero;
  wire [LANES-1:0] sign_negative;
  wire [LANES-1:0] sign_dec1;
  wire [LANES-1:0] sign_dec2;
  wire [WRC_SEQ_W-1:0] sign_seq;
  wire             sign_eos;

  wrc_equalizer_error u_error (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (slice_valid),
      .s_count        (slice_count),
      .s_data         (slice_data),
      .s_dec          (slice_dec),
      .s_level        (slice_level),
      .s_usable       (slice_side[SIDE_USABLE_LSB+:LANES]),
      .s_seq          (slice_sb[WRC_SB_SEQ_LSB+:WRC_SEQ_W]),
      .s_eos          (slice_sb[WRC_SB_EOS]),
      .m_valid        (sign_valid),
      .m_sign_nonzero (sign_nonzero),
      .m_sign_negative(sign_negative),
      .m_dec1         (sign_dec1),
      .m_dec2         (sign_dec2),
      .m_seq          (sign_seq),
      .m_eos          (sign_eos),
      .te_valid       (te_valid),
      .te_seq         (te_seq),
      .te_error       (te_error),
      .te_count       (te_count),
      .dd_valid       (dd_valid),
      .dd_seq         (dd_seq),
      .dd_dc_error    (dd_dc_error),
      .dd_agc_error   (dd_agc_error)
  );

  // adaptation
  wrc_equalizer_lms u_lms (
      .clk                (clk),
      .rst_n              (rst_n),
      .commit             (commit),
      .commit_taps        (commit_taps),
      .commit_target      (commit_target),
      .commit_seq         (tr_sb[WRC_SB_SEQ_LSB+:WRC_SEQ_W]),
      .commit_tap_shift   (commit_tap_shift),
      .commit_target_shift(commit_target_shift),
      .commit_adapt_taps  (cfg_eq_adapt_taps),
      .commit_adapt_target(cfg_eq_adapt_target),
      .s_line             (line_data_reg),
      .s_valid            (sign_valid),
      .s_sign_nonzero     (sign_nonzero),
      .s_sign_negative    (sign_negative),
      .s_dec1             (sign_dec1),
      .s_dec2             (sign_dec2),
      .s_seq              (sign_seq),
      .s_eos              (sign_eos),
      .cfg_freeze         (cfg_eq_freeze),
      .taps               (work_taps),
      .target             (work_target),
      .wb_valid           (wb_valid),
      .wb_seq             (wb_seq),
      .wb_taps            (wb_taps),
      .wb_g1              (wb_g1),
      .wb_g2              (wb_g2),
      .evt_adapt_limit    (evt_adapt_limit)
  );

endmodule
