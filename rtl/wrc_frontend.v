module wrc_frontend (
    input wire clk,
    input wire rst_n,

    // adc and sector control
    input wire        adc_valid,
    input wire [23:0] adc_data,
    input wire        read_gate,
    input wire [ 7:0] sector_tag,
    input wire [ 1:0] sector_zone,

    // afe
    output wire [6:0] afe_vga_code,
    output wire [6:0] afe_offset_code,

    // to the timing unit
    output wire        fe_valid,
    output wire [31:0] fe_data,
    output wire [ 3:0] fe_erase,
    output wire [21:0] fe_sb,
    output wire        fe_afe_step,

    // decision-directed errors from the equalizer
    input wire        dd_valid,
    input wire [ 2:0] dd_seq,
    input wire [12:0] dd_dc_error,
    input wire [12:0] dd_agc_error,

    // settings
    input wire        cfg_dc_freeze,
    input wire        cfg_agc_freeze,
    input wire [ 7:0] cfg_pre_words,
    input wire        cfg_ta_en,
    input wire [ 8:0] cfg_ta_threshold,
    input wire [ 9:0] cfg_ta_hangover,
    input wire [27:0] zone_vga_init,
    input wire [27:0] zone_offset_init,
    input wire [63:0] zone_dc_fine,
    input wire [31:0] zone_asym,
    input wire [63:0] zone_agc_ref,
    input wire [19:0] zone_dc_pre_shift,
    input wire [19:0] zone_dc_dd_shift,
    input wire [19:0] zone_agc_pre_shift,
    input wire [19:0] zone_agc_dd_shift,

    // sector start and write-back
    output wire        sos_pulse,
    output wire [ 1:0] sos_zone,
    output wire [ 2:0] sos_seq,
    output wire        wb_valid,
    output wire [ 2:0] wb_seq,
    output wire [ 6:0] wb_vga,
    output wire [ 6:0] wb_offset,
    output wire [15:0] wb_dc_fine,

    output wire evt_adc_gap,
    output wire evt_ta
);

  // only some of the shared definitions are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wrc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ADC_WORD_W = WRC_LANES * WRC_ADC_W;
  localparam FE_WORD_W = WRC_LANES * WRC_FE_W;
  localparam DELAY_WORDS = 8;
  localparam Y_W = 9;
  localparam SQUARE_W = 17;
  localparam ASYM_W = 8;
  localparam ASYM_FRAC = 15;
  localparam PRODUCT_W = 26;
  localparam CORR_W = 10;
  localparam DC_FINE_W = 16;
  localparam AGC_REF_W = 16;
  localparam SHIFT_W = 5;

  // unsigned strides for the zone field selects
  localparam [31:0] VGA_STRIDE = WRC_VGA_W;
  localparam [31:0] OFFSET_STRIDE = WRC_OFFSET_W;
  localparam [31:0] FINE_STRIDE = DC_FINE_W;
  localparam [31:0] REF_STRIDE = AGC_REF_W;
  localparam [31:0] SHIFT_STRIDE = SHIFT_W;
  localparam [31:0] ASYM_STRIDE = ASYM_W;

  localparam signed [Y_W+1:0] Y_MAX = 255;
  localparam signed [Y_W+1:0] Y_MIN = -256;
  localparam signed [Y_W+2:0] FE_MAX = 127;
  localparam signed [Y_W+2:0] FE_MIN = -128;
  localparam signed [PRODUCT_W-1:0] PRODUCT_HALF = 1 <<< (ASYM_FRAC - 1);

  integer                  i;
  integer                  lane;

  // input stage (S1) and sector marking
  reg                      gate_prev_reg;
  reg     [ WRC_SEQ_W-1:0] seq_count_reg;
  reg     [ WRC_SEQ_W-1:0] sector_seq_reg;
  reg     [WRC_ZONE_W-1:0] sector_zone_reg;
  reg     [ WRC_TAG_W-1:0] sector_tag_reg;

  reg                      s1_valid_reg;
  reg     [ADC_WORD_W-1:0] s1_data_reg;
  reg                      s1_erase_reg;
  reg     [  WRC_SB_W-1:0] s1_sb_reg;
  reg                      gap_event_reg;

  wire                     sos_now;
  wire                     eos_now;
  wire                     emit_now;
  wire    [ WRC_SEQ_W-1:0] word_seq;
  wire    [WRC_ZONE_W-1:0] word_zone;
  wire    [ WRC_TAG_W-1:0] word_tag;
  reg     [  WRC_SB_W-1:0] word_sb;

  assign sos_now   = read_gate && !gate_prev_reg;
  assign eos_now   = !read_gate && gate_prev_reg;
  assign emit_now  = adc_valid || read_gate || eos_now;
  assign word_seq  = sos_now ? seq_count_reg : sector_seq_reg;
  assign word_zone = sos_now ? sector_zone : sector_zone_reg;
  assign word_tag  = sos_now ? sector_tag : sector_tag_reg;

  always @(*) begin
    word_sb = {WRC_SB_W{1'b0}};
    word_sb[WRC_SB_SOS] = sos_now;
    word_sb[WRC_SB_EOS] = eos_now;
    word_sb[WRC_SB_SEQ_LSB+:WRC_SEQ_W] = word_seq;
    word_sb[WRC_SB_ZONE_LSB+:WRC_ZONE_W] = word_zone;
    word_sb[WRC_SB_TAG_LSB+:WRC_TAG_W] = word_tag;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gate_prev_reg   <= 1'b0;
      seq_count_reg   <= {WRC_SEQ_W{1'b0}};
      sector_seq_reg  <= {WRC_SEQ_W{1'b0}};
      sector_zone_reg <= {WRC_ZONE_W{1'b0}};
      sector_tag_reg  <= {WRC_TAG_W{1'b0}};
      s1_valid_reg    <= 1'b0;
      s1_sb_reg       <= {WRC_SB_W{1'b0}};
      gap_event_reg   <= 1'b0;
    end else begin
      gate_prev_reg <= read_gate;
      if (sos_now) begin
        seq_count_reg   <= seq_count_reg + 1'b1;
        sector_seq_reg  <= seq_count_reg;
        sector_zone_reg <= sector_zone;
        sector_tag_reg  <= sector_tag;
      end
      s1_valid_reg  <= emit_now;
      s1_sb_reg     <= word_sb;
      gap_event_reg <= !adc_valid && read_gate;
    end
  end

  // gap words enter as zeros so that nothing downstream sees stale codes
  always @(posedge clk) begin
    s1_data_reg  <= adc_valid ? adc_data : {ADC_WORD_W{1'b0}};
    s1_erase_reg <= !adc_valid;
  end

  assign sos_pulse   = s1_valid_reg && s1_sb_reg[WRC_SB_SOS];
  assign sos_zone    = s1_sb_reg[WRC_SB_ZONE_LSB+:WRC_ZONE_W];
  assign sos_seq     = s1_sb_reg[WRC_SB_SEQ_LSB+:WRC_SEQ_W];
  assign evt_adc_gap = gap_event_reg;

  // thermal-asperity detector on the S1 word
  wire ta_active;

  wrc_ta_detector u_ta (
      .clk             (clk),
      .rst_n           (rst_n),
      .word_data       (s1_data_reg),
      .cfg_ta_en       (cfg_ta_en),
      .cfg_ta_threshold(cfg_ta_threshold),
      .cfg_ta_hangover (cfg_ta_hangover),
      .active          (ta_active),
      .evt_ta          (evt_ta)
  );

  // asperity delay line (S2 to S9)
  reg                  delay_valid_reg[0:DELAY_WORDS-1];
  reg [ADC_WORD_W-1:0] delay_data_reg [0:DELAY_WORDS-1];
  reg                  delay_erase_reg[0:DELAY_WORDS-1];
  reg [  WRC_SB_W-1:0] delay_sb_reg   [0:DELAY_WORDS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < DELAY_WORDS; i = i + 1) begin
        delay_valid_reg[i] <= 1'b0;
        delay_sb_reg[i]    <= {WRC_SB_W{1'b0}};
      end
    end else begin
      delay_valid_reg[0] <= s1_valid_reg;
      delay_sb_reg[0]    <= s1_sb_reg;
      for (i = 1; i < DELAY_WORDS; i = i + 1) begin
        delay_valid_reg[i] <= delay_valid_reg[i-1];
        delay_sb_reg[i]    <= delay_sb_reg[i-1];
      end
    end
  end

  always @(posedge clk) begin
    delay_data_reg[0]  <= s1_data_reg;
    delay_erase_reg[0] <= s1_erase_reg;
    for (i = 1; i < DELAY_WORDS; i = i + 1) begin
      delay_data_reg[i]  <= delay_data_reg[i-1];
      delay_erase_reg[i] <= delay_erase_reg[i-1];
    end
  end

  // commit and write-back strobes at S2
  wire                  commit;
  wire                  close;
  wire [WRC_ZONE_W-1:0] commit_zone;
  wire [ WRC_SEQ_W-1:0] commit_seq;

  assign commit      = delay_valid_reg[0] && delay_sb_reg[0][WRC_SB_SOS];
  assign close       = delay_valid_reg[0] && delay_sb_reg[0][WRC_SB_EOS];
  assign commit_zone = delay_sb_reg[0][WRC_SB_ZONE_LSB+:WRC_ZONE_W];
  assign commit_seq  = delay_sb_reg[0][WRC_SB_SEQ_LSB+:WRC_SEQ_W];

  // zone fields of the committing sector
  wire [ WRC_VGA_W-1:0] sel_vga_init;
  wire [ WRC_OFFSET_W-1:0] sel_offset_init;
  wire [ DC_FINE_W-1:0] sel_dc_fine;
  wire [ AGC_REF_W-1:0] sel_agc_ref;
  wire [   SHIFT_W-1:0] sel_dc_pre_shift;
  wire [   SHIFT_W-1:0] sel_dc_dd_shift;
  wire [   SHIFT_W-1:0] sel_agc_pre_shift;
  wire [   SHIFT_W-1:0] sel_agc_dd_shift;

  wire [31:0] commit_index = {{(32 - WRC_ZONE_W) {1'b0}}, commit_zone};

  assign sel_vga_init      = zone_vga_init[commit_index*VGA_STRIDE+:WRC_VGA_W];
  assign sel_offset_init   = zone_offset_init[commit_index*OFFSET_STRIDE+:WRC_OFFSET_W];
  assign sel_dc_fine       = zone_dc_fine[commit_index*FINE_STRIDE+:DC_FINE_W];
  assign sel_agc_ref       = zone_agc_ref[commit_index*REF_STRIDE+:AGC_REF_W];
  assign sel_dc_pre_shift  = zone_dc_pre_shift[commit_index*SHIFT_STRIDE+:SHIFT_W];
  assign sel_dc_dd_shift   = zone_dc_dd_shift[commit_index*SHIFT_STRIDE+:SHIFT_W];
  assign sel_agc_pre_shift = zone_agc_pre_shift[commit_index*SHIFT_STRIDE+:SHIFT_W];
  assign sel_agc_dd_shift  = zone_agc_dd_shift[commit_index*SHIFT_STRIDE+:SHIFT_W];

  // dc and agc loops
  wire [CORR_W-1:0] corr;
  wire              afe_step;

  wrc_frontend_loop u_loop (
      .clk                 (clk),
      .rst_n               (rst_n),
      .commit              (commit),
      .close               (close),
      .commit_seq          (commit_seq),
      .commit_vga_init     (sel_vga_init),
      .commit_offset_init  (sel_offset_init),
      .commit_dc_fine      (sel_dc_fine),
      .commit_agc_ref      (sel_agc_ref),
      .commit_dc_pre_shift (sel_dc_pre_shift),
      .commit_dc_dd_shift  (sel_dc_dd_shift),
      .commit_agc_pre_shift(sel_agc_pre_shift),
      .commit_agc_dd_shift (sel_agc_dd_shift),
      .cfg_dc_freeze       (cfg_dc_freeze),
      .cfg_agc_freeze      (cfg_agc_freeze),
      .cfg_pre_words       (cfg_pre_words),
      .hold                (ta_active),
      .out_valid           (fe_valid),
      .out_data            (fe_data),
      .out_erase           (fe_erase),
      .out_sb              (fe_sb),
      .dd_valid            (dd_valid),
      .dd_seq              (dd_seq),
      .dd_dc_error         (dd_dc_error),
      .dd_agc_error        (dd_agc_error),
      .corr                (corr),
      .afe_vga_code        (afe_vga_code),
      .afe_offset_code     (afe_offset_code),
      .afe_step            (afe_step),
      .wb_valid            (wb_valid),
      .wb_seq              (wb_seq),
      .wb_vga              (wb_vga),
      .wb_offset           (wb_offset),
      .wb_dc_fine          (wb_dc_fine)
  );

  // dc correction (S10)
  localparam S9 = DELAY_WORDS - 1;

  reg                        y_valid_reg;
  reg        [    Y_W*4-1:0] y_data_reg;
  reg                        y_erase_reg;
  reg        [ WRC_SB_W-1:0] y_sb_reg;
  reg        [    Y_W*4-1:0] y_data_next;

  reg signed [WRC_ADC_W-1:0] sample;
  reg signed [      Y_W+1:0] corrected;

  // the word in S9 lies in an asperity while the counter runs
  wire                       s9_erase;

  assign s9_erase = delay_erase_reg[S9] || ta_active;

  always @(*) begin
    for (lane = 0; lane < WRC_LANES; lane = lane + 1) begin
      sample = $signed(delay_data_reg[S9][lane*WRC_ADC_W+:WRC_ADC_W]);
      corrected = $signed({{(Y_W - WRC_ADC_W) {sample[WRC_ADC_W-1]}}, sample, 2'b00} -
                          {corr[CORR_W-1], corr});
      if (s9_erase) begin
        y_data_next[lane*Y_W+:Y_W] = {Y_W{1'b0}};
      end else if (corrected > Y_MAX) begin
        y_data_next[lane*Y_W+:Y_W] = Y_MAX[Y_W-1:0];
      end else if (corrected < Y_MIN) begin
        y_data_next[lane*Y_W+:Y_W] = Y_MIN[Y_W-1:0];
      end else begin
        y_data_next[lane*Y_W+:Y_W] = corrected[Y_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      y_valid_reg <= 1'b0;
      y_sb_reg    <= {WRC_SB_W{1'b0}};
    end else begin
      y_valid_reg <= delay_valid_reg[S9];
      y_sb_reg    <= delay_sb_reg[S9];
    end
  end

  always @(posedge clk) begin
    y_data_reg  <= y_data_next;
    y_erase_reg <= s9_erase;
  end

  // squarer (S11)
  reg                         square_valid_reg;
  reg        [     Y_W*4-1:0] square_y_reg;
  reg        [SQUARE_W*4-1:0] square_reg;
  reg                         square_erase_reg;
  reg        [  WRC_SB_W-1:0] square_sb_reg;
  reg        [SQUARE_W*4-1:0] square_next;

  reg signed [  SQUARE_W-1:0] y_lane;

  always @(*) begin
    for (lane = 0; lane < WRC_LANES; lane = lane + 1) begin
      y_lane =
          $signed({{(SQUARE_W - Y_W) {y_data_reg[lane*Y_W+Y_W-1]}}, y_data_reg[lane*Y_W+:Y_W]});
      square_next[lane*SQUARE_W+:SQUARE_W] = $unsigned(y_lane * y_lane);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      square_valid_reg <= 1'b0;
      square_sb_reg    <= {WRC_SB_W{1'b0}};
    end else begin
      square_valid_reg <= y_valid_reg;
      square_sb_reg    <= y_sb_reg;
    end
  end

  always @(posedge clk) begin
    square_y_reg     <= y_data_reg;
    square_reg       <= square_next;
    square_erase_reg <= y_erase_reg;
  end

  // asymmetry product (S12)
  reg                    product_valid_reg;
  reg  [      Y_W*4-1:0] product_y_reg;
  reg  [PRODUCT_W*4-1:0] product_reg;
  reg                    product_erase_reg;
  reg  [   WRC_SB_W-1:0] product_sb_reg;
  reg  [PRODUCT_W*4-1:0] product_next;
  reg  [     ASYM_W-1:0] asym_reg;

  wire                   asym_load;
  wire [ WRC_ZONE_W-1:0] asym_zone;
  wire [     ASYM_W-1:0] asym_use;
  wire [           31:0] asym_index;

  assign asym_load  = square_valid_reg && square_sb_reg[WRC_SB_SOS];
  assign asym_zone  = square_sb_reg[WRC_SB_ZONE_LSB+:WRC_ZONE_W];
  assign asym_index = {{(32 - WRC_ZONE_W) {1'b0}}, asym_zone};
  assign asym_use   = asym_load ? zone_asym[asym_index*ASYM_STRIDE+:ASYM_W] : asym_reg;

  always @(*) begin
    for (lane = 0; lane < WRC_LANES; lane = lane + 1) begin
      product_next[lane*PRODUCT_W+:PRODUCT_W] = $unsigned(
          $signed(
              {{(PRODUCT_W - ASYM_W) {asym_use[ASYM_W-1]}}, asym_use}
          ) * $signed(
              {{(PRODUCT_W - SQUARE_W) {1'b0}}, square_reg[lane*SQUARE_W+:SQUARE_W]}
          )
      );
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      product_valid_reg <= 1'b0;
      product_sb_reg    <= {WRC_SB_W{1'b0}};
      asym_reg          <= {ASYM_W{1'b0}};
    end else begin
      product_valid_reg <= square_valid_reg;
      product_sb_reg    <= square_sb_reg;
      asym_reg          <= asym_use;
    end
  end

  always @(posedge clk) begin
    product_y_reg     <= square_y_reg;
    product_reg       <= product_next;
    product_erase_reg <= square_erase_reg;
  end

  // output (S13)
  reg                        out_valid_reg;
  reg        [FE_WORD_W-1:0] out_data_reg;
  reg        [WRC_LANES-1:0] out_erase_reg;
  reg        [ WRC_SB_W-1:0] out_sb_reg;
  reg                        out_afe_step_reg;
  reg        [FE_WORD_W-1:0] out_data_next;

  reg signed [PRODUCT_W-1:0] product_lane;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PRODUCT_W-1:0] term_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [      Y_W+1:0] term;
  reg signed [      Y_W+2:0] corrected_out;
  reg signed [      Y_W-1:0] y_out;

  always @(*) begin
    for (lane = 0; lane < WRC_LANES; lane = lane + 1) begin
      product_lane = $signed(product_reg[lane*PRODUCT_W+:PRODUCT_W]);
      term_sum = product_lane + PRODUCT_HALF;
      term = $signed(term_sum[PRODUCT_W-1:ASYM_FRAC]);
      y_out = $signed(product_y_reg[lane*Y_W+:Y_W]);
      corrected_out = $signed({{3{y_out[Y_W-1]}}, y_out} + {term[Y_W+1], term});
      if (product_erase_reg) begin
        out_data_next[lane*WRC_FE_W+:WRC_FE_W] = {WRC_FE_W{1'b0}};
      end else if (corrected_out > FE_MAX) begin
        out_data_next[lane*WRC_FE_W+:WRC_FE_W] = FE_MAX[WRC_FE_W-1:0];
      end else if (corrected_out < FE_MIN) begin
        out_data_next[lane*WRC_FE_W+:WRC_FE_W] = FE_MIN[WRC_FE_W-1:0];
      end else begin
        out_data_next[lane*WRC_FE_W+:WRC_FE_W] = corrected_out[WRC_FE_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg    <= 1'b0;
      out_sb_reg       <= {WRC_SB_W{1'b0}};
      out_afe_step_reg <= 1'b0;
    end else begin
      out_valid_reg    <= product_valid_reg;
      out_sb_reg       <= product_sb_reg;
      out_afe_step_reg <= product_valid_reg && afe_step;
    end
  end

  always @(posedge clk) begin
    out_data_reg  <= out_data_next;
    out_erase_reg <= {WRC_LANES{product_erase_reg}};
  end

  assign fe_valid    = out_valid_reg;
  assign fe_data     = out_data_reg;
  assign fe_erase    = out_erase_reg;
  assign fe_sb       = out_sb_reg;
  assign fe_afe_step = out_afe_step_reg;

endmodule
