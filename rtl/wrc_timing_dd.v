module wrc_timing_dd (
    input wire clk,
    input wire rst_n,
    input wire step,

    // tracking error records of the equalizer
    input wire        te_valid,
    input wire [23:0] te_error,
    input wire [ 2:0] te_seq,

    // sector values; a gain field is {mantissa, shift}
    input wire [2:0] sector_seq,
    input wire [7:0] sector_g1,
    input wire [7:0] sector_g2,
    input wire [8:0] sector_kp1,
    input wire [8:0] sector_kp2,
    input wire [8:0] sector_ki1,
    input wire [8:0] sector_ki2,

    // take in the nco step of a tracking cycle, with its gear
    input wire take,
    input wire take_first,
    input wire take_pull,

    // accumulator times the reciprocal and the gain mantissa, two steps after the take, and the
    // shifts that go with it
    output reg signed [37:0] product_p_reg,
    output reg signed [37:0] product_i_reg,
    output reg        [ 5:0] shift_p_reg,
    output reg        [ 5:0] shift_i_reg
);

  localparam SUM_W = 24;
  localparam TARGET_W = 8;
  localparam SQUARE_W = 16;
  localparam SG_W = 17;
  localparam RT_W = 10;
  localparam GAIN_W = 9;
  localparam MANT_W = 4;
  localparam PRODUCT_W = SUM_W + RT_W + MANT_W;
  localparam SHIFT_W = 4;
  localparam TOTAL_SHIFT_W = 6;
  localparam signed [SUM_W:0] SUM_MAX = (1 <<< (SUM_W - 1)) - 1;
  localparam signed [SUM_W:0] SUM_MIN = -(1 <<< (SUM_W - 1));

  // reciprocal table, round(2^16 / (2m + 65))
  function [RT_W-1:0] reciprocal;
    input [4:0] index;
    begin
      case (index)
        5'd0: reciprocal = 10'd1008;
        5'd1: reciprocal = 10'd978;
        5'd2: reciprocal = 10'd950;
        5'd3: reciprocal = 10'd923;
        5'd4: reciprocal = 10'd898;
        5'd5: reciprocal = 10'd874;
        5'd6: reciprocal = 10'd851;
        5'd7: reciprocal = 10'd830;
        5'd8: reciprocal = 10'd809;
        5'd9: reciprocal = 10'd790;
        5'd10: reciprocal = 10'd771;
        5'd11: reciprocal = 10'd753;
        5'd12: reciprocal = 10'd736;
        5'd13: reciprocal = 10'd720;
        5'd14: reciprocal = 10'd705;
        5'd15: reciprocal = 10'd690;
        5'd16: reciprocal = 10'd676;
        5'd17: reciprocal = 10'd662;
        5'd18: reciprocal = 10'd649;
        5'd19: reciprocal = 10'd636;
        5'd20: reciprocal = 10'd624;
        5'd21: reciprocal = 10'd612;
        5'd22: reciprocal = 10'd601;
        5'd23: reciprocal = 10'd590;
        5'd24: reciprocal = 10'd580;
        5'd25: reciprocal = 10'd570;
        5'd26: reciprocal = 10'd560;
        5'd27: reciprocal = 10'd551;
        5'd28: reciprocal = 10'd542;
        5'd29: reciprocal = 10'd533;
        5'd30: reciprocal = 10'd524;
        default: reciprocal = 10'd516;
      endcase
    end
  endfunction

  // detector gain of the target, 4096 + 2 g1^2 + (64 - g2)^2 + g2^2
  wire signed [TARGET_W-1:0] g1 = $signed(sector_g1);
  wire signed [TARGET_W-1:0] g2 = $signed(sector_g2);
  wire signed [SQUARE_W-1:0] g1_wide = $signed({{(SQUARE_W - TARGET_W) {g1[TARGET_W-1]}}, g1});
  wire signed [SQUARE_W-1:0] g2_wide = $signed({{(SQUARE_W - TARGET_W) {g2[TARGET_W-1]}}, g2});
  wire signed [SG_W:0] g2_from_unit = 18'sd64 - $signed(
      {{(SG_W + 1 - TARGET_W) {g2[TARGET_W-1]}}, g2}
  );
  wire [SQUARE_W-1:0] g1_square = $unsigned(g1_wide * g1_wide);
  wire [SQUARE_W-1:0] g2_square = $unsigned(g2_wide * g2_wide);
  // (64 - g2)^2 is at most 192^2
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SG_W:0] rest_square_wide = g2_from_unit * g2_from_unit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SG_W-1:0] g2_rest_square = rest_square_wide[SG_W-1:0];

  // the five bits below the leading one never reach bit 6
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SG_W-1:0] gain_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [RT_W-1:0] scale_reg;
  reg [SHIFT_W-1:0] shift_reg;

  reg [4:0] mantissa;
  reg [SHIFT_W-1:0] shift;

  always @(*) begin
    if (gain_reg[16]) begin
      mantissa = gain_reg[15:11];
      shift = 4'd10;
    end else if (gain_reg[15]) begin
      mantissa = gain_reg[14:10];
      shift = 4'd9;
    end else if (gain_reg[14]) begin
      mantissa = gain_reg[13:9];
      shift = 4'd8;
    end else if (gain_reg[13]) begin
      mantissa = gain_reg[12:8];
      shift = 4'd7;
    end else begin
      mantissa = gain_reg[11:7];
      shift = 4'd6;
    end
  end

  // per-sector constants, settled three cycles after the commit
  reg [SQUARE_W-1:0] g1_square_reg;
  reg [SQUARE_W-1:0] g2_square_reg;
  reg [SG_W-1:0] g2_rest_square_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      g1_square_reg      <= {SQUARE_W{1'b0}};
      g2_square_reg      <= {SQUARE_W{1'b0}};
      g2_rest_square_reg <= {SG_W{1'b0}};
      gain_reg           <= 17'd4096;
      scale_reg          <= {RT_W{1'b0}};
      shift_reg          <= 4'd6;
    end else begin
      g1_square_reg <= g1_square;
      g2_square_reg <= g2_square;
      g2_rest_square_reg <= g2_rest_square;
      gain_reg <= 17'd4096 + {g1_square_reg, 1'b0} + g2_rest_square_reg + {1'b0, g2_square_reg};
      scale_reg <= reciprocal(mantissa);
      shift_reg <= shift;
    end
  end

  // accumulator, taken and restarted by every step
  reg signed [SUM_W-1:0] sum_reg;
  wire use_error = te_valid && (te_seq == sector_seq);
  localparam signed [SUM_W:0] SUM_ZERO = 0;
  wire signed [SUM_W:0] sum_kept = step ? SUM_ZERO : $signed({sum_reg[SUM_W-1], sum_reg});
  wire signed [SUM_W:0] sum_added = use_error ? $signed({te_error[SUM_W-1], te_error}) : SUM_ZERO;
  wire signed [SUM_W:0] sum_next = sum_kept + sum_added;

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_reg <= {SUM_W{1'b0}};
    end else begin
      if (sum_next > SUM_MAX) sum_reg <= $signed(SUM_MAX[SUM_W-1:0]);
      else if (sum_next < SUM_MIN) sum_reg <= $signed(SUM_MIN[SUM_W-1:0]);
      else sum_reg <= $signed(sum_next[SUM_W-1:0]);
    end
  end

  // take: the accumulator times the reciprocal, with the gear's mantissas and shifts
  localparam GAIN_SHIFT_W = GAIN_W - MANT_W;
  localparam [GAIN_SHIFT_W-1:0] PULL_P = 1;
  localparam [GAIN_SHIFT_W-1:0] PULL_I = 2;
  localparam NORM_W = SUM_W + RT_W + 1;
  localparam signed [NORM_W-1:0] NORM_ZERO = 0;
  localparam signed [PRODUCT_W-1:0] PRODUCT_ZERO = 0;

  wire [GAIN_W-1:0] gain_p = (take_pull || take_first) ? sector_kp1 : sector_kp2;
  wire [GAIN_W-1:0] gain_i = (take_pull || take_first) ? sector_ki1 : sector_ki2;

  // the pull-in gear of a first read shifts one and two less than the first gear, down to zero
  wire [GAIN_SHIFT_W-1:0] field_shift_p = gain_p[GAIN_SHIFT_W-1:0];
  wire [GAIN_SHIFT_W-1:0] field_shift_i = gain_i[GAIN_SHIFT_W-1:0];
  wire [GAIN_SHIFT_W-1:0] pull_shift_p = (field_shift_p > PULL_P) ? field_shift_p - PULL_P : {GAIN_SHIFT_W{1'b0}};
  wire [GAIN_SHIFT_W-1:0] pull_shift_i = (field_shift_i > PULL_I) ? field_shift_i - PULL_I : {GAIN_SHIFT_W{1'b0}};
  wire [GAIN_SHIFT_W-1:0] gear_shift_p = take_pull ? pull_shift_p : field_shift_p;
  wire [GAIN_SHIFT_W-1:0] gear_shift_i = take_pull ? pull_shift_i : field_shift_i;
  wire signed [NORM_W-1:0] sum_wide = $signed({{(RT_W + 1) {sum_reg[SUM_W-1]}}, sum_reg});
  wire signed [NORM_W-1:0] scale_wide = $signed({{(SUM_W + 1) {1'b0}}, scale_reg});

  reg signed [NORM_W-1:0] norm_reg;
  reg [MANT_W-1:0] mant_p_reg;
  reg [MANT_W-1:0] mant_i_reg;
  reg [TOTAL_SHIFT_W-1:0] norm_shift_p_reg;
  reg [TOTAL_SHIFT_W-1:0] norm_shift_i_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      norm_reg         <= NORM_ZERO;
      mant_p_reg       <= {MANT_W{1'b0}};
      mant_i_reg       <= {MANT_W{1'b0}};
      norm_shift_p_reg <= {TOTAL_SHIFT_W{1'b0}};
      norm_shift_i_reg <= {TOTAL_SHIFT_W{1'b0}};
    end else if (step) begin
      norm_reg         <= take ? sum_wide * scale_wide : NORM_ZERO;
      mant_p_reg       <= gain_p[GAIN_W-1:GAIN_SHIFT_W];
      mant_i_reg       <= gain_i[GAIN_W-1:GAIN_SHIFT_W];
      norm_shift_p_reg <= {2'b00, shift_reg} + {1'b0, gear_shift_p};
      norm_shift_i_reg <= {2'b00, shift_reg} + {1'b0, gear_shift_i};
    end
  end

  // gain mantissas in the step after the take
  wire signed [PRODUCT_W-1:0] norm_wide = $signed(
      {{(PRODUCT_W - NORM_W) {norm_reg[NORM_W-1]}}, norm_reg}
  );
  wire signed [PRODUCT_W-1:0] mant_p_wide = $signed({{(PRODUCT_W - MANT_W) {1'b0}}, mant_p_reg});
  wire signed [PRODUCT_W-1:0] mant_i_wide = $signed({{(PRODUCT_W - MANT_W) {1'b0}}, mant_i_reg});

  always @(posedge clk) begin
    if (!rst_n) begin
      product_p_reg <= PRODUCT_ZERO;
      product_i_reg <= PRODUCT_ZERO;
      shift_p_reg   <= {TOTAL_SHIFT_W{1'b0}};
      shift_i_reg   <= {TOTAL_SHIFT_W{1'b0}};
    end else if (step) begin
      product_p_reg <= norm_wide * mant_p_wide;
      product_i_reg <= norm_wide * mant_i_wide;
      shift_p_reg   <= norm_shift_p_reg;
      shift_i_reg   <= norm_shift_i_reg;
    end
  end

endmodule
