module wrc_sova_bm #(
    parameter TABLE_W   = 1152,
    // bits of the pair given branch metrics; the layout sets 1, which keeps every stage and width
    parameter BIT_LANES = 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               pair_first,
    input  wire               pair_known,
    input  wire [        3:0] pair_state,
    input  wire [       15:0] pair_sample,
    input  wire [       15:0] pair_history,
    input  wire [       11:0] pair_prior,
    input  wire [TABLE_W-1:0] table_set,
    output wire               branch_first,
    output wire               branch_known,
    output wire [        3:0] branch_state,
    output wire [      255:0] branch_early,
    output wire [      255:0] branch_late
);

  localparam SAMPLE_W = 8;
  localparam PRIOR_W = 6;
  localparam STATE_W = 4;
  localparam PATTERNS = 8;
  localparam BRANCHES = 32;
  localparam SCALE_W = 13;
  localparam COEF_W = 15;
  localparam LOG_W = 5;
  localparam LEVEL_W = 24;
  localparam PATTERN_W = 48;
  localparam LEVEL_LSB = PATTERNS * PATTERN_W;
  localparam SCALE_PRODUCT_W = 22;
  localparam COEF_PRODUCT_W = 23;
  localparam PREDICT_W = 24;
  localparam ERROR_W = 25;
  localparam MAG_W = 8;
  localparam SQUARE_W = 16;
  localparam BRANCH_W = 8;
  localparam SUM_W = 10;
  localparam ROUND_SHIFT = 8;
  localparam [BRANCH_W-1:0] BRANCH_MAX = 8'd255;
  localparam [SAMPLE_W-1:0] ERASED = 8'h80;
  localparam STAGES = 6;

  integer                          bit_index;
  integer                          pattern;
  integer                          branch;
  integer                          stage;

  // flags that ride with the pair, one entry per stage
  reg        [         STAGES-1:0] first_reg;
  reg        [         STAGES-1:0] known_reg;
  reg        [ STATE_W*STAGES-1:0] state_reg;

  // table copies for the later stages
  reg        [        LEVEL_W-1:0] level_reg         [0:BRANCHES-1];
  reg        [          LOG_W-1:0] log_reg           [0:PATTERNS-1];

  // erasure and prior of each bit, per stage
  reg        [                1:0] erased_reg        [  0:STAGES-2];
  reg        [        PRIOR_W-1:0] prior_reg         [  0:STAGES-2] [         0:1];

  reg signed [SCALE_PRODUCT_W-1:0] product_s_reg     [         0:1] [0:PATTERNS-1];
  reg signed [ COEF_PRODUCT_W-1:0] product_b1_reg    [         0:1] [0:PATTERNS-1];
  reg signed [ COEF_PRODUCT_W-1:0] product_b2_reg    [         0:1] [0:PATTERNS-1];
  reg        [      PREDICT_W-1:0] predict_reg       [         0:1] [0:PATTERNS-1];
  reg        [        ERROR_W-1:0] error_reg         [         0:1] [0:BRANCHES-1];
  reg        [          MAG_W-1:0] mag_reg           [         0:1] [0:BRANCHES-1];
  reg        [          MAG_W-1:0] square_reg        [         0:1] [0:BRANCHES-1];
  reg        [       BRANCH_W-1:0] branch_reg        [         0:1] [0:BRANCHES-1];

  reg signed [SCALE_PRODUCT_W-1:0] product_s_next    [         0:1] [0:PATTERNS-1];
  reg signed [ COEF_PRODUCT_W-1:0] product_b1_next   [         0:1] [0:PATTERNS-1];
  reg signed [ COEF_PRODUCT_W-1:0] product_b2_next   [         0:1] [0:PATTERNS-1];
  reg        [      PREDICT_W-1:0] predict_next      [         0:1] [0:PATTERNS-1];
  reg        [        ERROR_W-1:0] error_next        [         0:1] [0:BRANCHES-1];
  reg        [          MAG_W-1:0] mag_next          [         0:1] [0:BRANCHES-1];
  reg        [          MAG_W-1:0] square_next       [         0:1] [0:BRANCHES-1];
  reg        [       BRANCH_W-1:0] branch_next       [         0:1] [0:BRANCHES-1];

  reg        [                1:0] erased_next;
  reg        [       SAMPLE_W-1:0] sample            [         0:3];
  reg        [       SAMPLE_W-1:0] y0;
  reg        [       SAMPLE_W-1:0] y1;
  reg        [       SAMPLE_W-1:0] y2;
  reg        [        SCALE_W-1:0] scale;
  reg        [         COEF_W-1:0] coef_b1;
  reg        [         COEF_W-1:0] coef_b2;
  reg signed [SCALE_PRODUCT_W-1:0] scale_wide;
  reg signed [SCALE_PRODUCT_W-1:0] y0_wide;
  reg signed [ COEF_PRODUCT_W-1:0] coef1_wide;
  reg signed [ COEF_PRODUCT_W-1:0] coef2_wide;
  reg signed [ COEF_PRODUCT_W-1:0] y1_wide;
  reg signed [ COEF_PRODUCT_W-1:0] y2_wide;
  reg        [        ERROR_W-1:0] error_word;
  reg        [       SQUARE_W-1:0] square_full;

  // the bits below the rounding point are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg        [        ERROR_W-1:0] error_abs_rounded;
  reg        [       SQUARE_W-1:0] square_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  reg        [          SUM_W-1:0] channel;
  reg        [          SUM_W-1:0] prior_term;
  reg        [          SUM_W-1:0] total;
  reg        [        PRIOR_W-1:0] prior;

  // samples in time order: y[k-2], y[k-1], y[k], y[k+1]
  always @(*) begin
    sample[0] = pair_history[SAMPLE_W-1:0];
    sample[1] = pair_history[2*SAMPLE_W-1:SAMPLE_W];
    sample[2] = pair_sample[SAMPLE_W-1:0];
    sample[3] = pair_sample[2*SAMPLE_W-1:SAMPLE_W];
  end

  // predictor products, stage 1
  always @(*) begin
    for (bit_index = 0; bit_index < BIT_LANES; bit_index = bit_index + 1) begin
      y0 = sample[bit_index+2];
      y1 = sample[bit_index+1];
      y2 = sample[bit_index];
      erased_next[bit_index] = (y0 == ERASED) | (y1 == ERASED) | (y2 == ERASED);
      for (pattern = 0; pattern < PATTERNS; pattern = pattern + 1) begin
        scale = table_set[pattern*PATTERN_W+:SCALE_W];
        coef_b1 = table_set[pattern*PATTERN_W+SCALE_W+:COEF_W];
        coef_b2 = table_set[pattern*PATTERN_W+SCALE_W+COEF_W+:COEF_W];
        scale_wide = $signed({{(SCALE_PRODUCT_W - SCALE_W) {1'b0}}, scale});
        y0_wide = $signed({{(SCALE_PRODUCT_W - SAMPLE_W) {y0[SAMPLE_W-1]}}, y0});
        coef1_wide = $signed({{(COEF_PRODUCT_W - COEF_W) {coef_b1[COEF_W-1]}}, coef_b1});
        coef2_wide = $signed({{(COEF_PRODUCT_W - COEF_W) {coef_b2[COEF_W-1]}}, coef_b2});
        y1_wide = $signed({{(COEF_PRODUCT_W - SAMPLE_W) {y1[SAMPLE_W-1]}}, y1});
        y2_wide = $signed({{(COEF_PRODUCT_W - SAMPLE_W) {y2[SAMPLE_W-1]}}, y2});
        product_s_next[bit_index][pattern] = scale_wide * y0_wide;
        product_b1_next[bit_index][pattern] = coef1_wide * y1_wide;
        product_b2_next[bit_index][pattern] = coef2_wide * y2_wide;
      end
    end
  end

  // prediction, stage 2
  always @(*) begin
    for (bit_index = 0; bit_index < BIT_LANES; bit_index = bit_index + 1) begin
      for (pattern = 0; pattern < PATTERNS; pattern = pattern + 1) begin
        predict_next[bit_index][pattern] =
            {{(PREDICT_W - SCALE_PRODUCT_W) {product_s_reg[bit_index][pattern][SCALE_PRODUCT_W-1]}},
             product_s_reg[bit_index][pattern]} -
            {{(PREDICT_W - COEF_PRODUCT_W) {product_b1_reg[bit_index][pattern][COEF_PRODUCT_W-1]}},
             product_b1_reg[bit_index][pattern]} -
            {{(PREDICT_W - COEF_PRODUCT_W) {product_b2_reg[bit_index][pattern][COEF_PRODUCT_W-1]}},
             product_b2_reg[bit_index][pattern]};
      end
    end
  end

  // ideal level, stage 3
  always @(*) begin
    for (bit_index = 0; bit_index < BIT_LANES; bit_index = bit_index + 1) begin
      for (branch = 0; branch < BRANCHES; branch = branch + 1) begin
        error_next[bit_index][branch] =
            {predict_reg[bit_index][branch%PATTERNS][PREDICT_W-1],
             predict_reg[bit_index][branch%PATTERNS]} -
            {level_reg[branch][LEVEL_W-1], level_reg[branch]};
      end
    end
  end

  // rounded magnitude, stage 4
  always @(*) begin
    for (bit_index = 0; bit_index < BIT_LANES; bit_index = bit_index + 1) begin
      for (branch = 0; branch < BRANCHES; branch = branch + 1) begin
        error_word = error_reg[bit_index][branch];
        error_abs_rounded = (error_word ^ {ERROR_W{error_word[ERROR_W-1]}}) +
            {{(ERROR_W - ROUND_SHIFT) {1'b0}}, 1'b1, {(ROUND_SHIFT - 1) {1'b0}}} +
            {{(ERROR_W - 1) {1'b0}}, error_word[ERROR_W-1]};
        if (|error_abs_rounded[ERROR_W-1:ROUND_SHIFT+MAG_W]) begin
          mag_next[bit_index][branch] = {MAG_W{1'b1}};
        end else begin
          mag_next[bit_index][branch] = error_abs_rounded[ROUND_SHIFT+MAG_W-1:ROUND_SHIFT];
        end
      end
    end
  end

  // square, stage 5
  always @(*) begin
    for (bit_index = 0; bit_index < BIT_LANES; bit_index = bit_index + 1) begin
      for (branch = 0; branch < BRANCHES; branch = branch + 1) begin
        square_full = mag_reg[bit_index][branch] * mag_reg[bit_index][branch];
        square_rounded = square_full + {{(SQUARE_W - ROUND_SHIFT) {1'b0}}, 1'b1,
                                        {(ROUND_SHIFT - 1) {1'b0}}};
        square_next[bit_index][branch] = square_rounded[SQUARE_W-1:ROUND_SHIFT];
      end
    end
  end

  // channel and prior terms, stage 6
  always @(*) begin
    for (bit_index = 0; bit_index < BIT_LANES; bit_index = bit_index + 1) begin
      prior = prior_reg[STAGES-2][bit_index];
      for (branch = 0; branch < BRANCHES; branch = branch + 1) begin
        if (erased_reg[STAGES-2][bit_index]) begin
          channel = {SUM_W{1'b0}};
        end else begin
          channel = {2'b00, square_reg[bit_index][branch]} +
              {{(SUM_W - LOG_W) {1'b0}}, log_reg[branch%PATTERNS]};
        end

        // the prior goes to the hypothesis it argues against, doubled
        if (branch[0] & ~prior[PRIOR_W-1] & (prior != {PRIOR_W{1'b0}})) begin
          prior_term = {{(SUM_W - PRIOR_W - 1) {1'b0}}, prior, 1'b0};
        end else if (~branch[0] & prior[PRIOR_W-1]) begin
          prior_term = {{(SUM_W - PRIOR_W - 1) {1'b0}}, (~prior) + 1'b1, 1'b0};
        end else begin
          prior_term = {SUM_W{1'b0}};
        end

        total = channel + prior_term;
        if (total > {{(SUM_W - BRANCH_W) {1'b0}}, BRANCH_MAX}) begin
          branch_next[bit_index][branch] = BRANCH_MAX;
        end else begin
          branch_next[bit_index][branch] = total[BRANCH_W-1:0];
        end
      end
    end
  end

  // stage registers
  always @(posedge clk) begin
    for (bit_index = 0; bit_index < BIT_LANES; bit_index = bit_index + 1) begin
      for (pattern = 0; pattern < PATTERNS; pattern = pattern + 1) begin
        product_s_reg[bit_index][pattern] <= product_s_next[bit_index][pattern];
        product_b1_reg[bit_index][pattern] <= product_b1_next[bit_index][pattern];
        product_b2_reg[bit_index][pattern] <= product_b2_next[bit_index][pattern];
        predict_reg[bit_index][pattern] <= predict_next[bit_index][pattern];
      end
      for (branch = 0; branch < BRANCHES; branch = branch + 1) begin
        error_reg[bit_index][branch] <= error_next[bit_index][branch];
        mag_reg[bit_index][branch] <= mag_next[bit_index][branch];
        square_reg[bit_index][branch] <= square_next[bit_index][branch];
        branch_reg[bit_index][branch] <= branch_next[bit_index][branch];
      end
    end

    erased_reg[0]   <= erased_next;
    prior_reg[0][0] <= pair_prior[PRIOR_W-1:0];
    prior_reg[0][1] <= pair_prior[2*PRIOR_W-1:PRIOR_W];
    for (stage = 1; stage < STAGES - 1; stage = stage + 1) begin
      erased_reg[stage]   <= erased_reg[stage-1];
      prior_reg[stage][0] <= prior_reg[stage-1][0];
      prior_reg[stage][1] <= prior_reg[stage-1][1];
    end
  end

  // table copies follow the window's first pair down the pipeline
  always @(posedge clk) begin
    if (first_reg[0]) begin
      for (branch = 0; branch < BRANCHES; branch = branch + 1) begin
        level_reg[branch] <= table_set[LEVEL_LSB+branch*LEVEL_W+:LEVEL_W];
      end
    end
    if (first_reg[3]) begin
      for (pattern = 0; pattern < PATTERNS; pattern = pattern + 1) begin
        log_reg[pattern] <= table_set[pattern*PATTERN_W+SCALE_W+2*COEF_W+:LOG_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      first_reg <= {STAGES{1'b0}};
      known_reg <= {STAGES{1'b0}};
      state_reg <= {(STATE_W * STAGES) {1'b0}};
    end else begin
      first_reg <= {first_reg[STAGES-2:0], pair_first};
      known_reg <= {known_reg[STAGES-2:0], pair_known};
      state_reg <= {state_reg[STATE_W*(STAGES-1)-1:0], pair_state};
    end
  end

  assign branch_first = first_reg[STAGES-1];
  assign branch_known = known_reg[STAGES-1];
  assign branch_state = state_reg[STATE_W*STAGES-1:STATE_W*(STAGES-1)];

  genvar g;
  generate
    for (g = 0; g < BRANCHES; g = g + 1) begin : g_out
      assign branch_early[g*BRANCH_W+:BRANCH_W] = branch_reg[0][g];
      assign branch_late[g*BRANCH_W+:BRANCH_W]  = branch_reg[BIT_LANES-1][g];
    end
  endgenerate

endmodule
