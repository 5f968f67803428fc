module wrc_equalizer_fir #(
    parameter SIDE_W = 8,
    // output lanes; the layout sets 2, which drops lanes 2 to 4, copies of lanes 0 and 1
    parameter LANES  = 5
) (
    input wire clk,
    input wire rst_n,

    input wire                    s_valid,
    input wire [8*(LANES+15)-1:0] s_line,
    input wire [       LANES-1:0] s_erase,
    input wire [      SIDE_W-1:0] s_side,
    input wire [           191:0] taps,

    output wire               m_valid,
    output wire [8*LANES-1:0] m_data,
    output wire [  LANES-1:0] m_saturated,
    output wire [ SIDE_W-1:0] m_side
);

  `include "wrc_defs.vh"

  localparam TAPS = 16;
  localparam TAP_W = 12;
  localparam TAP_FRAC = 10;
  localparam GROUPS = 4;
  localparam GROUP_TAPS = TAPS / GROUPS;
  localparam PRODUCT_W = WRC_EQ_W + TAP_W;
  localparam GROUP_W = PRODUCT_W + 2;
  localparam SUM_W = PRODUCT_W + 4;
  localparam QUOTIENT_W = SUM_W - TAP_FRAC;

  // output lane i takes its newest sample from line position NEWEST + i
  localparam NEWEST = 15;

  localparam signed [SUM_W-1:0] ROUND_HALF = 1 <<< (TAP_FRAC - 1);
  localparam signed [QUOTIENT_W-1:0] Y_MAX = WRC_EQ_MAX;
  localparam signed [QUOTIENT_W-1:0] Y_MIN = -WRC_EQ_MAX;

  // products
  reg                                 product_valid_reg;
  reg        [            SIDE_W-1:0] product_side_reg;
  reg        [             LANES-1:0] product_erase_reg;
  reg signed [         PRODUCT_W-1:0] product_reg        [  0:LANES*TAPS-1];

  // partial sums
  reg                                 group_valid_reg;
  reg        [            SIDE_W-1:0] group_side_reg;
  reg        [             LANES-1:0] group_erase_reg;
  reg signed [           GROUP_W-1:0] group_reg          [0:LANES*GROUPS-1];

  // lane sums
  reg                                 sum_valid_reg;
  reg        [            SIDE_W-1:0] sum_side_reg;
  reg        [             LANES-1:0] sum_erase_reg;
  reg signed [             SUM_W-1:0] sum_reg            [       0:LANES-1];

  // rounded output
  reg                                 out_valid_reg;
  reg        [            SIDE_W-1:0] out_side_reg;
  reg        [             LANES-1:0] out_saturated_reg;
  reg        [LANES*WRC_EQ_W-1:0] out_data_reg;

  reg signed [         PRODUCT_W-1:0] product_next       [  0:LANES*TAPS-1];
  reg signed [           GROUP_W-1:0] group_next         [0:LANES*GROUPS-1];
  reg signed [             SUM_W-1:0] sum_next           [       0:LANES-1];
  reg signed [        QUOTIENT_W-1:0] quotient           [       0:LANES-1];
  reg        [         LANES-1:0] saturated_next;
  reg        [          WRC_EQ_W-1:0] sample;
  reg        [             TAP_W-1:0] coefficient;
  reg        [         PRODUCT_W-1:0] product;
  reg        [           GROUP_W-1:0] partial;
  reg        [LANES*WRC_EQ_W-1:0] out_data_next;

  // multiply
  always @* begin : p_multiply
    integer lane;
    integer tap;

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (tap = 0; tap < TAPS; tap = tap + 1) begin
        sample = s_line[(NEWEST+lane-tap)*WRC_EQ_W+:WRC_EQ_W];
        coefficient = taps[tap*TAP_W+:TAP_W];
        product_next[lane*TAPS+tap] =
            $signed({{(PRODUCT_W - WRC_EQ_W) {sample[WRC_EQ_W-1]}}, sample}) *
            $signed({{(PRODUCT_W - TAP_W) {coefficient[TAP_W-1]}}, coefficient});
      end
    end
  end

  // add groups of four taps
  always @* begin : p_add_groups
    integer lane;
    integer tap;
    integer group;

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_next[lane*GROUPS+group] = {GROUP_W{1'b0}};
        for (tap = 0; tap < GROUP_TAPS; tap = tap + 1) begin
          product = $unsigned(product_reg[lane*TAPS+group*GROUP_TAPS+tap]);
          group_next[lane*GROUPS+group] = group_next[lane*GROUPS+group] +
              $signed({{(GROUP_W - PRODUCT_W) {product[PRODUCT_W-1]}}, product});
        end
      end
    end
  end

  // add the groups and the rounding half
  always @* begin : p_add_lanes
    integer lane;
    integer group;

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      sum_next[lane] = ROUND_HALF;
      for (group = 0; group < GROUPS; group = group + 1) begin
        partial = $unsigned(group_reg[lane*GROUPS+group]);
        sum_next[lane] = sum_next[lane] +
            $signed({{(SUM_W - GROUP_W) {partial[GROUP_W-1]}}, partial});
      end
    end
  end

  // scale, saturate and mark erasures
  always @* begin : p_scale
    integer lane;

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      quotient[lane] = $signed(sum_reg[lane][SUM_W-1:TAP_FRAC]);
      saturated_next[lane] = !sum_erase_reg[lane] && (quotient[lane] > Y_MAX || quotient[lane] < Y_MIN);
      if (sum_erase_reg[lane]) begin
        out_data_next[lane*WRC_EQ_W+:WRC_EQ_W] = WRC_ERASED;
      end else if (quotient[lane] > Y_MAX) begin
        out_data_next[lane*WRC_EQ_W+:WRC_EQ_W] = Y_MAX[WRC_EQ_W-1:0];
      end else if (quotient[lane] < Y_MIN) begin
        out_data_next[lane*WRC_EQ_W+:WRC_EQ_W] = Y_MIN[WRC_EQ_W-1:0];
      end else begin
        out_data_next[lane*WRC_EQ_W+:WRC_EQ_W] = quotient[lane][WRC_EQ_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      product_valid_reg <= 1'b0;
      group_valid_reg   <= 1'b0;
      sum_valid_reg     <= 1'b0;
      out_valid_reg     <= 1'b0;
    end else begin
      product_valid_reg <= s_valid;
      group_valid_reg   <= product_valid_reg;
      sum_valid_reg     <= group_valid_reg;
      out_valid_reg     <= sum_valid_reg;
    end
  end

  always @(posedge clk) begin : p_stage_data
    integer lane;
    integer index;

    if (s_valid) begin
      product_side_reg  <= s_side;
      product_erase_reg <= s_erase;
      for (index = 0; index < LANES * TAPS; index = index + 1) begin
        product_reg[index] <= product_next[index];
      end
    end
    if (product_valid_reg) begin
      group_side_reg  <= product_side_reg;
      group_erase_reg <= product_erase_reg;
      for (index = 0; index < LANES * GROUPS; index = index + 1) begin
        group_reg[index] <= group_next[index];
      end
    end
    if (group_valid_reg) begin
      sum_side_reg  <= group_side_reg;
      sum_erase_reg <= group_erase_reg;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        sum_reg[lane] <= sum_next[lane];
      end
    end
    if (sum_valid_reg) begin
      out_side_reg      <= sum_side_reg;
      out_saturated_reg <= saturated_next;
      out_data_reg      <= out_data_next;
    end
  end

  assign m_valid     = out_valid_reg;
  assign m_data      = out_data_reg;
  assign m_saturated = out_saturated_reg;
  assign m_side      = out_side_reg;

endmodule
