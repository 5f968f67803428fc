module wrc_farrow_lane (
    input wire clk,
    input wire rst_n,
    input wire step,

    // coefficient sets for base indices -1 to 3
    input wire [39:0] coef_t1,
    input wire [79:0] coef_c1,
    input wire [79:0] coef_c2,
    input wire [79:0] coef_c3,
    input wire [ 4:0] coef_erase,

    // instant of the lane
    input wire       lane_on,
    input wire [2:0] index,
    input wire [7:0] mu,

    output reg [7:0] sample_reg,
    output reg       erase_reg
);

  localparam SAMPLE_W = 8;
  localparam COEF_W = 16;
  localparam MU_W = 8;
  localparam MU2_W = 10;
  localparam Q3_W = 20;
  localparam TERM_W = 27;
  localparam signed [TERM_W-1:0] ROUND_HALF = 27'sd32768;
  localparam signed [TERM_W-1:0] SAMPLE_MAX = 27'sd127;
  localparam signed [TERM_W-1:0] SAMPLE_MIN = -27'sd128;

  localparam PRODUCT1_W = COEF_W + MU_W + 1;
  localparam PRODUCT2_W = COEF_W + MU2_W + 1;
  localparam PRODUCT3_W = Q3_W + MU2_W + 1;

  // base index -1 to 3 selects set 0 to 4
  wire        [           2:0] set = index + 3'd1;
  wire        [           6:0] coef_offset = {set, 4'b0000};
  wire        [           5:0] sample_offset = {set, 3'b000};

  // f1: select the set, powers of mu
  reg signed  [  SAMPLE_W-1:0] f1_t1_reg;
  reg signed  [    COEF_W-1:0] f1_c2_reg;
  reg signed  [      Q3_W-1:0] f1_q3_reg;
  reg signed  [    TERM_W-1:0] f1_term1_reg;
  reg         [     MU2_W-1:0] f1_mu2_reg;
  reg                          f1_erase_reg;

  wire        [    COEF_W-1:0] c1 = coef_c1[coef_offset+:COEF_W];
  wire        [    COEF_W-1:0] c3 = coef_c3[coef_offset+:COEF_W];
  wire signed [PRODUCT1_W-1:0] mu_wide = $signed({{(PRODUCT1_W - MU_W) {1'b0}}, mu});
  wire signed [PRODUCT1_W-1:0] c1_wide = $signed({{(PRODUCT1_W - COEF_W) {c1[COEF_W-1]}}, c1});
  wire signed [PRODUCT1_W-1:0] c3_wide = $signed({{(PRODUCT1_W - COEF_W) {c3[COEF_W-1]}}, c3});
  wire signed [PRODUCT1_W-1:0] c1_mu = c1_wide * mu_wide;
  wire signed [PRODUCT1_W-1:0] c3_mu = c3_wide * mu_wide;
  // the upper bits of the shifted product repeat its sign, and the square keeps ten fraction bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT1_W-1:0] c3_mu_shifted = c3_mu >>> 4;
  wire        [    2*MU_W-1:0] mu_squared = mu * mu;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      f1_t1_reg    <= {SAMPLE_W{1'b0}};
      f1_c2_reg    <= {COEF_W{1'b0}};
      f1_q3_reg    <= {Q3_W{1'b0}};
      f1_term1_reg <= {TERM_W{1'b0}};
      f1_mu2_reg   <= {MU2_W{1'b0}};
      f1_erase_reg <= 1'b0;
    end else if (step) begin
      f1_t1_reg    <= $signed(coef_t1[sample_offset+:SAMPLE_W]);
      f1_c2_reg    <= $signed(coef_c2[coef_offset+:COEF_W]);
      f1_q3_reg    <= $signed(c3_mu_shifted[Q3_W-1:0]);
      f1_term1_reg <= $signed({c1_mu, 2'b00});
      f1_mu2_reg   <= mu_squared[2*MU_W-1:6];
      f1_erase_reg <= lane_on && coef_erase[set];
    end
  end

  // f2: second and third powers
  reg signed [TERM_W-1:0] f2_sum01_reg;
  reg signed [TERM_W-1:0] f2_term2_reg;
  reg signed [TERM_W-1:0] f2_term3_reg;
  reg f2_erase_reg;

  wire signed [PRODUCT2_W-1:0] c2_wide = $signed(
      {{(PRODUCT2_W - COEF_W) {f1_c2_reg[COEF_W-1]}}, f1_c2_reg}
  );
  wire signed [PRODUCT2_W-1:0] mu2_wide2 = $signed({{(PRODUCT2_W - MU2_W) {1'b0}}, f1_mu2_reg});
  wire signed [PRODUCT3_W-1:0] q3_wide = $signed(
      {{(PRODUCT3_W - Q3_W) {f1_q3_reg[Q3_W-1]}}, f1_q3_reg}
  );
  wire signed [PRODUCT3_W-1:0] mu2_wide3 = $signed({{(PRODUCT3_W - MU2_W) {1'b0}}, f1_mu2_reg});
  wire signed [PRODUCT2_W-1:0] c2_mu2 = c2_wide * mu2_wide2;
  wire signed [PRODUCT3_W-1:0] q3_mu2 = q3_wide * mu2_wide3;
  // the upper bits repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT3_W-1:0] q3_mu2_shifted = q3_mu2 >>> 4;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [TERM_W-1:0] term0 = $signed(
      {{(TERM_W - SAMPLE_W - 16) {f1_t1_reg[SAMPLE_W-1]}}, f1_t1_reg, 16'd0}
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      f2_sum01_reg <= {TERM_W{1'b0}};
      f2_term2_reg <= {TERM_W{1'b0}};
      f2_term3_reg <= {TERM_W{1'b0}};
      f2_erase_reg <= 1'b0;
    end else if (step) begin
      f2_sum01_reg <= term0 + f1_term1_reg + ROUND_HALF;
      f2_term2_reg <= c2_mu2;
      f2_term3_reg <= $signed(q3_mu2_shifted[TERM_W-1:0]);
      f2_erase_reg <= f1_erase_reg;
    end
  end

  // f3: sum, round, saturate
  wire signed [TERM_W-1:0] total = f2_sum01_reg + f2_term2_reg + f2_term3_reg;
  wire signed [TERM_W-1:0] rounded = total >>> 16;

  always @(posedge clk) begin
    if (!rst_n) begin
      sample_reg <= {SAMPLE_W{1'b0}};
      erase_reg  <= 1'b0;
    end else if (step) begin
      if (rounded > SAMPLE_MAX) sample_reg <= SAMPLE_MAX[SAMPLE_W-1:0];
      else if (rounded < SAMPLE_MIN) sample_reg <= SAMPLE_MIN[SAMPLE_W-1:0];
      else sample_reg <= rounded[SAMPLE_W-1:0];
      erase_reg <= f2_erase_reg;
    end
  end

endmodule
