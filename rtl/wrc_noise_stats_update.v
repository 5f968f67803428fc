module wrc_noise_stats_update #(
    parameter ENTRY_W = 5,
    parameter BOUND_W = 27
) (
    input wire clk,
    input wire rst_n,

    // block record and sector sums (U1)
    input wire               blk_valid,
    input wire               blk_zero,
    input wire               blk_parity,
    input wire               blk_last,
    input wire [ENTRY_W-1:0] blk_entry,
    input wire [      271:0] blk_d,
    input wire [       63:0] blk_s1,
    input wire [       63:0] blk_s2,
    input wire [       35:0] sec_se,
    input wire [       35:0] sec_si,
    input wire [       16:0] sec_bits,

    // committed values and settings of the block's sector
    input wire [ 79:0] ctx_p1,
    input wire [ 79:0] ctx_p2,
    input wire [191:0] ctx_v,
    input wire         blk_freeze,
    input wire [  2:0] blk_step,
    input wire [  3:0] blk_shift,

    // state after each block, by block parity
    output reg [159:0] slot_p1,
    output reg [159:0] slot_p2,
    output reg [383:0] slot_v,

    // sector report, settings looked up by the caller
    output wire               report_now,
    output wire [ENTRY_W-1:0] report_entry,
    input  wire               report_abort,
    input  wire               report_freeze,
    input  wire [        2:0] report_seq,
    input  wire               report_reused,

    // withholding bound of the reported sector, looked up a cycle ahead
    output wire [ENTRY_W-1:0] bound_entry,
    input  wire               report_check,
    input  wire [BOUND_W-1:0] report_bound,

    output reg         wb_valid,
    output reg [  2:0] wb_seq,
    output reg [ 79:0] wb_p1,
    output reg [ 79:0] wb_p2,
    output reg [ 55:0] wb_var,
    output reg         stat_valid,
    output reg [  2:0] stat_seq,
    output reg [ 15:0] stat_snr,
    output reg [ 16:0] stat_bits,
    output reg [191:0] stat_mse,
    output reg         evt_done,
    output reg         evt_discard,
    output reg         evt_withheld,
    output reg         evt_reused
);

  localparam PATTERNS = 8;
  localparam CODE_W = 10;
  localparam VAR_CODE_W = 7;
  localparam V_W = 24;
  localparam Q_W = 18;
  localparam D_W = 34;
  localparam SIGN_SUM_W = 8;
  localparam LOG_W = 11;
  localparam SNR_W = 16;
  localparam SHIFT_MIN = 7;
  localparam [10:0] SNR_SCALE = 11'd1541;
  localparam [31:0] V_SET_STRIDE = V_W * PATTERNS;
  localparam [31:0] CODE_SET_STRIDE = CODE_W * PATTERNS;

  localparam signed [Q_W:0] Q_MAX = 131071;
  localparam signed [Q_W:0] Q_MIN = -131072;
  localparam signed [V_W+4:0] V_MAX = 16777215;

  integer pattern;

  // working state of the sector
  reg [V_W*PATTERNS-1:0] v_cur_reg;
  reg [Q_W*PATTERNS-1:0] q1_cur_reg;
  reg [Q_W*PATTERNS-1:0] q2_cur_reg;

  reg signed [V_W+4:0] v_prev;
  // a shifted block sum fits the narrower sum
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [D_W-1:0] d_block;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [V_W+4:0] v_sum;
  reg signed [Q_W:0] q1_prev;
  reg signed [Q_W:0] q2_prev;
  reg signed [Q_W:0] q1_sum;
  reg signed [Q_W:0] s1_wide;
  reg signed [Q_W:0] s2_wide;
  reg signed [Q_W:0] q2_sum;
  reg [V_W*PATTERNS-1:0] v_next;
  reg [Q_W*PATTERNS-1:0] q1_next;
  reg [Q_W*PATTERNS-1:0] q2_next;
  wire [3:0] shift_use = (blk_shift < SHIFT_MIN[3:0]) ? SHIFT_MIN[3:0] : blk_shift;

  // block update (U1)
  always @(*) begin
    for (pattern = 0; pattern < PATTERNS; pattern = pattern + 1) begin
      if (blk_zero) begin
        v_prev  = $signed({5'd0, ctx_v[pattern*V_W+:V_W]});
        q1_prev = $signed({ctx_p1[pattern*CODE_W+CODE_W-1], ctx_p1[pattern*CODE_W+:CODE_W], 8'd0});
        q2_prev = $signed({ctx_p2[pattern*CODE_W+CODE_W-1], ctx_p2[pattern*CODE_W+:CODE_W], 8'd0});
      end else begin
        v_prev  = $signed({5'd0, v_cur_reg[pattern*V_W+:V_W]});
        q1_prev = $signed({q1_cur_reg[pattern*Q_W+Q_W-1], q1_cur_reg[pattern*Q_W+:Q_W]});
        q2_prev = $signed({q2_cur_reg[pattern*Q_W+Q_W-1], q2_cur_reg[pattern*Q_W+:Q_W]});
      end
      d_block = $signed(blk_d[pattern*D_W+:D_W]) >>> shift_use;
      v_sum = v_prev + $signed(d_block[V_W+4:0]);
      s1_wide = $signed(
          {
            {(Q_W + 1 - SIGN_SUM_W) {blk_s1[pattern*SIGN_SUM_W+SIGN_SUM_W-1]}},
            blk_s1[pattern*SIGN_SUM_W+:SIGN_SUM_W]
          }
      );
      s2_wide = $signed(
          {
            {(Q_W + 1 - SIGN_SUM_W) {blk_s2[pattern*SIGN_SUM_W+SIGN_SUM_W-1]}},
            blk_s2[pattern*SIGN_SUM_W+:SIGN_SUM_W]
          }
      );
      q1_sum = q1_prev + (s1_wide <<< blk_step);
      q2_sum = q2_prev + (s2_wide <<< blk_step);
      if (blk_freeze) begin
        v_sum  = v_prev;
        q1_sum = q1_prev;
        q2_sum = q2_prev;
      end
      if (v_sum > V_MAX) v_next[pattern*V_W+:V_W] = V_MAX[V_W-1:0];
      else if (v_sum < 0) v_next[pattern*V_W+:V_W] = {V_W{1'b0}};
      else v_next[pattern*V_W+:V_W] = v_sum[V_W-1:0];
      if (q1_sum > Q_MAX) q1_next[pattern*Q_W+:Q_W] = Q_MAX[Q_W-1:0];
      else if (q1_sum < Q_MIN) q1_next[pattern*Q_W+:Q_W] = Q_MIN[Q_W-1:0];
      else q1_next[pattern*Q_W+:Q_W] = q1_sum[Q_W-1:0];
      if (q2_sum > Q_MAX) q2_next[pattern*Q_W+:Q_W] = Q_MAX[Q_W-1:0];
      else if (q2_sum < Q_MIN) q2_next[pattern*Q_W+:Q_W] = Q_MIN[Q_W-1:0];
      else q2_next[pattern*Q_W+:Q_W] = q2_sum[Q_W-1:0];
    end
  end

  reg code_load_reg;
  reg code_parity_reg;
  reg last_1_reg;
  reg last_2_reg;
  reg [ENTRY_W-1:0] entry_1_reg;
  reg [ENTRY_W-1:0] entry_2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      code_load_reg <= 1'b0;
      last_1_reg    <= 1'b0;
      last_2_reg    <= 1'b0;
    end else begin
      code_load_reg <= blk_valid;
      last_1_reg    <= blk_valid && blk_last;
      last_2_reg    <= last_1_reg;
    end
  end

  always @(posedge clk) begin
    if (blk_valid) begin
      v_cur_reg <= v_next;
      q1_cur_reg <= q1_next;
      q2_cur_reg <= q2_next;
      code_parity_reg <= blk_parity;
      entry_1_reg <= blk_entry;
      slot_v[{31'd0, blk_parity}*V_SET_STRIDE+:V_W*PATTERNS] <= v_next;
    end
    entry_2_reg <= entry_1_reg;
  end

  // predictor codes (U2)
  function [CODE_W-1:0] code_of;
    input [Q_W-1:0] state;
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [  Q_W:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [Q_W-8:0] rounded;
    begin
      shifted = ($signed({state[Q_W-1], state}) + 19'sd128) >>> 8;
      rounded = $signed(shifted[Q_W-8:0]);
      if (rounded > 511) code_of = 10'sd511;
      else if (rounded < -512) code_of = -10'sd512;
      else code_of = rounded[CODE_W-1:0];
    end
  endfunction

  reg [CODE_W*PATTERNS-1:0] code1;
  reg [CODE_W*PATTERNS-1:0] code2;

  always @(*) begin
    for (pattern = 0; pattern < PATTERNS; pattern = pattern + 1) begin
      code1[pattern*CODE_W+:CODE_W] = code_of(q1_cur_reg[pattern*Q_W+:Q_W]);
      code2[pattern*CODE_W+:CODE_W] = code_of(q2_cur_reg[pattern*Q_W+:Q_W]);
    end
  end

  always @(posedge clk) begin
    if (code_load_reg) begin
      slot_p1[{31'd0, code_parity_reg}*CODE_SET_STRIDE+:CODE_W*PATTERNS] <= code1;
      slot_p2[{31'd0, code_parity_reg}*CODE_SET_STRIDE+:CODE_W*PATTERNS] <= code2;
    end
  end

  // variance logarithms (U2)
  wire [LOG_W*PATTERNS-1:0] v_log;
  reg [LOG_W*PATTERNS-1:0] v_log_reg;
  reg [CODE_W*PATTERNS-1:0] p1_reg;
  reg [CODE_W*PATTERNS-1:0] p2_reg;
  reg [V_W*PATTERNS-1:0] mse_reg;

  genvar g;
  generate
    for (g = 0; g < PATTERNS; g = g + 1) begin : g_log
      wrc_noise_stats_log #(
          .WIDTH(V_W),
          .LOG_W(LOG_W)
      ) u_log (
          .value    (v_cur_reg[g*V_W+:V_W]),
          .log_value(v_log[g*LOG_W+:LOG_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (last_1_reg) begin
      v_log_reg <= v_log;
      p1_reg    <= code1;
      p2_reg    <= code2;
      mse_reg   <= v_cur_reg;
    end
  end

  // snr (U1 to U3)
  wire [LOG_W-1:0] se_log;
  wire [LOG_W-1:0] si_log;
  reg [LOG_W-1:0] se_log_reg;
  reg [LOG_W-1:0] si_log_reg;
  reg [16:0] bits_1_reg;
  reg [16:0] bits_2_reg;
  reg signed [23:0] snr_product_reg;

  wrc_noise_stats_log #(
      .WIDTH(36),
      .LOG_W(LOG_W)
  ) u_log_se (
      .value    (sec_se),
      .log_value(se_log)
  );

  wrc_noise_stats_log #(
      .WIDTH(36),
      .LOG_W(LOG_W)
  ) u_log_si (
      .value    (sec_si),
      .log_value(si_log)
  );

  always @(posedge clk) begin
    if (blk_valid && blk_last) begin
      se_log_reg <= se_log;
      si_log_reg <= si_log;
      bits_1_reg <= sec_bits;
    end
    if (last_1_reg) begin
      snr_product_reg <= ($signed(
          {13'd0, si_log_reg}
      ) - $signed(
          {13'd0, se_log_reg}
      )) * $signed(
          {13'd0, SNR_SCALE}
      );
      bits_2_reg <= bits_1_reg;
    end
  end

  // report (U3)
  reg [VAR_CODE_W*PATTERNS-1:0] var_code;
  reg signed [LOG_W:0] log_offset;
  // the estimate never needs more than 16 bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [23:0] snr_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    for (pattern = 0; pattern < PATTERNS; pattern = pattern + 1) begin
      log_offset = ($signed({1'b0, v_log_reg[pattern*LOG_W+:LOG_W]}) - 12'sd254) >>> 2;
      if (log_offset < 0) var_code[pattern*VAR_CODE_W+:VAR_CODE_W] = {VAR_CODE_W{1'b0}};
      else if (log_offset > 127) var_code[pattern*VAR_CODE_W+:VAR_CODE_W] = {VAR_CODE_W{1'b1}};
      else var_code[pattern*VAR_CODE_W+:VAR_CODE_W] = log_offset[VAR_CODE_W-1:0];
    end
    snr_rounded = (snr_product_reg + 24'sd512) >>> 10;
  end

  assign report_now   = last_2_reg;
  assign report_entry = entry_2_reg;
  assign bound_entry  = entry_1_reg;

  // the product is below the bound exactly when the rounded estimate is below the zone's limit
  wire signed [BOUND_W-1:0] snr_product_wide = $signed(
      {{(BOUND_W - 24) {snr_product_reg[23]}}, snr_product_reg}
  );
  wire withheld = report_check && (snr_product_wide < $signed(report_bound));

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid    <= 1'b0;
      stat_valid  <= 1'b0;
      evt_done    <= 1'b0;
      evt_discard <= 1'b0;
      evt_withheld <= 1'b0;
      evt_reused  <= 1'b0;
    end else begin
      wb_valid    <= last_2_reg && !report_abort && !report_freeze && !withheld && !report_reused;
      stat_valid  <= last_2_reg && !report_abort;
      evt_done    <= last_2_reg && !report_abort;
      evt_discard <= last_2_reg && report_abort;
      evt_withheld <= last_2_reg && !report_abort && !report_freeze && withheld;
      evt_reused  <= last_2_reg && !report_abort && !report_freeze && !withheld && report_reused;
    end
  end

  always @(posedge clk) begin
    if (last_2_reg) begin
      wb_seq    <= report_seq;
      wb_p1     <= p1_reg;
      wb_p2     <= p2_reg;
      wb_var    <= var_code;
      stat_seq  <= report_seq;
      stat_snr  <= snr_rounded[SNR_W-1:0];
      stat_bits <= bits_2_reg;
      stat_mse  <= mse_reg;
    end
  end

endmodule
