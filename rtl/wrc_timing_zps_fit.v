module wrc_timing_zps_fit (
    input wire clk,
    input wire rst_n,
    input wire step,

    // block angles of the window in block order, with the marker of each block
    input wire        angle_valid,
    input wire        angle_mark,
    input wire [ 4:0] angle_index,
    input wire [15:0] angle,

    // raw fit and the split it was taken with, kept until the next window's fit
    output wire               fit_valid,
    output wire signed [29:0] fit_raw,
    output wire        [ 4:0] fit_split
);

  localparam BLOCK_W = 5;
  localparam [BLOCK_W-1:0] LAST_BLOCK = 21;
  localparam ANGLE_W = 16;
  localparam BEND_W = ANGLE_W + 1;
  localparam BEND_SUM_W = 21;
  localparam WEIGHT_W = 6;
  localparam PRODUCT_W = ANGLE_W + WEIGHT_W;
  localparam RAMP_W = 24;
  localparam S_W = 28;
  localparam SCALE_W = 16;
  localparam SCALE_BYTE_W = 8;
  localparam PART_W = S_W + SCALE_BYTE_W;
  localparam FIT_W = 30;
  localparam WIDE_FIT_W = S_W + SCALE_W;

  localparam [BEND_SUM_W-1:0] QUIET_LIMIT = 21'd16384;
  localparam [SCALE_W-1:0] WHOLE_SCALE = 16'd9473;

  // 6 * 2^24 / D(m), rounded, for the last marked block m
  function [SCALE_W-1:0] fit_scale;
    input [BLOCK_W-1:0] split;
    begin
      case (split)
        5'd1, 5'd21: fit_scale = 16'd10894;
        5'd2, 5'd20: fit_scale = 16'd12605;
        5'd3, 5'd19: fit_scale = 16'd14665;
        5'd4, 5'd18: fit_scale = 16'd17137;
        5'd5, 5'd17: fit_scale = 16'd20068;
        5'd6, 5'd16: fit_scale = 16'd23465;
        5'd7, 5'd15: fit_scale = 16'd27236;
        5'd8, 5'd14: fit_scale = 16'd31127;
        5'd9, 5'd13: fit_scale = 16'd34664;
        5'd10, 5'd12: fit_scale = 16'd37200;
        5'd11: fit_scale = 16'd38130;
        default: fit_scale = WHOLE_SCALE;
      endcase
    end
  endfunction

  // differences of successive blocks, modulo one turn, with the last marked block so far
  reg delta_valid_reg;
  reg delta_mark_reg;
  reg [BLOCK_W-1:0] delta_index_reg;
  reg [BLOCK_W-1:0] delta_split_reg;
  reg signed [ANGLE_W-1:0] delta_reg;
  reg [ANGLE_W-1:0] angle_before_reg;
  reg signed [ANGLE_W-1:0] delta_before_reg;
  reg mark_before_reg;

  // a step at block 0 lies before the window and splits nothing
  wire [BLOCK_W-1:0] split_next = angle_mark ? angle_index :
      (angle_index == {BLOCK_W{1'b0}}) ? {BLOCK_W{1'b0}} : delta_split_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      delta_valid_reg  <= 1'b0;
      delta_mark_reg   <= 1'b0;
      delta_index_reg  <= {BLOCK_W{1'b0}};
      delta_split_reg  <= {BLOCK_W{1'b0}};
      delta_reg        <= {ANGLE_W{1'b0}};
      angle_before_reg <= {ANGLE_W{1'b0}};
      delta_before_reg <= {ANGLE_W{1'b0}};
      mark_before_reg  <= 1'b0;
    end else if (step) begin
      delta_valid_reg <= angle_valid && angle_index != {BLOCK_W{1'b0}};
      if (angle_valid) begin
        angle_before_reg <= angle;
        delta_mark_reg   <= angle_mark;
        delta_index_reg  <= angle_index;
        delta_split_reg  <= split_next;
        delta_reg        <= $signed(angle - angle_before_reg);
        delta_before_reg <= delta_reg;
        mark_before_reg  <= delta_mark_reg;
      end
    end
  end

  // quiet test, the sum of |Delta(i) - Delta(i-1)| over the pairs of unmarked blocks
  reg bend_valid_reg;
  reg bend_first_reg;
  reg [BEND_W-1:0] bend_reg;
  reg [BEND_SUM_W-1:0] bend_sum_reg;

  wire signed [BEND_W-1:0] delta_wide = $signed({delta_reg[ANGLE_W-1], delta_reg});
  wire signed [BEND_W-1:0] delta_before_wide = $signed(
      {delta_before_reg[ANGLE_W-1], delta_before_reg}
  );
  wire signed [BEND_W-1:0] bend_up = delta_wide - delta_before_wide;
  wire signed [BEND_W-1:0] bend_down = delta_before_wide - delta_wide;
  wire bend_kept = !delta_mark_reg && !mark_before_reg;
  wire [BEND_SUM_W-1:0] bend_sum_before = bend_first_reg ? {BEND_SUM_W{1'b0}} : bend_sum_reg;
  wire [BEND_SUM_W-1:0] bend_term = {{(BEND_SUM_W - BEND_W) {1'b0}}, bend_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      bend_valid_reg <= 1'b0;
      bend_first_reg <= 1'b0;
      bend_reg       <= {BEND_W{1'b0}};
      bend_sum_reg   <= {BEND_SUM_W{1'b0}};
    end else if (step) begin
      bend_valid_reg <= delta_valid_reg && delta_index_reg >= 5'd2;
      bend_first_reg <= delta_index_reg == 5'd2;
      if (!bend_kept) bend_reg <= {BEND_W{1'b0}};
      else if (bend_up[BEND_W-1]) bend_reg <= $unsigned(bend_down);
      else bend_reg <= $unsigned(bend_up);
      if (bend_valid_reg) bend_sum_reg <= bend_sum_before + bend_term;
    end
  end

  // weighted sum of the differences as two running sums of running sums, one over the whole window
  // and one from the last marked block on. at a marked block m the split sum takes the whole sum of
  // the differences before m, which then carry the weights i * (m - i)
  reg product_valid_reg;
  reg product_first_reg;
  reg product_last_reg;
  reg product_mark_reg;
  reg [BLOCK_W-1:0] product_split_reg;
  reg signed [PRODUCT_W-1:0] product_reg;
  reg signed [PRODUCT_W-1:0] split_product_reg;
  reg signed [RAMP_W-1:0] whole_ramp_reg;
  reg signed [S_W-1:0] whole_sum_reg;
  reg signed [RAMP_W-1:0] split_ramp_reg;
  reg signed [S_W-1:0] split_sum_reg;
  reg slope_done_reg;
  reg [SCALE_W-1:0] marked_scale_reg;
  reg [BLOCK_W-1:0] marked_split_reg;

  // the weights are negated, so the sums are -S and the fit needs no negation
  wire signed [WEIGHT_W-1:0] whole_weight = -$signed({1'b0, delta_index_reg});
  wire signed [WEIGHT_W-1:0] split_weight = $signed(
      {1'b0, delta_split_reg}
  ) - $signed(
      {1'b0, delta_index_reg}
  );
  wire signed [PRODUCT_W-1:0] delta_product = $signed(
      {{WEIGHT_W{delta_reg[ANGLE_W-1]}}, delta_reg}
  );
  wire signed [PRODUCT_W-1:0] whole_weight_wide = $signed(
      {{ANGLE_W{whole_weight[WEIGHT_W-1]}}, whole_weight}
  );
  wire signed [PRODUCT_W-1:0] split_weight_wide = $signed(
      {{ANGLE_W{split_weight[WEIGHT_W-1]}}, split_weight}
  );

  localparam signed [RAMP_W-1:0] NO_RAMP = 0;
  localparam signed [S_W-1:0] NO_SUM = 0;

  wire signed [RAMP_W-1:0] whole_term = $signed(
      {{(RAMP_W - PRODUCT_W) {product_reg[PRODUCT_W-1]}}, product_reg}
  );
  wire signed [RAMP_W-1:0] split_term = $signed(
      {{(RAMP_W - PRODUCT_W) {split_product_reg[PRODUCT_W-1]}}, split_product_reg}
  );
  wire signed [RAMP_W-1:0] whole_ramp_before = product_first_reg ? NO_RAMP : whole_ramp_reg;
  wire signed [RAMP_W-1:0] split_ramp_before = product_first_reg ? NO_RAMP : split_ramp_reg;
  wire signed [S_W-1:0] whole_sum_before = product_first_reg ? NO_SUM : whole_sum_reg;
  wire signed [S_W-1:0] split_sum_before = product_first_reg ? NO_SUM : split_sum_reg;
  wire signed [S_W-1:0] whole_ramp_wide = $signed(
      {{(S_W - RAMP_W) {whole_ramp_before[RAMP_W-1]}}, whole_ramp_before}
  );
  wire signed [S_W-1:0] split_ramp_wide = $signed(
      {{(S_W - RAMP_W) {split_ramp_before[RAMP_W-1]}}, split_ramp_before}
  );
  wire signed [S_W-1:0] whole_term_wide = $signed(
      {{(S_W - RAMP_W) {whole_term[RAMP_W-1]}}, whole_term}
  );
  wire signed [S_W-1:0] split_term_wide = $signed(
      {{(S_W - RAMP_W) {split_term[RAMP_W-1]}}, split_term}
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      product_valid_reg <= 1'b0;
      product_first_reg <= 1'b0;
      product_last_reg  <= 1'b0;
      product_mark_reg  <= 1'b0;
      product_split_reg <= {BLOCK_W{1'b0}};
      product_reg       <= {PRODUCT_W{1'b0}};
      split_product_reg <= {PRODUCT_W{1'b0}};
      whole_ramp_reg    <= {RAMP_W{1'b0}};
      whole_sum_reg     <= {S_W{1'b0}};
      split_ramp_reg    <= {RAMP_W{1'b0}};
      split_sum_reg     <= {S_W{1'b0}};
      slope_done_reg    <= 1'b0;
      marked_scale_reg  <= {SCALE_W{1'b0}};
      marked_split_reg  <= {BLOCK_W{1'b0}};
    end else if (step) begin
      product_valid_reg <= delta_valid_reg;
      product_first_reg <= delta_index_reg == 5'd1;
      product_last_reg  <= delta_index_reg == LAST_BLOCK;
      product_mark_reg  <= delta_mark_reg;
      product_split_reg <= delta_split_reg;
      product_reg       <= delta_product * whole_weight_wide;
      split_product_reg <= delta_product * split_weight_wide;
      slope_done_reg    <= product_valid_reg && product_last_reg;
      if (product_valid_reg) begin
        whole_ramp_reg <= whole_ramp_before + whole_term;
        whole_sum_reg  <= whole_sum_before + whole_ramp_wide + whole_term_wide;
        if (product_mark_reg) begin
          split_ramp_reg <= {RAMP_W{1'b0}};
          split_sum_reg  <= whole_sum_before;
        end else begin
          split_ramp_reg <= split_ramp_before + split_term;
          split_sum_reg  <= split_sum_before + split_ramp_wide + split_term_wide;
        end
      end
      if (product_valid_reg && product_last_reg) begin
        marked_scale_reg <= fit_scale(product_split_reg);
        marked_split_reg <= product_split_reg;
      end
    end
  end

  // split or whole window, chosen once the quiet test of the window is complete
  wire split_taken = (marked_split_reg != {BLOCK_W{1'b0}}) && (bend_sum_reg < QUIET_LIMIT);
  wire signed [S_W-1:0] slope_sum = split_taken ? split_sum_reg : whole_sum_reg;
  wire [SCALE_W-1:0] slope_scale = split_taken ? marked_scale_reg : WHOLE_SCALE;

  // frequency fit, -S * K(m) / 2^12, with the products by the two bytes of K(m) in the first step
  reg fit_half_valid_reg;
  reg signed [PART_W-1:0] fit_high_part_reg;
  reg signed [PART_W-1:0] fit_low_part_reg;
  reg [BLOCK_W-1:0] fit_split_reg;
  reg fit_raw_valid_reg;
  reg signed [FIT_W-1:0] fit_raw_reg;

  wire signed [PART_W-1:0] slope_wide = $signed({{(PART_W - S_W) {slope_sum[S_W-1]}}, slope_sum});
  wire signed [PART_W-1:0] scale_high = $signed(
      {{(PART_W - SCALE_BYTE_W) {1'b0}}, slope_scale[SCALE_W-1:SCALE_BYTE_W]}
  );
  wire signed [PART_W-1:0] scale_low = $signed(
      {{(PART_W - SCALE_BYTE_W) {1'b0}}, slope_scale[SCALE_BYTE_W-1:0]}
  );
  wire signed [WIDE_FIT_W-1:0] fit_product = $signed(
      {fit_high_part_reg, {SCALE_BYTE_W{1'b0}}}
  ) + $signed(
      {{(WIDE_FIT_W - PART_W) {fit_low_part_reg[PART_W-1]}}, fit_low_part_reg}
  );
  // the fit fits 29 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [WIDE_FIT_W-1:0] fit_shifted = fit_product >>> 12;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      fit_half_valid_reg <= 1'b0;
      fit_high_part_reg  <= {PART_W{1'b0}};
      fit_low_part_reg   <= {PART_W{1'b0}};
      fit_split_reg      <= {BLOCK_W{1'b0}};
      fit_raw_valid_reg  <= 1'b0;
      fit_raw_reg        <= {FIT_W{1'b0}};
    end else if (step) begin
      fit_half_valid_reg <= slope_done_reg;
      fit_raw_valid_reg  <= fit_half_valid_reg;
      if (slope_done_reg) begin
        fit_high_part_reg <= slope_wide * scale_high;
        fit_low_part_reg  <= slope_wide * scale_low;
        fit_split_reg     <= split_taken ? marked_split_reg : {BLOCK_W{1'b0}};
      end
      if (fit_half_valid_reg) fit_raw_reg <= $signed(fit_shifted[FIT_W-1:0]);
    end
  end

  assign fit_valid = fit_raw_valid_reg;
  assign fit_raw   = fit_raw_reg;
  assign fit_split = fit_split_reg;

endmodule
