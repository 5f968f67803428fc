module wrc_farrow_coef (
    input wire clk,
    input wire rst_n,
    input wire step,

    // lanes 2 and 3 of word k - 1, word k, lanes 0 and 1 of word k + 1
    input wire [15:0] prev_data,
    input wire [ 1:0] prev_erase,
    input wire [31:0] cur_data,
    input wire [ 3:0] cur_erase,
    input wire [15:0] next_data,
    input wire [ 1:0] next_erase,

    // coefficient sets for base indices -1 to 3, two steps later
    output wire [39:0] coef_t1,
    output wire [79:0] coef_c1,
    output wire [79:0] coef_c2,
    output wire [79:0] coef_c3,
    output wire [ 4:0] coef_erase
);

  localparam BASES = 5;
  localparam WINDOW = 8;
  localparam SAMPLE_W = 8;
  localparam C_W = 12;
  localparam COEF_W = 16;
  localparam PRODUCT_W = 23;
  localparam ROUND_SHIFT = 6;
  localparam signed [PRODUCT_W-1:0] SIXTH = 683;
  localparam signed [PRODUCT_W-1:0] ROUND_HALF = 32;

  integer                       base;

  // samples -2 to 5 of the cycle
  wire    [WINDOW*SAMPLE_W-1:0] window_data = {next_data, cur_data, prev_data};
  wire    [         WINDOW-1:0] window_erase = {next_erase, cur_erase, prev_erase};

  function signed [C_W-1:0] sample;
    input [WINDOW*SAMPLE_W-1:0] data;
    input integer position;
    begin
      sample = $signed(
          {
            {(C_W - SAMPLE_W) {data[SAMPLE_W*position+SAMPLE_W-1]}},
            data[SAMPLE_W*position+:SAMPLE_W]
          }
      );
    end
  endfunction

  // integer combinations; base index b = base - 1 uses window positions base to base + 3
  reg signed [C_W-1:0] sum1[0:BASES-1];
  reg signed [C_W-1:0] sum2[0:BASES-1];
  reg signed [C_W-1:0] sum3[0:BASES-1];
  reg signed [C_W-1:0] t0;
  reg signed [C_W-1:0] t1;
  reg signed [C_W-1:0] t2;
  reg signed [C_W-1:0] t3;

  always @(*) begin
    for (base = 0; base < BASES; base = base + 1) begin
      t0 = sample (window_data, base);
      t1 = sample (window_data, base + 1);
      t2 = sample (window_data, base + 2);
      t3 = sample (window_data, base + 3);
      sum1[base] = -(t0 <<< 1) - (t1 + (t1 <<< 1)) + ((t2 <<< 2) + (t2 <<< 1)) - t3;
      sum2[base] = t0 - (t1 <<< 1) + t2;
      sum3[base] = -t0 + (t1 + (t1 <<< 1)) - (t2 + (t2 <<< 1)) + t3;
    end
  end

  reg signed [     C_W-1:0] sum1_reg  [0:BASES-1];
  reg signed [     C_W-1:0] sum2_reg  [0:BASES-1];
  reg signed [     C_W-1:0] sum3_reg  [0:BASES-1];
  reg        [SAMPLE_W-1:0] t1_reg    [0:BASES-1];
  reg        [   BASES-1:0] erase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (base = 0; base < BASES; base = base + 1) begin
        sum1_reg[base] <= {C_W{1'b0}};
        sum2_reg[base] <= {C_W{1'b0}};
        sum3_reg[base] <= {C_W{1'b0}};
        t1_reg[base]   <= {SAMPLE_W{1'b0}};
      end
      erase_reg <= {BASES{1'b0}};
    end else if (step) begin
      for (base = 0; base < BASES; base = base + 1) begin
        sum1_reg[base]  <= sum1[base];
        sum2_reg[base]  <= sum2[base];
        sum3_reg[base]  <= sum3[base];
        t1_reg[base]    <= window_data[SAMPLE_W*(base+1)+:SAMPLE_W];
        erase_reg[base] <= |window_erase[base+:4];
      end
    end
  end

  // division by six as a multiply by 683/4096, rounded; the rounding drops the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PRODUCT_W-1:0] product1[0:BASES-1];
  reg signed [PRODUCT_W-1:0] product3[0:BASES-1];
  /* verilator lint_on UNUSEDSIGNAL */

  function signed [PRODUCT_W-1:0] widen;
    input signed [C_W-1:0] value;
    begin
      widen = $signed({{(PRODUCT_W - C_W) {value[C_W-1]}}, value});
    end
  endfunction

  always @(*) begin
    for (base = 0; base < BASES; base = base + 1) begin
      product1[base] = widen(sum1_reg[base]) * SIXTH + ROUND_HALF;
      product3[base] = widen(sum3_reg[base]) * SIXTH + ROUND_HALF;
    end
  end

  reg signed [  COEF_W-1:0] c1_reg      [0:BASES-1];
  reg signed [  COEF_W-1:0] c2_reg      [0:BASES-1];
  reg signed [  COEF_W-1:0] c3_reg      [0:BASES-1];
  reg        [SAMPLE_W-1:0] c0_reg      [0:BASES-1];
  reg        [   BASES-1:0] c_erase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (base = 0; base < BASES; base = base + 1) begin
        c1_reg[base] <= {COEF_W{1'b0}};
        c2_reg[base] <= {COEF_W{1'b0}};
        c3_reg[base] <= {COEF_W{1'b0}};
        c0_reg[base] <= {SAMPLE_W{1'b0}};
      end
      c_erase_reg <= {BASES{1'b0}};
    end else if (step) begin
      for (base = 0; base < BASES; base = base + 1) begin
        c1_reg[base] <= $signed(product1[base][ROUND_SHIFT+:COEF_W]);
        c3_reg[base] <= $signed(product3[base][ROUND_SHIFT+:COEF_W]);
        c2_reg[base] <= $signed({sum2_reg[base][C_W-2:0], 5'b00000});
        c0_reg[base] <= t1_reg[base];
      end
      c_erase_reg <= erase_reg;
    end
  end

  genvar g;
  generate
    for (g = 0; g < BASES; g = g + 1) begin : g_pack
      assign coef_t1[SAMPLE_W*g+:SAMPLE_W] = c0_reg[g];
      assign coef_c1[COEF_W*g+:COEF_W]     = $unsigned(c1_reg[g]);
      assign coef_c2[COEF_W*g+:COEF_W]     = $unsigned(c2_reg[g]);
      assign coef_c3[COEF_W*g+:COEF_W]     = $unsigned(c3_reg[g]);
    end
  endgenerate

  assign coef_erase = c_erase_reg;

endmodule
