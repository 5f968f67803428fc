module wrc_noise_stats_bits #(
    parameter ENTRY_W = 5
) (
    input wire clk,
    input wire rst_n,

    // beat, registered by the caller (N1)
    input wire               in_valid,
    input wire               in_first,
    input wire               in_last,
    input wire               in_block_first,
    input wire               in_block_end,
    input wire               in_block_low,
    input wire               in_block_zero,
    input wire               in_parity,
    input wire [ENTRY_W-1:0] in_entry,
    input wire [        3:0] in_dec,
    input wire [        3:0] in_keep,
    input wire [       31:0] in_samples,

    // committed values, valid with in_first
    input wire [ 7:0] desc_g1,
    input wire [ 7:0] desc_g2,
    input wire [ 3:0] desc_state,
    input wire [15:0] desc_history,
    input wire [79:0] desc_p1,
    input wire [79:0] desc_p2,
    input wire [55:0] desc_var,

    // state after the block two blocks back, by block parity
    input wire [159:0] slot_p1,
    input wire [159:0] slot_p2,
    input wire [383:0] slot_v,

    // block record (U1)
    output reg               blk_valid,
    output reg               blk_zero,
    output reg               blk_parity,
    output reg               blk_last,
    output reg [ENTRY_W-1:0] blk_entry,
    output reg [      271:0] blk_d,
    output reg [       63:0] blk_s1,
    output reg [       63:0] blk_s2,
    output reg [       35:0] sec_se,
    output reg [       35:0] sec_si,
    output reg [       16:0] sec_bits,

    // committed values of the sector in the beat path
    output wire [ 79:0] ctx_p1,
    output wire [ 79:0] ctx_p2,
    output wire [191:0] ctx_v
);

  localparam LANES = 4;
  localparam PATTERNS = 8;
  localparam SAMPLE_W = 8;
  localparam LEVEL_W = 10;
  localparam ERROR_W = 11;
  localparam CODE_W = 10;
  localparam VAR_CODE_W = 7;
  localparam PRODUCT_W = 21;
  localparam WHITE_W = 22;
  localparam ROUNDED_W = 11;
  localparam SQUARE_W = 20;
  localparam V_W = 24;
  localparam TERM_W = 28;
  localparam TERM_SUM_W = 30;
  localparam D_W = 34;
  localparam SIGN_SUM_W = 8;
  localparam SUM_W = 36;
  localparam BITS_W = 17;

  localparam signed [13:0] ROUNDED_MAX = 1023;
  localparam signed [13:0] ROUNDED_MIN = -1023;
  localparam [SAMPLE_W-1:0] ERASED = 8'h80;
  localparam [31:0] CODE_STRIDE = CODE_W;
  localparam [31:0] V_STRIDE = V_W;

  integer lane;
  integer pattern;

  // pipeline flags
  reg [8:2] valid_reg;
  reg [8:2] first_reg;
  reg [8:2] last_reg;
  reg [8:2] block_first_reg;
  reg [8:2] block_end_reg;
  reg [8:2] block_low_reg;
  reg [8:2] block_zero_reg;
  reg [8:2] parity_reg;
  reg [ENTRY_W-1:0] entry_reg[2:8];

  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 2; stage <= 8; stage = stage + 1) begin
        valid_reg[stage] <= 1'b0;
        first_reg[stage] <= 1'b0;
        last_reg[stage] <= 1'b0;
        block_first_reg[stage] <= 1'b0;
        block_end_reg[stage] <= 1'b0;
        block_low_reg[stage] <= 1'b0;
        block_zero_reg[stage] <= 1'b0;
        parity_reg[stage] <= 1'b0;
        entry_reg[stage] <= {ENTRY_W{1'b0}};
      end
    end else begin
      valid_reg[2] <= in_valid;
      first_reg[2] <= in_first;
      last_reg[2] <= in_last;
      block_first_reg[2] <= in_block_first;
      block_end_reg[2] <= in_block_end;
      block_low_reg[2] <= in_block_low;
      block_zero_reg[2] <= in_block_zero;
      parity_reg[2] <= in_parity;
      entry_reg[2] <= in_entry;
      for (stage = 3; stage <= 8; stage = stage + 1) begin
        valid_reg[stage] <= valid_reg[stage-1];
        first_reg[stage] <= first_reg[stage-1];
        last_reg[stage] <= last_reg[stage-1];
        block_first_reg[stage] <= block_first_reg[stage-1];
        block_end_reg[stage] <= block_end_reg[stage-1];
        block_low_reg[stage] <= block_low_reg[stage-1];
        block_zero_reg[stage] <= block_zero_reg[stage-1];
        parity_reg[stage] <= parity_reg[stage-1];
        entry_reg[stage] <= entry_reg[stage-1];
      end
    end
  end

  // sector context, loaded with the first beat
  reg [7:0] ctx_g1_reg;
  reg [7:0] ctx_g2_reg;
  reg [CODE_W*PATTERNS-1:0] ctx_p1_reg;
  reg [CODE_W*PATTERNS-1:0] ctx_p2_reg;
  reg [V_W*PATTERNS-1:0] ctx_v_reg;
  reg [V_W*PATTERNS-1:0] commit_v;

  // committed variance in 2^-8 squared samples
  function [V_W-1:0] variance_of_code;
    input [VAR_CODE_W-1:0] code;
    reg [V_W-1:0] mantissa;
    begin
      case (code[2:0])
        3'd0: mantissa = 24'd256;
        3'd1: mantissa = 24'd279;
        3'd2: mantissa = 24'd304;
        3'd3: mantissa = 24'd332;
        3'd4: mantissa = 24'd362;
        3'd5: mantissa = 24'd395;
        3'd6: mantissa = 24'd431;
        default: mantissa = 24'd470;
      endcase
      variance_of_code = mantissa << code[VAR_CODE_W-1:3];
    end
  endfunction

  always @(*) begin
    for (pattern = 0; pattern < PATTERNS; pattern = pattern + 1) begin
      commit_v[pattern*V_W+:V_W] = variance_of_code(desc_var[pattern*VAR_CODE_W+:VAR_CODE_W]);
    end
  end

  always @(posedge clk) begin
    if (in_valid && in_first) begin
      ctx_g1_reg <= desc_g1;
      ctx_g2_reg <= desc_g2;
      ctx_p1_reg <= desc_p1;
      ctx_p2_reg <= desc_p2;
      ctx_v_reg  <= commit_v;
    end
  end

  assign ctx_p1 = ctx_p1_reg;
  assign ctx_p2 = ctx_p2_reg;
  assign ctx_v  = ctx_v_reg;

  // error of each sample (N1), positions 2 and 3 are the two bits before the beat
  reg [SAMPLE_W-1:0] previous_y2_reg;
  reg [SAMPLE_W-1:0] previous_y3_reg;
  reg [3:0] previous_dec_reg;

  reg [7:0] bit_window;
  reg [SAMPLE_W*8-1:0] sample_window;
  reg [7:0] g1_use;
  reg [7:0] g2_use;
  reg signed [LEVEL_W-1:0] level[2:7];
  reg signed [ERROR_W-1:0] error[2:7];
  reg erased[2:7];
  integer position;

  always @(*) begin
    g1_use = in_first ? desc_g1 : ctx_g1_reg;
    g2_use = in_first ? desc_g2 : ctx_g2_reg;
    bit_window[7:4] = in_dec;
    sample_window[SAMPLE_W*8-1:SAMPLE_W*4] = in_samples;
    if (in_first) begin
      bit_window[3:0] = {desc_state[0], desc_state[1], desc_state[2], desc_state[3]};
      sample_window[SAMPLE_W*4-1:0] = {desc_history, 16'd0};
    end else begin
      bit_window[3:0] = previous_dec_reg;
      sample_window[SAMPLE_W*4-1:0] = {previous_y3_reg, previous_y2_reg, 16'd0};
    end
    for (position = 2; position < 8; position = position + 1) begin
      level[position] = (bit_window[position] ? 10'sd64 : -10'sd64) +
          (bit_window[position-1] ? $signed({{2{g1_use[7]}}, g1_use}) : -$signed(
          {{2{g1_use[7]}}, g1_use})) + (bit_window[position-2] ? $signed({{2{g2_use[7]}}, g2_use}) :
                                        -$signed({{2{g2_use[7]}}, g2_use}));
      error[position] = $signed({
        sample_window[position*SAMPLE_W+SAMPLE_W-1],
        sample_window[position*SAMPLE_W+SAMPLE_W-1],
        sample_window[position*SAMPLE_W+:SAMPLE_W],
        1'b0
      }) - $signed({level[position][LEVEL_W-1], level[position]});
      erased[position] = (sample_window[position*SAMPLE_W+:SAMPLE_W] == ERASED);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      previous_dec_reg <= 4'd0;
    end else if (in_valid) begin
      previous_dec_reg <= in_dec;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      previous_y2_reg <= in_samples[2*SAMPLE_W+:SAMPLE_W];
      previous_y3_reg <= in_samples[3*SAMPLE_W+:SAMPLE_W];
    end
  end

  reg [ERROR_W*LANES-1:0] e0_reg;
  reg [ERROR_W*LANES-1:0] e1_reg;
  reg [ERROR_W*LANES-1:0] e2_reg;
  reg [LEVEL_W*LANES-1:0] level_reg;
  reg [LANES-1:0] used_reg[2:6];
  reg [3*LANES-1:0] pattern_reg[2:6];

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      e0_reg[lane*ERROR_W+:ERROR_W] <= $unsigned(error[lane+4]);
      e1_reg[lane*ERROR_W+:ERROR_W] <= $unsigned(error[lane+3]);
      e2_reg[lane*ERROR_W+:ERROR_W] <= $unsigned(error[lane+2]);
      level_reg[lane*LEVEL_W+:LEVEL_W] <= $unsigned(level[lane+4]);
      used_reg[2][lane] <= in_keep[lane] && !erased[lane+4] && !erased[lane+3] && !erased[lane+2];
      pattern_reg[2][lane*3+:3] <= {bit_window[lane+2], bit_window[lane+3], bit_window[lane+4]};
    end
  end

  // predictor products (N2)
  reg [CODE_W-1:0] code1;
  reg [CODE_W-1:0] code2;
  reg [2:0] lane_pattern;
  reg [PRODUCT_W*LANES-1:0] product1_reg;
  reg [PRODUCT_W*LANES-1:0] product2_reg;
  reg [ERROR_W*LANES-1:0] n2_e0_reg;
  reg [LEVEL_W*LANES-1:0] n2_level_reg;
  reg [2*LANES-1:0] sign1_reg;
  reg [2*LANES-1:0] sign2_reg;

  function [1:0] sign_of;
    input [ERROR_W-1:0] value;
    begin
      sign_of = (value == {ERROR_W{1'b0}}) ? 2'b00 : (value[ERROR_W-1] ? 2'b11 : 2'b01);
    end
  endfunction

  reg [PRODUCT_W*LANES-1:0] product1_next;
  reg [PRODUCT_W*LANES-1:0] product2_next;
  reg [2*LANES-1:0] sign1_next;
  reg [2*LANES-1:0] sign2_next;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_pattern = pattern_reg[2][lane*3+:3];
      if (block_low_reg[2]) begin
        code1 = ctx_p1_reg[{29'd0, lane_pattern}*CODE_STRIDE+:CODE_W];
        code2 = ctx_p2_reg[{29'd0, lane_pattern}*CODE_STRIDE+:CODE_W];
      end else begin
        code1 = slot_p1[{28'd0, parity_reg[2], lane_pattern}*CODE_STRIDE+:CODE_W];
        code2 = slot_p2[{28'd0, parity_reg[2], lane_pattern}*CODE_STRIDE+:CODE_W];
      end
      product1_next[lane*PRODUCT_W+:PRODUCT_W] = $unsigned(
          $signed(
              {{(PRODUCT_W - CODE_W) {code1[CODE_W-1]}}, code1}
          ) * $signed(
              {{(PRODUCT_W - ERROR_W) {e1_reg[lane*ERROR_W+ERROR_W-1]}},
                             e1_reg[lane*ERROR_W+:ERROR_W]}
          )
      );
      product2_next[lane*PRODUCT_W+:PRODUCT_W] = $unsigned(
          $signed(
              {{(PRODUCT_W - CODE_W) {code2[CODE_W-1]}}, code2}
          ) * $signed(
              {{(PRODUCT_W - ERROR_W) {e2_reg[lane*ERROR_W+ERROR_W-1]}},
                             e2_reg[lane*ERROR_W+:ERROR_W]}
          )
      );
      sign1_next[lane*2+:2] = sign_of(e1_reg[lane*ERROR_W+:ERROR_W]);
      sign2_next[lane*2+:2] = sign_of(e2_reg[lane*ERROR_W+:ERROR_W]);
    end
  end

  always @(posedge clk) begin
    product1_reg <= product1_next;
    product2_reg <= product2_next;
    sign1_reg <= sign1_next;
    sign2_reg <= sign2_next;
    n2_e0_reg <= e0_reg;
    n2_level_reg <= level_reg;
    used_reg[3] <= used_reg[2];
    pattern_reg[3] <= pattern_reg[2];
  end

  // whitened error (N3)
  reg [WHITE_W*LANES-1:0] white_reg;
  reg [ERROR_W*LANES-1:0] n3_e0_reg;
  reg [LEVEL_W*LANES-1:0] n3_level_reg;
  reg [2*LANES-1:0] n3_sign1_reg;
  reg [2*LANES-1:0] n3_sign2_reg;

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      white_reg[lane*WHITE_W+:WHITE_W] <= $unsigned(
          $signed(
              {{3{n2_e0_reg[lane*ERROR_W+ERROR_W-1]}}, n2_e0_reg[lane*ERROR_W+:ERROR_W], 8'd0}
          ) - $signed(
              {product1_reg[lane*PRODUCT_W+PRODUCT_W-1], product1_reg[lane*PRODUCT_W+:PRODUCT_W]}
          ) - $signed(
              {product2_reg[lane*PRODUCT_W+PRODUCT_W-1], product2_reg[lane*PRODUCT_W+:PRODUCT_W]}
          )
      );
    end
    n3_e0_reg <= n2_e0_reg;
    n3_level_reg <= n2_level_reg;
    n3_sign1_reg <= sign1_reg;
    n3_sign2_reg <= sign2_reg;
    used_reg[4] <= used_reg[3];
    pattern_reg[4] <= pattern_reg[3];
  end

  // rounding, signs and squares of the error and level (N4)
  reg signed [WHITE_W-1:0] white_lane;
  // the rounded value is limited below the width of the shift
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [WHITE_W-1:0] white_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [WHITE_W-9:0] white_shifted;
  reg signed [1:0] white_sign;
  reg [ROUNDED_W*LANES-1:0] rounded_reg;
  reg [2*LANES-1:0] agree1_reg;
  reg [2*LANES-1:0] agree2_reg;
  reg [20*LANES-1:0] error_square_reg;
  reg [20*LANES-1:0] level_square_reg;

  function [1:0] sign_product;
    input [1:0] first;
    input [1:0] second;
    begin
      if (first == 2'b00 || second == 2'b00) sign_product = 2'b00;
      else if (first == second) sign_product = 2'b01;
      else sign_product = 2'b11;
    end
  endfunction

  reg [ROUNDED_W*LANES-1:0] rounded_next;
  reg [19:0] error_wide;
  reg [19:0] level_wide;
  reg [2*LANES-1:0] agree1_next;
  reg [2*LANES-1:0] agree2_next;
  reg [20*LANES-1:0] error_square_next;
  reg [20*LANES-1:0] level_square_next;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      white_lane = $signed(white_reg[lane*WHITE_W+:WHITE_W]);
      white_full = (white_lane + 22'sd128) >>> 8;
      white_shifted = $signed(white_full[WHITE_W-9:0]);
      if (white_shifted > ROUNDED_MAX) begin
        rounded_next[lane*ROUNDED_W+:ROUNDED_W] = ROUNDED_MAX[ROUNDED_W-1:0];
      end else if (white_shifted < ROUNDED_MIN) begin
        rounded_next[lane*ROUNDED_W+:ROUNDED_W] = ROUNDED_MIN[ROUNDED_W-1:0];
      end else begin
        rounded_next[lane*ROUNDED_W+:ROUNDED_W] = white_shifted[ROUNDED_W-1:0];
      end
      white_sign = (white_lane == 0) ? 2'sb00 : (white_lane < 0 ? 2'sb11 : 2'sb01);
      agree1_next[lane*2+:2] = sign_product($unsigned(white_sign), n3_sign1_reg[lane*2+:2]);
      agree2_next[lane*2+:2] = sign_product($unsigned(white_sign), n3_sign2_reg[lane*2+:2]);
      error_wide = {{9{n3_e0_reg[lane*ERROR_W+ERROR_W-1]}}, n3_e0_reg[lane*ERROR_W+:ERROR_W]};
      level_wide = {
        {10{n3_level_reg[lane*LEVEL_W+LEVEL_W-1]}}, n3_level_reg[lane*LEVEL_W+:LEVEL_W]
      };
      error_square_next[lane*20+:20] = $unsigned($signed(error_wide) * $signed(error_wide));
      level_square_next[lane*20+:20] = $unsigned($signed(level_wide) * $signed(level_wide));
    end
  end

  always @(posedge clk) begin
    rounded_reg <= rounded_next;
    agree1_reg <= agree1_next;
    agree2_reg <= agree2_next;
    error_square_reg <= error_square_next;
    level_square_reg <= level_square_next;
    used_reg[5] <= used_reg[4];
    pattern_reg[5] <= pattern_reg[4];
  end

  // squares of the whitened error and per-beat sums (N5)
  reg [SQUARE_W*LANES-1:0] white_square_reg;
  reg [SIGN_SUM_W*PATTERNS-1:0] beat_s1_reg;
  reg [SIGN_SUM_W*PATTERNS-1:0] beat_s2_reg;
  reg [22:0] beat_se_reg;
  reg [22:0] beat_si_reg;
  reg [2:0] beat_bits_reg;
  reg [SIGN_SUM_W-1:0] s1_sum;
  reg [SIGN_SUM_W-1:0] s2_sum;
  reg [22:0] se_sum;
  reg [22:0] si_sum;
  reg [2:0] bits_sum;

  reg [SQUARE_W*LANES-1:0] white_square_next;
  reg [SQUARE_W-1:0] rounded_wide;
  reg [SIGN_SUM_W*PATTERNS-1:0] beat_s1_next;
  reg [SIGN_SUM_W*PATTERNS-1:0] beat_s2_next;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      rounded_wide = {
        {(SQUARE_W - ROUNDED_W) {rounded_reg[lane*ROUNDED_W+ROUNDED_W-1]}},
        rounded_reg[lane*ROUNDED_W+:ROUNDED_W]
      };
      white_square_next[lane*SQUARE_W+:SQUARE_W] =
          $unsigned($signed(rounded_wide) * $signed(rounded_wide));
    end
    for (pattern = 0; pattern < PATTERNS; pattern = pattern + 1) begin
      s1_sum = {SIGN_SUM_W{1'b0}};
      s2_sum = {SIGN_SUM_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (used_reg[5][lane] && pattern_reg[5][lane*3+:3] == pattern[2:0]) begin
          s1_sum = s1_sum + {{(SIGN_SUM_W - 2) {agree1_reg[lane*2+1]}}, agree1_reg[lane*2+:2]};
          s2_sum = s2_sum + {{(SIGN_SUM_W - 2) {agree2_reg[lane*2+1]}}, agree2_reg[lane*2+:2]};
        end
      end
      beat_s1_next[pattern*SIGN_SUM_W+:SIGN_SUM_W] = s1_sum;
      beat_s2_next[pattern*SIGN_SUM_W+:SIGN_SUM_W] = s2_sum;
    end
    se_sum   = 23'd0;
    si_sum   = 23'd0;
    bits_sum = 3'd0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (used_reg[5][lane]) begin
        se_sum   = se_sum + {3'd0, error_square_reg[lane*20+:20]};
        si_sum   = si_sum + {3'd0, level_square_reg[lane*20+:20]};
        bits_sum = bits_sum + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    white_square_reg <= white_square_next;
    beat_s1_reg <= beat_s1_next;
    beat_s2_reg <= beat_s2_next;
    beat_se_reg <= se_sum;
    beat_si_reg <= si_sum;
    beat_bits_reg <= bits_sum;
    used_reg[6] <= used_reg[5];
    pattern_reg[6] <= pattern_reg[5];
  end

  // variance terms against the state two blocks back (N6)
  reg [TERM_W*LANES-1:0] term_reg;
  reg [V_W-1:0] old_v;
  reg [2:0] term_pattern;
  reg [SIGN_SUM_W*PATTERNS-1:0] n6_s1_reg;
  reg [SIGN_SUM_W*PATTERNS-1:0] n6_s2_reg;
  reg [22:0] n6_se_reg;
  reg [22:0] n6_si_reg;
  reg [2:0] n6_bits_reg;

  reg [TERM_W*LANES-1:0] term_next;
  reg [PATTERNS*LANES-1:0] select_reg;
  reg [PATTERNS*LANES-1:0] select_next;

  // the pattern selects of the n7 sums are registered here, off the n7 adder path
  always @(*) begin
    for (pattern = 0; pattern < PATTERNS; pattern = pattern + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        select_next[pattern*LANES+lane] = used_reg[6][lane] &&
            (pattern_reg[6][lane*3+:3] == pattern[2:0]);
      end
    end
  end

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      term_pattern = pattern_reg[6][lane*3+:3];
      old_v = block_low_reg[6] ? ctx_v_reg[{29'd0, term_pattern}*V_STRIDE+:V_W] :
          slot_v[{28'd0, parity_reg[6], term_pattern}*V_STRIDE+:V_W];
      term_next[lane*TERM_W+:TERM_W] =
          {2'b00, white_square_reg[lane*SQUARE_W+:SQUARE_W], 6'd0} - {4'd0, old_v};
    end
  end

  always @(posedge clk) begin
    term_reg <= term_next;
    n6_s1_reg <= beat_s1_reg;
    n6_s2_reg <= beat_s2_reg;
    n6_se_reg <= beat_se_reg;
    n6_si_reg <= beat_si_reg;
    n6_bits_reg <= beat_bits_reg;
    select_reg <= select_next;
  end

  // per-pattern sums of the variance terms (N7)
  reg [TERM_SUM_W*PATTERNS-1:0] term_sum_reg;
  reg [TERM_SUM_W*LANES-1:0] term_masked;
  reg [SIGN_SUM_W*PATTERNS-1:0] n7_s1_reg;
  reg [SIGN_SUM_W*PATTERNS-1:0] n7_s2_reg;
  reg [22:0] n7_se_reg;
  reg [22:0] n7_si_reg;
  reg [2:0] n7_bits_reg;

  reg [TERM_SUM_W*PATTERNS-1:0] term_sum_next;

  always @(*) begin
    for (pattern = 0; pattern < PATTERNS; pattern = pattern + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        term_masked[lane*TERM_SUM_W+:TERM_SUM_W] = select_reg[pattern*LANES+lane] ?
            {{(TERM_SUM_W - TERM_W) {term_reg[lane*TERM_W+TERM_W-1]}},
             term_reg[lane*TERM_W+:TERM_W]} : {TERM_SUM_W{1'b0}};
      end

      // two adder levels instead of a chain of four
      term_sum_next[pattern*TERM_SUM_W+:TERM_SUM_W] =
          (term_masked[0*TERM_SUM_W+:TERM_SUM_W] + term_masked[1*TERM_SUM_W+:TERM_SUM_W]) +
          (term_masked[2*TERM_SUM_W+:TERM_SUM_W] + term_masked[3*TERM_SUM_W+:TERM_SUM_W]);
    end
  end

  always @(posedge clk) begin
    term_sum_reg <= term_sum_next;
    n7_s1_reg <= n6_s1_reg;
    n7_s2_reg <= n6_s2_reg;
    n7_se_reg <= n6_se_reg;
    n7_si_reg <= n6_si_reg;
    n7_bits_reg <= n6_bits_reg;
  end

  // block and sector accumulation (N8)
  reg [D_W*PATTERNS-1:0] d_acc_reg;
  reg [SIGN_SUM_W*PATTERNS-1:0] s1_acc_reg;
  reg [SIGN_SUM_W*PATTERNS-1:0] s2_acc_reg;
  reg [D_W*PATTERNS-1:0] d_acc_next;
  reg [SIGN_SUM_W*PATTERNS-1:0] s1_acc_next;
  reg [SIGN_SUM_W*PATTERNS-1:0] s2_acc_next;
  reg [SUM_W-1:0] se_next;
  reg [SUM_W-1:0] si_next;
  reg [BITS_W-1:0] bits_next;

  always @(*) begin
    for (pattern = 0; pattern < PATTERNS; pattern = pattern + 1) begin
      d_acc_next[pattern*D_W+:D_W] =
          (block_first_reg[8] ? {D_W{1'b0}} : d_acc_reg[pattern*D_W+:D_W]) +
          {{(D_W - TERM_SUM_W) {term_sum_reg[pattern*TERM_SUM_W+TERM_SUM_W-1]}},
           term_sum_reg[pattern*TERM_SUM_W+:TERM_SUM_W]};
      s1_acc_next[pattern*SIGN_SUM_W+:SIGN_SUM_W] =
          (block_first_reg[8] ? {SIGN_SUM_W{1'b0}} : s1_acc_reg[pattern*SIGN_SUM_W+:SIGN_SUM_W]) +
          n7_s1_reg[pattern*SIGN_SUM_W+:SIGN_SUM_W];
      s2_acc_next[pattern*SIGN_SUM_W+:SIGN_SUM_W] =
          (block_first_reg[8] ? {SIGN_SUM_W{1'b0}} : s2_acc_reg[pattern*SIGN_SUM_W+:SIGN_SUM_W]) +
          n7_s2_reg[pattern*SIGN_SUM_W+:SIGN_SUM_W];
    end
    se_next   = (first_reg[8] ? {SUM_W{1'b0}} : sec_se) + {13'd0, n7_se_reg};
    si_next   = (first_reg[8] ? {SUM_W{1'b0}} : sec_si) + {13'd0, n7_si_reg};
    bits_next = (first_reg[8] ? {BITS_W{1'b0}} : sec_bits) + {14'd0, n7_bits_reg};
  end

  always @(posedge clk) begin
    if (valid_reg[8]) begin
      d_acc_reg <= d_acc_next;
      s1_acc_reg <= s1_acc_next;
      s2_acc_reg <= s2_acc_next;
      sec_se <= se_next;
      sec_si <= si_next;
      sec_bits <= bits_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      blk_valid <= 1'b0;
      blk_last  <= 1'b0;
    end else begin
      blk_valid <= valid_reg[8] && block_end_reg[8];
      blk_last  <= valid_reg[8] && last_reg[8];
    end
  end

  always @(posedge clk) begin
    if (valid_reg[8] && block_end_reg[8]) begin
      blk_zero <= block_zero_reg[8];
      blk_parity <= parity_reg[8];
      blk_entry <= entry_reg[8];
      blk_d <= d_acc_next;
      blk_s1 <= s1_acc_next;
      blk_s2 <= s2_acc_next;
    end
  end

endmodule
