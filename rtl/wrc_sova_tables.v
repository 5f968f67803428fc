module wrc_sova_tables #(
    parameter TABLE_W = 1152
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    output wire               busy,
    output wire               ending,
    output wire               done,
    input  wire [       79:0] np_p1,
    input  wire [       79:0] np_p2,
    input  wire [       55:0] np_var,
    input  wire [        7:0] target_g1,
    input  wire [        7:0] target_g2,
    output wire [TABLE_W-1:0] table_set
);

  localparam PATTERNS = 8;
  localparam BRANCHES = 32;
  localparam BRANCH_IDX_W = 5;
  localparam NP_COEF_W = 10;
  localparam VAR_W = 7;
  localparam TARGET_W = 8;
  localparam SCALE_W = 13;
  localparam COEF_W = 15;
  localparam LOG_W = 5;
  localparam LEVEL_W = 24;
  localparam PATTERN_W = 48;
  localparam LEVEL_LSB = PATTERNS * PATTERN_W;
  localparam IDEAL_W = 10;
  localparam TERM_W = 20;
  localparam COEF_PRODUCT_W = 24;
  localparam SPREAD_W = 20;
  localparam LEVEL_PRODUCT_W = 34;
  localparam STAGES = 4;
  localparam [IDEAL_W-1:0] UNIT_LEVEL = 10'd64;
  localparam [BRANCH_IDX_W-1:0] LAST_BRANCH = 5'd31;
  localparam COEF_SHIFT = 8;
  localparam LEVEL_SHIFT = 9;
  localparam [COEF_PRODUCT_W-1:0] ROUND_COEF = 1 << (COEF_SHIFT - 1);
  localparam [LEVEL_PRODUCT_W-1:0] ROUND_LEVEL = 1 << (LEVEL_SHIFT - 1);

  integer                          index;

  // control
  reg                              busy_reg;
  reg                              issue_reg;
  reg     [      BRANCH_IDX_W-1:0] count_reg;
  reg     [            STAGES-1:0] stage_valid_reg;
  reg                              done_reg;
  reg                              last_write_reg;
  wire                             accept;

  // inputs held for the whole derivation
  reg     [PATTERNS*NP_COEF_W-1:0] p1_reg;
  reg     [PATTERNS*NP_COEF_W-1:0] p2_reg;
  reg     [    PATTERNS*VAR_W-1:0] var_reg;
  reg     [          TARGET_W-1:0] g1_reg;
  reg     [          TARGET_W-1:0] g2_reg;

  wire    [         NP_COEF_W-1:0] p1_field          [0:PATTERNS-1];
  wire    [         NP_COEF_W-1:0] p2_field          [0:PATTERNS-1];
  wire    [             VAR_W-1:0] var_field         [0:PATTERNS-1];

  // stage 1: lookups
  wire    [      BRANCH_IDX_W-1:0] branch_q;
  wire    [                   2:0] pattern_c;
  wire    [             VAR_W-1:0] var_code;
  wire    [           SCALE_W-1:0] rom_scale;
  wire    [             LOG_W-1:0] rom_log;
  reg     [      BRANCH_IDX_W-1:0] q1_reg;
  reg     [           SCALE_W-1:0] scale1_reg;
  reg     [             LOG_W-1:0] log1_reg;
  reg     [         NP_COEF_W-1:0] p1_1_reg;
  reg     [         NP_COEF_W-1:0] p2_1_reg;
  reg     [           IDEAL_W-1:0] ideal0_1_reg;
  reg     [           IDEAL_W-1:0] ideal1_1_reg;
  reg     [           IDEAL_W-1:0] ideal2_1_reg;

  // stage 2: products
  reg     [      BRANCH_IDX_W-1:0] q2_reg;
  reg     [           SCALE_W-1:0] scale2_reg;
  reg     [             LOG_W-1:0] log2_reg;
  reg     [           IDEAL_W-1:0] ideal0_2_reg;
  reg     [            TERM_W-1:0] term1_reg;
  reg     [            TERM_W-1:0] term2_reg;
  reg     [    COEF_PRODUCT_W-1:0] coef1_product_reg;
  reg     [    COEF_PRODUCT_W-1:0] coef2_product_reg;

  // stage 3: predicted ideal level and rounded coefficients
  reg     [      BRANCH_IDX_W-1:0] q3_reg;
  reg     [           SCALE_W-1:0] scale3_reg;
  reg     [             LOG_W-1:0] log3_reg;
  reg     [          SPREAD_W-1:0] spread_reg;
  reg     [            COEF_W-1:0] coef1_reg;
  reg     [            COEF_W-1:0] coef2_reg;
  wire    [          SPREAD_W-1:0] spread_next;

  // rounded values keep only their proven range
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [    COEF_PRODUCT_W-1:0] coef1_rounded;
  wire    [    COEF_PRODUCT_W-1:0] coef2_rounded;
  wire    [   LEVEL_PRODUCT_W-1:0] level_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  // stage 4: scaled level
  reg     [      BRANCH_IDX_W-1:0] q4_reg;
  reg     [   LEVEL_PRODUCT_W-1:0] level_product_reg;
  reg     [         PATTERN_W-1:0] pattern4_reg;

  // stage 5: rounded level, written into the set
  reg     [           TABLE_W-1:0] table_reg;

  // ideal level in half sample units for three bits, bit 0 the newest
  function [IDEAL_W-1:0] ideal;
    input [2:0] bits;
    input [TARGET_W-1:0] g1;
    input [TARGET_W-1:0] g2;
    reg [IDEAL_W-1:0] g1_wide;
    reg [IDEAL_W-1:0] g2_wide;
    begin
      g1_wide = {{(IDEAL_W - TARGET_W) {g1[TARGET_W-1]}}, g1};
      g2_wide = {{(IDEAL_W - TARGET_W) {g2[TARGET_W-1]}}, g2};
      ideal = (bits[0] ? UNIT_LEVEL : -UNIT_LEVEL) + (bits[1] ? g1_wide : -g1_wide) +
          (bits[2] ? g2_wide : -g2_wide);
    end
  endfunction

  assign accept = start & ~busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg        <= 1'b0;
      issue_reg       <= 1'b0;
      count_reg       <= {BRANCH_IDX_W{1'b0}};
      stage_valid_reg <= {STAGES{1'b0}};
      done_reg        <= 1'b0;
      last_write_reg  <= 1'b0;
    end else begin
      stage_valid_reg <= {stage_valid_reg[STAGES-2:0], issue_reg};
      done_reg        <= last_write_reg;

      // last branch seen one stage early, so that ending leaves a flop
      last_write_reg  <= stage_valid_reg[STAGES-2] & (q3_reg == LAST_BRANCH);

      if (accept) begin
        busy_reg  <= 1'b1;
        issue_reg <= 1'b1;
        count_reg <= {BRANCH_IDX_W{1'b0}};
      end else begin
        if (issue_reg) begin
          count_reg <= count_reg + 1'b1;
          if (count_reg == LAST_BRANCH) begin
            issue_reg <= 1'b0;
          end
        end
        if (last_write_reg) begin
          busy_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      p1_reg  <= np_p1;
      p2_reg  <= np_p2;
      var_reg <= np_var;
      g1_reg  <= target_g1;
      g2_reg  <= target_g2;
    end
  end

  genvar g;
  generate
    for (g = 0; g < PATTERNS; g = g + 1) begin : g_field
      assign p1_field[g]  = p1_reg[g*NP_COEF_W+:NP_COEF_W];
      assign p2_field[g]  = p2_reg[g*NP_COEF_W+:NP_COEF_W];
      assign var_field[g] = var_reg[g*VAR_W+:VAR_W];
    end
  endgenerate

  // stage 1
  assign branch_q  = count_reg;
  assign pattern_c = count_reg[2:0];
  assign var_code  = var_field[pattern_c];

  wrc_sova_tables_rom u_rom (
      .code    (var_code),
      .scale   (rom_scale),
      .log_term(rom_log)
  );

  always @(posedge clk) begin
    q1_reg       <= branch_q;
    scale1_reg   <= rom_scale;
    log1_reg     <= rom_log;
    p1_1_reg     <= p1_field[pattern_c];
    p2_1_reg     <= p2_field[pattern_c];
    ideal0_1_reg <= ideal(branch_q[2:0], g1_reg, g2_reg);
    ideal1_1_reg <= ideal(branch_q[3:1], g1_reg, g2_reg);
    ideal2_1_reg <= ideal(branch_q[4:2], g1_reg, g2_reg);
  end

  // stage 2
  always @(posedge clk) begin
    q2_reg <= q1_reg;
    scale2_reg <= scale1_reg;
    log2_reg <= log1_reg;
    ideal0_2_reg <= ideal0_1_reg;
    term1_reg <= $unsigned(
        $signed(
            {{(TERM_W - NP_COEF_W) {p1_1_reg[NP_COEF_W-1]}}, p1_1_reg}
        ) * $signed(
            {{(TERM_W - IDEAL_W) {ideal1_1_reg[IDEAL_W-1]}}, ideal1_1_reg}
        )
    );
    term2_reg <= $unsigned(
        $signed(
            {{(TERM_W - NP_COEF_W) {p2_1_reg[NP_COEF_W-1]}}, p2_1_reg}
        ) * $signed(
            {{(TERM_W - IDEAL_W) {ideal2_1_reg[IDEAL_W-1]}}, ideal2_1_reg}
        )
    );
    coef1_product_reg <= $unsigned(
        $signed(
            {{(COEF_PRODUCT_W - SCALE_W) {1'b0}}, scale1_reg}
        ) * $signed(
            {{(COEF_PRODUCT_W - NP_COEF_W) {p1_1_reg[NP_COEF_W-1]}}, p1_1_reg}
        )
    );
    coef2_product_reg <= $unsigned(
        $signed(
            {{(COEF_PRODUCT_W - SCALE_W) {1'b0}}, scale1_reg}
        ) * $signed(
            {{(COEF_PRODUCT_W - NP_COEF_W) {p2_1_reg[NP_COEF_W-1]}}, p2_1_reg}
        )
    );
  end

  // stage 3
  assign spread_next = {{(SPREAD_W - IDEAL_W - 8) {ideal0_2_reg[IDEAL_W-1]}}, ideal0_2_reg, 8'd0} -
      term1_reg - term2_reg;
  assign coef1_rounded = coef1_product_reg + ROUND_COEF;
  assign coef2_rounded = coef2_product_reg + ROUND_COEF;

  always @(posedge clk) begin
    q3_reg     <= q2_reg;
    scale3_reg <= scale2_reg;
    log3_reg   <= log2_reg;
    spread_reg <= spread_next;
    coef1_reg  <= coef1_rounded[COEF_W+COEF_SHIFT-1:COEF_SHIFT];
    coef2_reg  <= coef2_rounded[COEF_W+COEF_SHIFT-1:COEF_SHIFT];
  end

  // stage 4
  always @(posedge clk) begin
    q4_reg <= q3_reg;
    level_product_reg <= $unsigned(
        $signed(
            {{(LEVEL_PRODUCT_W - SCALE_W) {1'b0}}, scale3_reg}
        ) * $signed(
            {{(LEVEL_PRODUCT_W - SPREAD_W) {spread_reg[SPREAD_W-1]}}, spread_reg}
        )
    );
    pattern4_reg <= {log3_reg, coef2_reg, coef1_reg, scale3_reg};
  end

  // stage 5
  assign level_rounded = level_product_reg + ROUND_LEVEL;

  always @(posedge clk) begin
    if (stage_valid_reg[STAGES-1]) begin
      for (index = 0; index < BRANCHES; index = index + 1) begin
        if (q4_reg == index[BRANCH_IDX_W-1:0]) begin
          table_reg[LEVEL_LSB+index*LEVEL_W+:LEVEL_W] <= level_rounded[LEVEL_W+LEVEL_SHIFT-1:LEVEL_SHIFT];
        end
      end
      for (index = 0; index < PATTERNS; index = index + 1) begin
        if (q4_reg == index[BRANCH_IDX_W-1:0]) begin
          table_reg[index*PATTERN_W+:PATTERN_W] <= pattern4_reg;
        end
      end
    end
  end

  assign busy      = busy_reg;
  assign ending    = last_write_reg;
  assign done      = done_reg;
  assign table_set = table_reg;

endmodule
