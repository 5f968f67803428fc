module wrc_timing_dd (
    input wire clk,
    input wire rst_n,
    input wire step,

    // equalizer output
    input wire        eq_valid,
    input wire [31:0] eq_data,
    input wire [ 3:0] eq_dec,
    input wire [21:0] eq_sb,
    // only the target bits of the descriptor are used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [35:0] eq_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire [2:0] sector_seq,

    // error sum since the last step
    output wire signed [23:0] error_sum
);

  `include "wrc_defs.vh"

  localparam LANES = 4;
  localparam SAMPLE_W = 8;
  localparam LEVEL_W = 10;
  localparam DECISION_W = 2;
  localparam TERM_W = SAMPLE_W + LEVEL_W + 1;
  localparam D_W = TERM_W + 2;
  localparam SUM_W = 24;
  localparam [SAMPLE_W-1:0] ERASED = 8'h80;
  localparam signed [LEVEL_W-1:0] UNIT_LEVEL = 10'sd64;
  localparam signed [SUM_W:0] SUM_MAX = (1 <<< (SUM_W - 1)) - 1;
  localparam signed [SUM_W:0] SUM_MIN = -(1 <<< (SUM_W - 1));

  integer lane;

  // target of the latest sos word
  reg signed [WRC_TARGET_W-1:0] g1_reg;
  reg signed [WRC_TARGET_W-1:0] g2_reg;
  wire eq_sos = eq_valid && eq_sb[WRC_SB_SOS];
  wire signed [WRC_TARGET_W-1:0] g1 = eq_sos ? $signed(
      eq_desc[WRC_DESC_G1_LSB+:WRC_TARGET_W]
  ) : g1_reg;
  wire signed [WRC_TARGET_W-1:0] g2 = eq_sos ? $signed(
      eq_desc[WRC_DESC_G2_LSB+:WRC_TARGET_W]
  ) : g2_reg;

  // lane 3 of the previous word
  reg signed [SAMPLE_W-1:0] last_sample_reg;
  reg signed [LEVEL_W-1:0] last_level_reg;
  reg signed [DECISION_W-1:0] last_a1_reg;
  reg signed [DECISION_W-1:0] last_a2_reg;

  // decisions a[-2] to a[3], levels and samples of lanes -1 to 3
  reg signed [DECISION_W-1:0] decision[0:LANES+1];
  reg signed [LEVEL_W-1:0] level[0:LANES];
  reg signed [SAMPLE_W-1:0] sample[0:LANES];

  function signed [LEVEL_W-1:0] times_decision;
    input signed [WRC_TARGET_W-1:0] gain;
    input signed [DECISION_W-1:0] decision_value;
    begin
      if (decision_value == 2'sd1)
        times_decision = $signed({{(LEVEL_W - WRC_TARGET_W) {gain[WRC_TARGET_W-1]}}, gain});
      else if (decision_value == -2'sd1)
        times_decision = -$signed({{(LEVEL_W - WRC_TARGET_W) {gain[WRC_TARGET_W-1]}}, gain});
      else times_decision = {LEVEL_W{1'b0}};
    end
  endfunction

  always @(*) begin
    decision[0] = last_a2_reg;
    decision[1] = last_a1_reg;
    level[0] = last_level_reg;
    sample[0] = last_sample_reg;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      decision[lane+2] = eq_dec[lane] ? 2'sd1 : -2'sd1;
      sample[lane+1]   = $signed(eq_data[SAMPLE_W*lane+:SAMPLE_W]);
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      level[lane+1] = (eq_dec[lane] ? UNIT_LEVEL : -UNIT_LEVEL) +
          times_decision(g1, decision[lane+1]) + times_decision(g2, decision[lane]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      g1_reg          <= {WRC_TARGET_W{1'b0}};
      g2_reg          <= {WRC_TARGET_W{1'b0}};
      last_sample_reg <= {SAMPLE_W{1'b0}};
      last_level_reg  <= {LEVEL_W{1'b0}};
      last_a1_reg     <= {DECISION_W{1'b0}};
      last_a2_reg     <= {DECISION_W{1'b0}};
    end else if (eq_valid) begin
      g1_reg          <= g1;
      g2_reg          <= g2;
      last_sample_reg <= sample[LANES];
      last_level_reg  <= level[LANES];
      last_a1_reg     <= decision[LANES+1];
      last_a2_reg     <= decision[LANES];
    end
  end

  // e1: samples and levels
  reg                          e1_valid_reg;
  reg [         WRC_SEQ_W-1:0] e1_seq_reg;
  reg [(LANES+1)*SAMPLE_W-1:0] e1_sample_reg;
  reg [ (LANES+1)*LEVEL_W-1:0] e1_level_reg;
  reg [             LANES-1:0] e1_use_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e1_valid_reg  <= 1'b0;
      e1_seq_reg    <= {WRC_SEQ_W{1'b0}};
      e1_sample_reg <= {((LANES + 1) * SAMPLE_W) {1'b0}};
      e1_level_reg  <= {((LANES + 1) * LEVEL_W) {1'b0}};
      e1_use_reg    <= {LANES{1'b0}};
    end else begin
      e1_valid_reg <= eq_valid;
      e1_seq_reg   <= eq_sb[WRC_SB_SEQ_LSB+:WRC_SEQ_W];
      for (lane = 0; lane <= LANES; lane = lane + 1) begin
        e1_sample_reg[SAMPLE_W*lane+:SAMPLE_W] <= $unsigned(sample[lane]);
        e1_level_reg[LEVEL_W*lane+:LEVEL_W]    <= $unsigned(level[lane]);
      end
      for (lane = 0; lane < LANES; lane = lane + 1)
      e1_use_reg[lane] <= ($unsigned(
          sample[lane]
      ) != ERASED) && ($unsigned(
          sample[lane+1]
      ) != ERASED);
    end
  end

  // e2: terms
  reg                           e2_valid_reg;
  reg        [   WRC_SEQ_W-1:0] e2_seq_reg;
  reg        [LANES*TERM_W-1:0] e2_term_reg;

  reg signed [      TERM_W-1:0] y_now;
  reg signed [      TERM_W-1:0] y_before;
  reg signed [      TERM_W-1:0] level_now;
  reg signed [      TERM_W-1:0] level_before;
  reg        [LANES*TERM_W-1:0] terms;
  reg signed [      TERM_W-1:0] term;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      y_now = $signed(
          {
            {(TERM_W - SAMPLE_W) {e1_sample_reg[SAMPLE_W*(lane+2)-1]}},
            e1_sample_reg[SAMPLE_W*(lane+1)+:SAMPLE_W]
          }
      );
      y_before = $signed(
          {
            {(TERM_W - SAMPLE_W) {e1_sample_reg[SAMPLE_W*(lane+1)-1]}},
            e1_sample_reg[SAMPLE_W*lane+:SAMPLE_W]
          }
      );
      level_now = $signed(
          {
            {(TERM_W - LEVEL_W) {e1_level_reg[LEVEL_W*(lane+2)-1]}},
            e1_level_reg[LEVEL_W*(lane+1)+:LEVEL_W]
          }
      );
      level_before = $signed(
          {
            {(TERM_W - LEVEL_W) {e1_level_reg[LEVEL_W*(lane+1)-1]}},
            e1_level_reg[LEVEL_W*lane+:LEVEL_W]
          }
      );
      term = y_now * level_before - y_before * level_now;
      terms[TERM_W*lane+:TERM_W] = e1_use_reg[lane] ? $unsigned(term) : {TERM_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      e2_valid_reg <= 1'b0;
      e2_seq_reg   <= {WRC_SEQ_W{1'b0}};
      e2_term_reg  <= {(LANES * TERM_W) {1'b0}};
    end else begin
      e2_valid_reg <= e1_valid_reg;
      e2_seq_reg   <= e1_seq_reg;
      e2_term_reg  <= terms;
    end
  end

  // e3: word error
  reg e3_valid_reg;
  reg [WRC_SEQ_W-1:0] e3_seq_reg;
  reg signed [D_W-1:0] e3_error_reg;

  wire signed [D_W-1:0] term0 = $signed(
      {{(D_W - TERM_W) {e2_term_reg[TERM_W*1-1]}}, e2_term_reg[TERM_W*0+:TERM_W]}
  );
  wire signed [D_W-1:0] term1 = $signed(
      {{(D_W - TERM_W) {e2_term_reg[TERM_W*2-1]}}, e2_term_reg[TERM_W*1+:TERM_W]}
  );
  wire signed [D_W-1:0] term2 = $signed(
      {{(D_W - TERM_W) {e2_term_reg[TERM_W*3-1]}}, e2_term_reg[TERM_W*2+:TERM_W]}
  );
  wire signed [D_W-1:0] term3 = $signed(
      {{(D_W - TERM_W) {e2_term_reg[TERM_W*4-1]}}, e2_term_reg[TERM_W*3+:TERM_W]}
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      e3_valid_reg <= 1'b0;
      e3_seq_reg   <= {WRC_SEQ_W{1'b0}};
      e3_error_reg <= {D_W{1'b0}};
    end else begin
      e3_valid_reg <= e2_valid_reg;
      e3_seq_reg   <= e2_seq_reg;
      e3_error_reg <= term0 + term1 + term2 + term3;
    end
  end

  // accumulator, taken and restarted by every step
  reg signed [SUM_W-1:0] sum_reg;
  wire use_error = e3_valid_reg && (e3_seq_reg == sector_seq);
  localparam signed [SUM_W:0] SUM_ZERO = 0;
  wire signed [SUM_W:0] sum_kept = step ? SUM_ZERO : $signed({sum_reg[SUM_W-1], sum_reg});
  wire signed [SUM_W:0] sum_added = use_error ? $signed(
      {{(SUM_W + 1 - D_W) {e3_error_reg[D_W-1]}}, e3_error_reg}
  ) : SUM_ZERO;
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

  assign error_sum = sum_reg;

endmodule
