module wrc_ta_detector (
    input wire clk,
    input wire rst_n,

    // raw adc word of the input stage, zero for a gap
    input wire [23:0] word_data,

    input wire       cfg_ta_en,
    input wire [8:0] cfg_ta_threshold,
    input wire [9:0] cfg_ta_hangover,

    output wire active,
    output wire evt_ta
);

  // only some of the shared definitions are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wrc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_SUM_W = 8;
  localparam BASELINE_W = 10;
  localparam COUNT_W = 11;
  localparam COVER_WORDS = 5;

  integer                      lane;

  reg                          live_reg;
  reg         [WORD_SUM_W-1:0] word_sum_reg;
  reg         [WORD_SUM_W-1:0] word_sum_1_reg;
  reg         [WORD_SUM_W-1:0] word_sum_2_reg;
  reg         [WORD_SUM_W-1:0] word_sum_3_reg;
  reg         [BASELINE_W-1:0] baseline_reg;
  reg                          detect_reg;
  reg         [   COUNT_W-1:0] count_reg;
  reg                          event_reg;

  reg         [WORD_SUM_W-1:0] word_sum_next;
  reg         [   COUNT_W-1:0] count_next;
  wire        [BASELINE_W-1:0] baseline_next;
  wire signed [  BASELINE_W:0] threshold_value;
  wire signed [  BASELINE_W:0] baseline_wide;

  always @(*) begin
    word_sum_next = {WORD_SUM_W{1'b0}};
    if (live_reg) begin
      for (lane = 0; lane < WRC_LANES; lane = lane + 1) begin
        word_sum_next = word_sum_next + {{(WORD_SUM_W - WRC_ADC_W) {word_data[lane*WRC_ADC_W+WRC_ADC_W-1]}},
                                         word_data[lane*WRC_ADC_W+:WRC_ADC_W]};
      end
    end
  end

  assign baseline_next = {{(BASELINE_W - WORD_SUM_W) {word_sum_reg[WORD_SUM_W-1]}}, word_sum_reg} +
      {{(BASELINE_W - WORD_SUM_W) {word_sum_1_reg[WORD_SUM_W-1]}}, word_sum_1_reg} +
      {{(BASELINE_W - WORD_SUM_W) {word_sum_2_reg[WORD_SUM_W-1]}}, word_sum_2_reg} +
      {{(BASELINE_W - WORD_SUM_W) {word_sum_3_reg[WORD_SUM_W-1]}}, word_sum_3_reg};
  assign threshold_value = $signed({2'b00, cfg_ta_threshold});
  assign baseline_wide = $signed({baseline_reg[BASELINE_W-1], baseline_reg});

  // the counter covers the lead words, the detecting word and the hangover
  always @(*) begin
    if (detect_reg) begin
      count_next = {1'b0, cfg_ta_hangover} + COVER_WORDS[COUNT_W-1:0];
    end else if (count_reg != {COUNT_W{1'b0}}) begin
      count_next = count_reg - 1'b1;
    end else begin
      count_next = {COUNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg       <= 1'b0;
      word_sum_reg   <= {WORD_SUM_W{1'b0}};
      word_sum_1_reg <= {WORD_SUM_W{1'b0}};
      word_sum_2_reg <= {WORD_SUM_W{1'b0}};
      word_sum_3_reg <= {WORD_SUM_W{1'b0}};
      baseline_reg   <= {BASELINE_W{1'b0}};
      detect_reg     <= 1'b0;
      count_reg      <= {COUNT_W{1'b0}};
      event_reg      <= 1'b0;
    end else begin
      live_reg <= 1'b1;
      word_sum_reg <= word_sum_next;
      word_sum_1_reg <= word_sum_reg;
      word_sum_2_reg <= word_sum_1_reg;
      word_sum_3_reg <= word_sum_2_reg;
      baseline_reg <= baseline_next;
      detect_reg     <= cfg_ta_en && ((baseline_wide > threshold_value) ||
                                      (baseline_wide < -threshold_value));
      count_reg <= count_next;
      event_reg <= (count_next != {COUNT_W{1'b0}}) && (count_reg == {COUNT_W{1'b0}});
    end
  end

  assign active = (count_reg != {COUNT_W{1'b0}});
  assign evt_ta = event_reg;

endmodule
