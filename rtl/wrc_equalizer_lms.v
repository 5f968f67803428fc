module wrc_equalizer_lms (
    input wire clk,
    input wire rst_n,

    // commit at the sector start
    input wire         commit,
    input wire [191:0] commit_taps,
    input wire [ 15:0] commit_target,
    input wire [  2:0] commit_seq,
    input wire [  4:0] commit_tap_shift,
    input wire [  4:0] commit_target_shift,
    input wire         commit_adapt_taps,
    input wire         commit_adapt_target,

    // filter input line, in the cycle after the word was on tr_*
    input wire [159:0] s_line,

    // error signs, six cycles later
    input wire       s_valid,
    input wire [4:0] s_sign_nonzero,
    input wire [4:0] s_sign_negative,
    input wire [4:0] s_dec1,
    input wire [4:0] s_dec2,
    input wire [2:0] s_seq,
    input wire       s_eos,

    input wire cfg_freeze,

    // working codes
    output wire [191:0] taps,
    output wire [ 15:0] target,

    // write-back
    output wire         wb_valid,
    output wire [  2:0] wb_seq,
    output wire [191:0] wb_taps,
    output wire [  7:0] wb_g1,
    output wire [  7:0] wb_g2,

    output wire evt_adapt_limit
);

  `include "wrc_defs.vh"

  localparam LANES = WRC_TR_LANES;
  localparam TAPS = 16;
  localparam TAP_W = 12;
  localparam FRACTION = 12;
  localparam WORK_W = TAP_W + FRACTION;
  localparam TARGET_WORK_W = WRC_TARGET_W + FRACTION;
  localparam LINE_W = 20 * WRC_EQ_W;
  localparam LINE_DELAY = 6;
  localparam NEWEST = 15;
  localparam GRADIENT_W = 11;
  localparam TARGET_GRADIENT_W = 4;
  localparam DIFFERENCE_W = TARGET_GRADIENT_W + 1;
  localparam SHIFT_W = 5;
  localparam TARGET_SUM_W = WRC_TARGET_W + 1;
  localparam TAPS_W = TAPS * TAP_W;
  localparam HELD_FIRST = 7;
  localparam HELD_LAST = 9;
  localparam signed [TARGET_GRADIENT_W-1:0] ONE = 1;

  localparam signed [WORK_W+1:0] WORK_MAX = (1 <<< (WORK_W - 1)) - 1;
  localparam signed [WORK_W+1:0] WORK_MIN = -(1 <<< (WORK_W - 1));
  localparam signed [TARGET_WORK_W:0] TARGET_MAX = (1 <<< (TARGET_WORK_W - 1)) - 1;
  localparam signed [TARGET_WORK_W:0] TARGET_MIN = -(1 <<< (TARGET_WORK_W - 1));
  localparam signed [TAP_W:0] CODE_MAX = (1 <<< (TAP_W - 1)) - 1;
  localparam signed [TARGET_SUM_W:0] TARGET_CODE_MAX = (1 <<< (WRC_TARGET_W - 1)) - 1;
  localparam signed [TARGET_SUM_W:0] TARGET_CODE_MIN = -(1 <<< (WRC_TARGET_W - 1));

  // line delay to the error signs
  reg [LINE_W-1:0] line_delay_reg[0:LINE_DELAY-1];

  always @(posedge clk) begin : p_line_delay
    integer stage;

    line_delay_reg[0] <= s_line;
    for (stage = 1; stage < LINE_DELAY; stage = stage + 1) begin
      line_delay_reg[stage] <= line_delay_reg[stage-1];
    end
  end

  wire [LINE_W-1:0] line = line_delay_reg[LINE_DELAY-1];

  // gradient sums
  reg signed [       GRADIENT_W-1:0] gradient_next[0:TAPS-1];
  reg signed [TARGET_GRADIENT_W-1:0] g1_gradient_next;
  reg signed [TARGET_GRADIENT_W-1:0] g2_gradient_next;
  reg        [         WRC_EQ_W-1:0] sample;
  reg signed [       GRADIENT_W-1:0] sample_wide;

  always @* begin : p_gradient
    integer lane;
    integer tap;

    for (tap = 0; tap < TAPS; tap = tap + 1) begin
      gradient_next[tap] = {GRADIENT_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        sample = line[(NEWEST+lane-tap)*WRC_EQ_W+:WRC_EQ_W];
        sample_wide = $signed({{(GRADIENT_W - WRC_EQ_W) {sample[WRC_EQ_W-1]}}, sample});
        if (s_sign_nonzero[lane]) begin
          gradient_next[tap] = s_sign_negative[lane] ? gradient_next[tap] - sample_wide :
              gradient_next[tap] + sample_wide;
        end
      end
    end

    g1_gradient_next = {TARGET_GRADIENT_W{1'b0}};
    g2_gradient_next = {TARGET_GRADIENT_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (s_sign_nonzero[lane]) begin
        if (s_sign_negative[lane] ^ s_dec1[lane]) begin
          g1_gradient_next = g1_gradient_next + ONE;
        end else begin
          g1_gradient_next = g1_gradient_next - ONE;
        end
        if (s_sign_negative[lane] ^ s_dec2[lane]) begin
          g2_gradient_next = g2_gradient_next + ONE;
        end else begin
          g2_gradient_next = g2_gradient_next - ONE;
        end
      end
    end
  end

  reg                                gradient_valid_reg;
  reg        [         WRC_SEQ_W-1:0] gradient_seq_reg;
  reg                                gradient_eos_reg;
  reg signed [       GRADIENT_W-1:0] gradient_reg        [0:TAPS-1];
  reg signed [     DIFFERENCE_W-1:0] difference_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gradient_valid_reg <= 1'b0;
    end else begin
      gradient_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin : p_gradient_reg
    integer tap;

    if (s_valid) begin
      gradient_seq_reg <= s_seq;
      gradient_eos_reg <= s_eos;
      difference_reg   <= $signed({g1_gradient_next[TARGET_GRADIENT_W-1], g1_gradient_next}) -
          $signed({g2_gradient_next[TARGET_GRADIENT_W-1], g2_gradient_next});
      for (tap = 0; tap < TAPS; tap = tap + 1) begin
        gradient_reg[tap] <= gradient_next[tap];
      end
    end
  end

  // step scaling
  reg [  SHIFT_W-1:0] tap_shift_reg;
  reg [  SHIFT_W-1:0] target_shift_reg;
  reg                 adapt_taps_reg;
  reg                 adapt_target_reg;
  reg [WRC_SEQ_W-1:0] seq_reg;

  reg                               step_valid_reg;
  reg        [     WRC_SEQ_W-1:0] step_seq_reg;
  reg                               step_eos_reg;
  reg signed [        WORK_W-1:0] step_reg         [0:TAPS-1];
  reg signed [ TARGET_WORK_W-1:0] g1_step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_valid_reg <= 1'b0;
    end else begin
      step_valid_reg <= gradient_valid_reg;
    end
  end

  always @(posedge clk) begin : p_step
    integer tap;

    if (gradient_valid_reg) begin
      step_seq_reg <= gradient_seq_reg;
      step_eos_reg <= gradient_eos_reg;
      for (tap = 0; tap < TAPS; tap = tap + 1) begin
        step_reg[tap] <= $signed(
            {{(WORK_W - GRADIENT_W - FRACTION) {gradient_reg[tap][GRADIENT_W-1]}},
             gradient_reg[tap], {FRACTION{1'b0}}}
        ) >>> tap_shift_reg;
      end
      g1_step_reg <= $signed(
          {{(TARGET_WORK_W - DIFFERENCE_W - FRACTION) {difference_reg[DIFFERENCE_W-1]}},
           difference_reg, {FRACTION{1'b0}}}
      ) >>> ({1'b0, target_shift_reg} + 1'b1);
    end
  end

  // working set
  reg signed [       WORK_W-1:0] work_reg      [0:TAPS-1];
  reg signed [       WORK_W-1:0] work_next     [0:TAPS-1];
  reg signed [TARGET_WORK_W-1:0] g1_work_reg;
  reg signed [TARGET_WORK_W-1:0] g1_work_next;
  reg signed [ TARGET_SUM_W-1:0] target_sum_reg;
  reg signed [       WORK_W+1:0] tap_sum;
  reg signed [  TARGET_WORK_W:0] target_sum;
  reg                            limit_next;

  // leakage from the working set of the cycle before the update
  reg signed [WORK_W-1:0] leak_reg[0:TAPS-1];

  always @(posedge clk) begin : p_leak
    integer tap;

    for (tap = 0; tap < TAPS; tap = tap + 1) begin
      leak_reg[tap] <= work_reg[tap] >>> tap_shift_reg;
    end
  end

  wire apply = step_valid_reg && step_seq_reg == seq_reg && !cfg_freeze && !commit;
  wire record = step_valid_reg && step_eos_reg && step_seq_reg == seq_reg && !commit;

  always @* begin : p_update
    integer tap;

    limit_next = 1'b0;
    for (tap = 0; tap < TAPS; tap = tap + 1) begin
      work_next[tap] = work_reg[tap];
      tap_sum = $signed({{2{work_reg[tap][WORK_W-1]}}, work_reg[tap]}) -
          $signed({{2{step_reg[tap][WORK_W-1]}}, step_reg[tap]}) -
          $signed({{2{leak_reg[tap][WORK_W-1]}}, leak_reg[tap]});
      if (apply && adapt_taps_reg && (tap < HELD_FIRST || tap > HELD_LAST)) begin
        if (tap_sum > WORK_MAX) begin
          work_next[tap] = $signed(WORK_MAX[WORK_W-1:0]);
          limit_next = 1'b1;
        end else if (tap_sum < WORK_MIN) begin
          work_next[tap] = $signed(WORK_MIN[WORK_W-1:0]);
          limit_next = 1'b1;
        end else begin
          work_next[tap] = $signed(tap_sum[WORK_W-1:0]);
        end
      end
    end

    g1_work_next = g1_work_reg;
    target_sum   = {(TARGET_WORK_W + 1) {1'b0}};
    if (apply && adapt_target_reg) begin
      target_sum = $signed({g1_work_reg[TARGET_WORK_W-1], g1_work_reg}) +
          $signed({g1_step_reg[TARGET_WORK_W-1], g1_step_reg});
      if (target_sum > TARGET_MAX) begin
        g1_work_next = $signed(TARGET_MAX[TARGET_WORK_W-1:0]);
        limit_next   = 1'b1;
      end else if (target_sum < TARGET_MIN) begin
        g1_work_next = $signed(TARGET_MIN[TARGET_WORK_W-1:0]);
        limit_next   = 1'b1;
      end else begin
        g1_work_next = $signed(target_sum[TARGET_WORK_W-1:0]);
      end
    end
  end

  reg                  record_reg;
  reg                  target_applied_reg;
  reg                  wb_valid_reg;
  reg  [WRC_SEQ_W-1:0] wb_seq_reg;
  reg  [        191:0] wb_taps_reg;
  reg  [          7:0] wb_g1_reg;
  reg  [          7:0] wb_g2_reg;
  reg                  limit_reg;

  always @(posedge clk) begin : p_work
    integer tap;

    if (!rst_n) begin
      for (tap = 0; tap < TAPS; tap = tap + 1) begin
        work_reg[tap] <= {WORK_W{1'b0}};
      end
      g1_work_reg      <= {TARGET_WORK_W{1'b0}};
      target_sum_reg   <= {TARGET_SUM_W{1'b0}};
      seq_reg          <= {WRC_SEQ_W{1'b0}};
      tap_shift_reg    <= {SHIFT_W{1'b0}};
      target_shift_reg <= {SHIFT_W{1'b0}};
      adapt_taps_reg   <= 1'b0;
      adapt_target_reg <= 1'b0;
      record_reg       <= 1'b0;
      target_applied_reg <= 1'b0;
      wb_valid_reg     <= 1'b0;
      limit_reg        <= 1'b0;
    end else begin
      record_reg   <= record;
      target_applied_reg <= apply && adapt_target_reg;
      wb_valid_reg <= record_reg;
      limit_reg    <= limit_next;
      if (commit) begin
        for (tap = 0; tap < TAPS; tap = tap + 1) begin
          work_reg[tap] <= $signed({commit_taps[tap*TAP_W+:TAP_W], {FRACTION{1'b0}}});
        end
        g1_work_reg      <= $signed({commit_target[0+:WRC_TARGET_W], {FRACTION{1'b0}}});
        target_sum_reg   <= $signed({commit_target[WRC_TARGET_W-1], commit_target[0+:WRC_TARGET_W]}) +
            $signed({commit_target[2*WRC_TARGET_W-1], commit_target[WRC_TARGET_W+:WRC_TARGET_W]});
        seq_reg          <= commit_seq;
        tap_shift_reg    <= commit_tap_shift;
        target_shift_reg <= commit_target_shift;
        adapt_taps_reg   <= commit_adapt_taps;
        adapt_target_reg <= commit_adapt_target;
      end else begin
        for (tap = 0; tap < TAPS; tap = tap + 1) begin
          work_reg[tap] <= work_next[tap];
        end
        g1_work_reg <= g1_work_next;
      end
    end
  end

  // record, rounded to the nearest code
  reg signed [        TAP_W:0] rounded_tap;
  reg signed [ TARGET_SUM_W:0] rounded_g1;
  reg signed [ TARGET_SUM_W:0] rounded_g2;
  reg        [       TAPS_W-1:0] record_taps;
  reg        [WRC_TARGET_W-1:0] record_g1;
  reg        [WRC_TARGET_W-1:0] record_g2;

  always @* begin : p_round
    integer tap;

    for (tap = 0; tap < TAPS; tap = tap + 1) begin
      rounded_tap = $signed({work_reg[tap][WORK_W-1], work_reg[tap][WORK_W-1:FRACTION]}) +
          $signed({{TAP_W{1'b0}}, work_reg[tap][FRACTION-1]});
      record_taps[tap*TAP_W+:TAP_W] = (rounded_tap > CODE_MAX) ? CODE_MAX[TAP_W-1:0] :
          rounded_tap[TAP_W-1:0];
    end

    rounded_g1 = $signed({{2{g1_work_reg[TARGET_WORK_W-1]}}, g1_work_reg[TARGET_WORK_W-1:FRACTION]}) +
        $signed({{(WRC_TARGET_W + 1) {1'b0}}, g1_work_reg[FRACTION-1]});
    record_g1 = (rounded_g1 > TARGET_CODE_MAX) ? TARGET_CODE_MAX[WRC_TARGET_W-1:0] :
        rounded_g1[WRC_TARGET_W-1:0];
    rounded_g2 = $signed({target_sum_reg[TARGET_SUM_W-1], target_sum_reg}) -
        $signed({{2{record_g1[WRC_TARGET_W-1]}}, record_g1});
    if (rounded_g2 > TARGET_CODE_MAX) begin
      record_g2 = TARGET_CODE_MAX[WRC_TARGET_W-1:0];
    end else if (rounded_g2 < TARGET_CODE_MIN) begin
      record_g2 = TARGET_CODE_MIN[WRC_TARGET_W-1:0];
    end else begin
      record_g2 = rounded_g2[WRC_TARGET_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (record) begin
      wb_seq_reg <= step_seq_reg;
    end
    if (record_reg) begin
      wb_taps_reg <= record_taps;
      wb_g1_reg   <= record_g1;
      wb_g2_reg   <= record_g2;
    end
  end

  // working codes, g2 from the committed sum
  reg signed [TARGET_SUM_W:0] g2_difference;
  reg        [WRC_TARGET_W-1:0] g2_code;
  reg                           g2_clamped;

  always @* begin
    g2_difference = $signed({target_sum_reg[TARGET_SUM_W-1], target_sum_reg}) -
        $signed({{2{g1_work_reg[TARGET_WORK_W-1]}}, g1_work_reg[TARGET_WORK_W-1:FRACTION]});
    g2_clamped = 1'b1;
    if (g2_difference > TARGET_CODE_MAX) begin
      g2_code = TARGET_CODE_MAX[WRC_TARGET_W-1:0];
    end else if (g2_difference < TARGET_CODE_MIN) begin
      g2_code = TARGET_CODE_MIN[WRC_TARGET_W-1:0];
    end else begin
      g2_code    = g2_difference[WRC_TARGET_W-1:0];
      g2_clamped = 1'b0;
    end
  end

  genvar code;
  generate
    for (code = 0; code < TAPS; code = code + 1) begin : g_code
      assign taps[code*TAP_W+:TAP_W] = work_reg[code][WORK_W-1:FRACTION];
    end
  endgenerate

  assign target          = {g2_code, g1_work_reg[TARGET_WORK_W-1:FRACTION]};
  assign wb_valid        = wb_valid_reg;
  assign wb_seq          = wb_seq_reg;
  assign wb_taps         = wb_taps_reg;
  assign wb_g1           = wb_g1_reg;
  assign wb_g2           = wb_g2_reg;
  // the g2 clamp of an update shows in the cycle after it, from the registered g1
  assign evt_adapt_limit = limit_reg || (target_applied_reg && g2_clamped);

endmodule
