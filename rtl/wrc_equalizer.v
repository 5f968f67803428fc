module wrc_equalizer (
    input wire clk,
    input wire rst_n,

    // aligned samples
    input wire        al_valid,
    input wire [31:0] al_data,
    input wire [ 3:0] al_erase,
    input wire [21:0] al_sb,

    // equalized samples and tentative decisions
    output wire        eq_valid,
    output wire [31:0] eq_data,
    output wire [ 3:0] eq_dec,
    output wire [43:0] eq_error,
    output wire [21:0] eq_sb,
    output wire [35:0] eq_desc,

    // zone coefficients
    input wire [767:0] zone_taps,
    input wire [ 31:0] zone_g1,
    input wire [ 31:0] zone_g2,
    input wire         freeze,

    // write-back
    output wire         wb_valid,
    output wire [  2:0] wb_seq,
    output wire [191:0] wb_taps,
    output wire [  7:0] wb_g1,
    output wire [  7:0] wb_g2,

    output wire evt_saturation
);

  `include "wrc_defs.vh"

  localparam TAPS = 16;
  localparam TAP_W = 12;
  localparam TAPS_W = TAPS * TAP_W;
  localparam TARGET_PAIR_W = 2 * WRC_TARGET_W;
  localparam WORD_W = WRC_LANES * WRC_EQ_W;

  // the line holds the 19 samples that one output word needs
  localparam LINE_SAMPLES = 19;
  localparam LINE_W = LINE_SAMPLES * WRC_EQ_W;
  localparam LINE_KEEP = LINE_SAMPLES - WRC_LANES;

  // erasure flags from the output position on
  localparam ERASE_SAMPLES = 3 * WRC_LANES;
  localparam ERASE_KEEP = ERASE_SAMPLES - WRC_LANES;

  // sideband bits that pass through
  localparam [WRC_SB_W-1:0] SB_PASS_MASK = (22'h1 << WRC_SB_SOS) | (22'h1 << WRC_SB_EOS) |
      (22'h7 << WRC_SB_SEQ_LSB) | (22'h3 << WRC_SB_ZONE_LSB) | (22'hff << WRC_SB_TAG_LSB);

  reg                      line_valid_reg;
  reg  [     WRC_SB_W-1:0] line_sb_reg;
  reg  [       LINE_W-1:0] line_data_reg;
  reg  [       LINE_W-1:0] line_data_next;
  reg  [ERASE_SAMPLES-1:0] line_erase_reg;
  reg  [ERASE_SAMPLES-1:0] line_erase_next;
  reg  [       TAPS_W-1:0] taps_reg;
  reg  [       TAPS_W-1:0] taps_next;
  reg  [TARGET_PAIR_W-1:0] target_reg;
  reg  [TARGET_PAIR_W-1:0] target_next;
  reg                      wb_valid_reg;
  reg  [    WRC_SEQ_W-1:0] wb_seq_reg;

  wire                     sos;
  wire                     eos;
  wire [   WRC_ZONE_W-1:0] zone;
  wire [       WORD_W-1:0] masked_data;

  wire                     fir_valid;
  wire [       WORD_W-1:0] fir_data;
  wire [    WRC_LANES-1:0] fir_erase;
  wire [    WRC_LANES-1:0] fir_saturated;
  wire [     WRC_SB_W-1:0] fir_sb;
  wire [TARGET_PAIR_W-1:0] fir_target;

  assign sos  = al_sb[WRC_SB_SOS];
  assign eos  = al_sb[WRC_SB_EOS];
  assign zone = al_sb[WRC_SB_ZONE_LSB+:WRC_ZONE_W];

  // erased samples enter the filter as zero
  genvar lane;
  generate
    for (lane = 0; lane < WRC_LANES; lane = lane + 1) begin : g_mask
      assign masked_data[lane*WRC_EQ_W+:WRC_EQ_W] =
          al_erase[lane] ? {WRC_EQ_W{1'b0}} : al_data[lane*WRC_EQ_W+:WRC_EQ_W];
    end
  endgenerate

  // sample line, cleared at sector start
  always @* begin
    line_data_next  = line_data_reg;
    line_erase_next = line_erase_reg;
    if (al_valid) begin
      if (sos) begin
        line_data_next  = {masked_data, {(LINE_KEEP * WRC_EQ_W) {1'b0}}};
        line_erase_next = {al_erase, {ERASE_KEEP{1'b1}}};
      end else begin
        line_data_next  = {masked_data, line_data_reg[LINE_W-1:WORD_W]};
        line_erase_next = {al_erase, line_erase_reg[ERASE_SAMPLES-1:WRC_LANES]};
      end
    end
  end

  // coefficient commit
  always @* begin : p_commit
    integer zone_index;

    taps_next   = taps_reg;
    target_next = target_reg;
    for (zone_index = 0; zone_index < WRC_ZONES; zone_index = zone_index + 1) begin
      if (al_valid && sos && zone == zone_index[WRC_ZONE_W-1:0]) begin
        taps_next = zone_taps[zone_index*TAPS_W+:TAPS_W];
        target_next = {
          zone_g2[zone_index*WRC_TARGET_W+:WRC_TARGET_W],
          zone_g1[zone_index*WRC_TARGET_W+:WRC_TARGET_W]
        };
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      line_valid_reg <= 1'b0;
      line_sb_reg    <= {WRC_SB_W{1'b0}};
      line_erase_reg <= {ERASE_SAMPLES{1'b1}};
      taps_reg       <= {TAPS_W{1'b0}};
      target_reg     <= {TARGET_PAIR_W{1'b0}};
      wb_valid_reg   <= 1'b0;
      wb_seq_reg     <= {WRC_SEQ_W{1'b0}};
    end else begin
      line_valid_reg <= al_valid;
      if (al_valid) begin
        line_sb_reg <= al_sb & SB_PASS_MASK;
      end
      line_erase_reg <= line_erase_next;
      taps_reg       <= taps_next;
      target_reg     <= target_next;
      wb_valid_reg   <= al_valid && eos;
      if (al_valid && eos) begin
        wb_seq_reg <= al_sb[WRC_SB_SEQ_LSB+:WRC_SEQ_W];
      end
    end
  end

  always @(posedge clk) begin
    line_data_reg <= line_data_next;
  end

  wrc_equalizer_fir u_fir (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (line_valid_reg),
      .s_line     (line_data_reg),
      .s_erase    (line_erase_reg[WRC_LANES-1:0]),
      .s_sb       (line_sb_reg),
      .s_target   (target_reg),
      .taps       (taps_reg),
      .m_valid    (fir_valid),
      .m_data     (fir_data),
      .m_erase    (fir_erase),
      .m_saturated(fir_saturated),
      .m_sb       (fir_sb),
      .m_target   (fir_target)
  );

  wrc_tentative_slicer u_slicer (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (fir_valid),
      .s_data        (fir_data),
      .s_erase       (fir_erase),
      .s_saturated   (fir_saturated),
      .s_sb          (fir_sb),
      .s_target      (fir_target),
      .freeze        (freeze),
      .m_valid       (eq_valid),
      .m_data        (eq_data),
      .m_dec         (eq_dec),
      .m_error       (eq_error),
      .m_sb          (eq_sb),
      .m_desc        (eq_desc),
      .evt_saturation(evt_saturation)
  );

  assign wb_valid = wb_valid_reg;
  assign wb_seq   = wb_seq_reg;
  assign wb_taps  = taps_reg;
  assign wb_g1    = target_reg[0+:WRC_TARGET_W];
  assign wb_g2    = target_reg[WRC_TARGET_W+:WRC_TARGET_W];

endmodule
