module wrc_equalizer_error (
    input wire clk,
    input wire rst_n,

    // equalized word with its decisions
    input wire        s_valid,
    input wire [ 2:0] s_count,
    input wire [39:0] s_data,
    input wire [ 4:0] s_dec,
    input wire [49:0] s_level,
    input wire [ 4:0] s_usable,
    input wire [ 2:0] s_seq,
    input wire        s_eos,

    // error signs for the lms, one cycle later
    output wire        m_valid,
    output wire [ 4:0] m_sign_nonzero,
    output wire [ 4:0] m_sign_negative,
    output wire [ 4:0] m_dec1,
    output wire [ 4:0] m_dec2,
    output wire [ 2:0] m_seq,
    output wire        m_eos,

    // tracking timing error
    output wire        te_valid,
    output wire [ 2:0] te_seq,
    output wire [23:0] te_error,
    output wire [ 2:0] te_count,

    // decision-directed dc and agc errors
    output wire        dd_valid,
    output wire [ 2:0] dd_seq,
    output wire [12:0] dd_dc_error,
    output wire [12:0] dd_agc_error
);

  `include "wrc_defs.vh"

  localparam LANES = WRC_TR_LANES;
  localparam LEVEL_W = 10;
  localparam DIFF_W = 11;
  localparam TERM_W = 18;
  localparam TE_W = 24;
  localparam DD_W = 13;

  // last position of the previous word
  reg                       prev_dec1_reg;
  reg                       prev_dec2_reg;
  reg signed [WRC_EQ_W-1:0] prev_sample_reg;
  reg signed [ LEVEL_W-1:0] prev_level_reg;
  reg                       prev_ok_reg;

  // levels, differences and timing terms
  reg        [   LANES+1:0] decisions;
  reg signed [ LEVEL_W-1:0] level       [0:LANES];
  reg signed [WRC_EQ_W-1:0] sample      [0:LANES];
  reg signed [  TERM_W-1:0] sample_wide [0:LANES];
  reg signed [  TERM_W-1:0] level_wide  [0:LANES];
  reg        [     LANES:0] ok;
  reg signed [  DIFF_W-1:0] doubled;
  reg signed [  DIFF_W-1:0] difference;
  reg signed [  TERM_W-1:0] term;
  reg        [LANES*DIFF_W-1:0] dc_next;
  reg        [LANES*DIFF_W-1:0] agc_next;
  reg        [LANES*TERM_W-1:0] te_next;
  reg        [     LANES-1:0] te_mask_next;
  reg        [     LANES-1:0] nonzero_next;
  reg        [     LANES-1:0] negative_next;
  reg        [     LANES-1:0] dec1_next;
  reg        [     LANES-1:0] dec2_next;

  always @* begin : p_levels
    integer lane;

    // decisions[k + 2] is lane k, decisions[1:0] the previous word's last two
    decisions = {s_dec, prev_dec1_reg, prev_dec2_reg};
    level[0]  = prev_level_reg;
    sample[0] = prev_sample_reg;
    ok[0]     = prev_ok_reg;
    sample_wide[0] = $signed({{(TERM_W - WRC_EQ_W) {prev_sample_reg[WRC_EQ_W-1]}}, prev_sample_reg});
    level_wide[0] = $signed({{(TERM_W - LEVEL_W) {prev_level_reg[LEVEL_W-1]}}, prev_level_reg});
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      sample[lane+1] = $signed(s_data[lane*WRC_EQ_W+:WRC_EQ_W]);
      ok[lane+1] = s_usable[lane];
      level[lane+1] = $signed(s_level[lane*LEVEL_W+:LEVEL_W]);
      dec1_next[lane] = decisions[lane+1];
      dec2_next[lane] = decisions[lane];
      sample_wide[lane+1] = $signed(
          {{(TERM_W - WRC_EQ_W) {sample[lane+1][WRC_EQ_W-1]}}, sample[lane+1]}
      );
      level_wide[lane+1] = $signed({{(TERM_W - LEVEL_W) {level[lane+1][LEVEL_W-1]}}, level[lane+1]});
    end

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      doubled = $signed({{(DIFF_W - WRC_EQ_W - 1) {sample[lane+1][WRC_EQ_W-1]}}, sample[lane+1], 1'b0});
      difference = doubled - $signed({level[lane+1][LEVEL_W-1], level[lane+1]});
      dc_next[lane*DIFF_W+:DIFF_W] = ok[lane+1] ? $unsigned(difference) : {DIFF_W{1'b0}};
      if (!ok[lane+1] || level[lane+1] == 0) begin
        agc_next[lane*DIFF_W+:DIFF_W] = {DIFF_W{1'b0}};
      end else if (level[lane+1] > 0) begin
        agc_next[lane*DIFF_W+:DIFF_W] = $unsigned(-difference);
      end else begin
        agc_next[lane*DIFF_W+:DIFF_W] = $unsigned(difference);
      end
      nonzero_next[lane]  = ok[lane+1] && difference != 0;
      negative_next[lane] = difference[DIFF_W-1];

      te_mask_next[lane] = ok[lane+1] && ok[lane];
      term = sample_wide[lane+1] * level_wide[lane] - sample_wide[lane] * level_wide[lane+1];
      te_next[lane*TERM_W+:TERM_W] = te_mask_next[lane] ? $unsigned(term) : {TERM_W{1'b0}};
    end
  end

  // error stage registers
  reg                    error_valid_reg;
  reg [ LANES*DIFF_W-1:0] dc_reg;
  reg [ LANES*DIFF_W-1:0] agc_reg;
  reg [ LANES*TERM_W-1:0] te_reg;
  reg [       LANES-1:0] te_mask_reg;
  reg [       LANES-1:0] nonzero_reg;
  reg [       LANES-1:0] negative_reg;
  reg [       LANES-1:0] dec1_reg;
  reg [       LANES-1:0] dec2_reg;
  reg [   WRC_SEQ_W-1:0] seq_reg;
  reg                    eos_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      error_valid_reg <= 1'b0;
      prev_dec1_reg   <= 1'b0;
      prev_dec2_reg   <= 1'b0;
      prev_sample_reg <= {WRC_EQ_W{1'b0}};
      prev_level_reg  <= {LEVEL_W{1'b0}};
      prev_ok_reg     <= 1'b0;
    end else begin
      error_valid_reg <= s_valid;
      if (s_valid) begin
        case (s_count)
          3'd3: begin
            prev_dec1_reg   <= s_dec[2];
            prev_dec2_reg   <= s_dec[1];
            prev_sample_reg <= sample[3];
            prev_level_reg  <= level[3];
            prev_ok_reg     <= ok[3];
          end
          3'd5: begin
            prev_dec1_reg   <= s_dec[4];
            prev_dec2_reg   <= s_dec[3];
            prev_sample_reg <= sample[5];
            prev_level_reg  <= level[5];
            prev_ok_reg     <= ok[5];
          end
          default: begin
            prev_dec1_reg   <= s_dec[3];
            prev_dec2_reg   <= s_dec[2];
            prev_sample_reg <= sample[4];
            prev_level_reg  <= level[4];
            prev_ok_reg     <= ok[4];
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      dc_reg       <= dc_next;
      agc_reg      <= agc_next;
      te_reg       <= te_next;
      te_mask_reg  <= te_mask_next;
      nonzero_reg  <= nonzero_next;
      negative_reg <= negative_next;
      dec1_reg     <= dec1_next;
      dec2_reg     <= dec2_next;
      seq_reg      <= s_seq;
      eos_reg      <= s_eos;
    end
  end

  assign m_valid         = error_valid_reg;
  assign m_sign_nonzero  = nonzero_reg;
  assign m_sign_negative = negative_reg;
  assign m_dec1          = dec1_reg;
  assign m_dec2          = dec2_reg;
  assign m_seq           = seq_reg;
  assign m_eos           = eos_reg;

  // word sums
  reg signed [  TE_W-1:0] te_sum;
  reg signed [  DD_W-1:0] dc_sum;
  reg signed [  DD_W-1:0] agc_sum;
  reg        [       2:0] te_terms;
  reg        [DIFF_W-1:0] part;
  reg        [TERM_W-1:0] term_bits;

  always @* begin : p_sums
    integer lane;

    te_sum   = {TE_W{1'b0}};
    dc_sum   = {DD_W{1'b0}};
    agc_sum  = {DD_W{1'b0}};
    te_terms = 3'd0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      term_bits = te_reg[lane*TERM_W+:TERM_W];
      te_sum = te_sum + $signed({{(TE_W - TERM_W) {term_bits[TERM_W-1]}}, term_bits});
      part = dc_reg[lane*DIFF_W+:DIFF_W];
      dc_sum = dc_sum + $signed({{(DD_W - DIFF_W) {part[DIFF_W-1]}}, part});
      part = agc_reg[lane*DIFF_W+:DIFF_W];
      agc_sum = agc_sum + $signed({{(DD_W - DIFF_W) {part[DIFF_W-1]}}, part});
      te_terms = te_terms + {2'b00, te_mask_reg[lane]};
    end
  end

  reg                 sum_valid_reg;
  reg [WRC_SEQ_W-1:0] sum_seq_reg;
  reg [     TE_W-1:0] te_sum_reg;
  reg [          2:0] te_terms_reg;
  reg [     DD_W-1:0] dc_sum_reg;
  reg [     DD_W-1:0] agc_sum_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= error_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (error_valid_reg) begin
      sum_seq_reg  <= seq_reg;
      te_sum_reg   <= $unsigned(te_sum);
      te_terms_reg <= te_terms;
      dc_sum_reg   <= $unsigned(dc_sum);
      agc_sum_reg  <= $unsigned(agc_sum);
    end
  end

  assign te_valid     = sum_valid_reg;
  assign te_seq       = sum_seq_reg;
  assign te_error     = te_sum_reg;
  assign te_count     = te_terms_reg;
  assign dd_valid     = sum_valid_reg;
  assign dd_seq       = sum_seq_reg;
  assign dd_dc_error  = dc_sum_reg;
  assign dd_agc_error = agc_sum_reg;

endmodule
