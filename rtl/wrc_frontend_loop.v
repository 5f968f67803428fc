module wrc_frontend_loop (
    input wire clk,
    input wire rst_n,

    // sector boundaries at S2
    input wire        commit,
    input wire        close,
    input wire [ 2:0] commit_seq,
    input wire [ 6:0] commit_vga_init,
    input wire [ 6:0] commit_offset_init,
    input wire [15:0] commit_dc_fine,
    input wire [15:0] commit_agc_ref,
    input wire [ 4:0] commit_dc_pre_shift,
    input wire [ 4:0] commit_dc_dd_shift,
    input wire [ 4:0] commit_agc_pre_shift,
    input wire [ 4:0] commit_agc_dd_shift,

    input wire       cfg_dc_freeze,
    input wire       cfg_agc_freeze,
    input wire [7:0] cfg_pre_words,
    input wire       hold,

    // front end output words
    input wire        out_valid,
    input wire [31:0] out_data,
    input wire [ 3:0] out_erase,
    input wire [21:0] out_sb,

    // decision-directed errors from the equalizer
    input wire        dd_valid,
    input wire [ 2:0] dd_seq,
    input wire [12:0] dd_dc_error,
    input wire [12:0] dd_agc_error,

    output wire [9:0] corr,
    output wire [6:0] afe_vga_code,
    output wire [6:0] afe_offset_code,
    output wire       afe_step,

    output wire        wb_valid,
    output wire [ 2:0] wb_seq,
    output wire [ 6:0] wb_vga,
    output wire [ 6:0] wb_offset,
    output wire [15:0] wb_dc_fine
);

  // only some of the shared definitions are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wrc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FRAC = 10;
  localparam DC_W = 18;
  localparam AGC_W = 17;
  localparam CORR_W = 10;
  localparam DC_FINE_W = 16;
  localparam AGC_REF_W = 16;
  localparam SHIFT_W = 5;
  localparam INDEX_W = 8;
  localparam SUM_W = 10;
  localparam SQUARE_W = 16;
  localparam PRE_AGC_W = 18;
  localparam DD_SUM_W = 13;
  localparam DELTA_W = PRE_AGC_W + FRAC;
  localparam ACC_W = DELTA_W + 2;
  localparam CODE_HISTORY = 16;
  localparam STEP_HISTORY = 21;

  localparam signed [ACC_W-1:0] DC_MAX = (1 <<< (DC_W - 1)) - 1;
  localparam signed [ACC_W-1:0] DC_MIN = -(1 <<< (DC_W - 1));
  localparam signed [ACC_W-1:0] AGC_MAX = (1 <<< AGC_W) - 1;
  localparam [AGC_W-1:0] AGC_RESET = 64 << FRAC;
  localparam [AGC_W-FRAC:0] VGA_MAX = 127;
  localparam [WRC_VGA_W-1:0] VGA_RESET = 64;
  localparam signed [DC_W-FRAC:0] OFFSET_MAX = 63;
  localparam signed [DC_W-FRAC:0] OFFSET_MIN = -64;
  localparam signed [DC_W:0] FINE_MAX = (1 <<< (DC_FINE_W - 1)) - 1;
  localparam signed [DC_W:0] FINE_MIN = -(1 <<< (DC_FINE_W - 1));
  localparam signed [DC_W:0] DC_HALF = 1 <<< (FRAC - 1);
  localparam [AGC_W:0] AGC_HALF = 1 << (FRAC - 1);
  localparam signed [DC_W+1:0] CORR_HALF = 1 <<< (FRAC - 1);


  // loop state
  reg                        open_reg;
  reg        [WRC_SEQ_W-1:0] seq_reg;
  reg signed [     DC_W-1:0] dc_reg;
  reg        [    AGC_W-1:0] agc_reg;
  reg        [AGC_REF_W-1:0] agc_ref_reg;
  reg        [  SHIFT_W-1:0] dc_pre_shift_reg;
  reg        [  SHIFT_W-1:0] dc_dd_shift_reg;
  reg        [  SHIFT_W-1:0] agc_pre_shift_reg;
  reg        [  SHIFT_W-1:0] agc_dd_shift_reg;

  // the scaling stages see a commit one cycle early, so that a scaled error
  // always carries the gains of the cycle in which it is applied
  wire       [AGC_REF_W-1:0] agc_ref_use;
  wire       [  SHIFT_W-1:0] dc_pre_shift_use;
  wire       [  SHIFT_W-1:0] dc_dd_shift_use;
  wire       [  SHIFT_W-1:0] agc_pre_shift_use;
  wire       [  SHIFT_W-1:0] agc_dd_shift_use;

  assign agc_ref_use       = commit ? commit_agc_ref : agc_ref_reg;
  assign dc_pre_shift_use  = commit ? commit_dc_pre_shift : dc_pre_shift_reg;
  assign dc_dd_shift_use   = commit ? commit_dc_dd_shift : dc_dd_shift_reg;
  assign agc_pre_shift_use = commit ? commit_agc_pre_shift : agc_pre_shift_reg;
  assign agc_dd_shift_use  = commit ? commit_agc_dd_shift : agc_dd_shift_reg;

  // rounded codes of the current state
  // the bits below the rounding point are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [          DC_W:0] dc_round_sum;
  wire        [         AGC_W:0] agc_round_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [     DC_W-FRAC:0] dc_rounded;
  wire        [    AGC_W-FRAC:0] agc_rounded;
  reg signed  [WRC_OFFSET_W-1:0] offset_now;
  reg         [   WRC_VGA_W-1:0] vga_now;

  assign dc_round_sum  = $signed({dc_reg[DC_W-1], dc_reg}) + DC_HALF;
  assign agc_round_sum = {1'b0, agc_reg} + AGC_HALF;
  assign dc_rounded    = $signed(dc_round_sum[DC_W:FRAC]);
  assign agc_rounded   = agc_round_sum[AGC_W:FRAC];

  always @(*) begin
    if (dc_rounded > OFFSET_MAX) begin
      offset_now = $signed(OFFSET_MAX[WRC_OFFSET_W-1:0]);
    end else if (dc_rounded < OFFSET_MIN) begin
      offset_now = $signed(OFFSET_MIN[WRC_OFFSET_W-1:0]);
    end else begin
      offset_now = $signed(dc_rounded[WRC_OFFSET_W-1:0]);
    end
    if (agc_rounded > VGA_MAX) begin
      vga_now = VGA_MAX[WRC_VGA_W-1:0];
    end else begin
      vga_now = agc_rounded[WRC_VGA_W-1:0];
    end
  end

  // afe codes and offset history
  reg         [   WRC_VGA_W-1:0] vga_code_reg;
  reg signed  [WRC_OFFSET_W-1:0] offset_code_reg;
  reg         [WRC_OFFSET_W-1:0] offset_history_reg[0:CODE_HISTORY-1];
  reg signed  [      CORR_W-1:0] corr_reg;
  wire        [WRC_OFFSET_W-1:0] offset_applied;
  wire signed [          DC_W:0] corr_full;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [        DC_W+1:0] corr_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  integer                        k;

  wire        [          DC_W:0] offset_scaled;

  assign offset_applied = offset_history_reg[CODE_HISTORY-1];
  assign offset_scaled = {
    {(DC_W + 1 - WRC_OFFSET_W - FRAC) {offset_applied[WRC_OFFSET_W-1]}},
    offset_applied,
    {FRAC{1'b0}}
  };
  assign corr_full = $signed({dc_reg[DC_W-1], dc_reg}) - $signed(offset_scaled);
  assign corr_sum = $signed({corr_full[DC_W], corr_full}) + CORR_HALF;

  always @(posedge clk) begin
    if (!rst_n) begin
      vga_code_reg    <= VGA_RESET;
      offset_code_reg <= {WRC_OFFSET_W{1'b0}};
      for (k = 0; k < CODE_HISTORY; k = k + 1) begin
        offset_history_reg[k] <= {WRC_OFFSET_W{1'b0}};
      end
      corr_reg <= {CORR_W{1'b0}};
    end else begin
      vga_code_reg          <= vga_now;
      offset_code_reg       <= offset_now;
      offset_history_reg[0] <= $unsigned(offset_code_reg);
      for (k = 1; k < CODE_HISTORY; k = k + 1) begin
        offset_history_reg[k] <= offset_history_reg[k-1];
      end
      corr_reg <= $signed(corr_sum[DC_W+1:FRAC]);
    end
  end

  assign afe_vga_code    = vga_code_reg;
  assign afe_offset_code = $unsigned(offset_code_reg);
  assign corr            = $unsigned(corr_reg);

  // afe code changes, the oldest one for the word in S12
  reg  [STEP_HISTORY-1:0] step_history_reg;
  wire                    code_change;

  assign code_change = (vga_now != vga_code_reg) || (offset_now != offset_code_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      step_history_reg <= {STEP_HISTORY{1'b0}};
    end else begin
      step_history_reg <= {step_history_reg[STEP_HISTORY-2:0], code_change};
    end
  end

  assign afe_step = step_history_reg[STEP_HISTORY-1];

  // preamble error, squares (E1)
  reg  [INDEX_W-1:0] index_reg;
  wire [INDEX_W-1:0] word_index;

  assign word_index = out_sb[WRC_SB_SOS] ? {INDEX_W{1'b0}} : index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      index_reg <= {INDEX_W{1'b0}};
    end else if (out_valid) begin
      if (out_sb[WRC_SB_SOS]) begin
        index_reg <= 1;
      end else if (index_reg != {INDEX_W{1'b1}}) begin
        index_reg <= index_reg + 1'b1;
      end
    end
  end

  wire signed [WRC_FE_W-1:0] z0 = $signed(out_data[0*WRC_FE_W+:WRC_FE_W]);
  wire signed [WRC_FE_W-1:0] z1 = $signed(out_data[1*WRC_FE_W+:WRC_FE_W]);
  wire signed [WRC_FE_W-1:0] z2 = $signed(out_data[2*WRC_FE_W+:WRC_FE_W]);
  wire signed [WRC_FE_W-1:0] z3 = $signed(out_data[3*WRC_FE_W+:WRC_FE_W]);
  localparam SWING_EXT = SQUARE_W - WRC_FE_W;

  wire signed [SQUARE_W-1:0] swing0 = $signed(
      {{SWING_EXT{z0[WRC_FE_W-1]}}, z0}
  ) - $signed(
      {{SWING_EXT{z2[WRC_FE_W-1]}}, z2}
  );
  wire signed [SQUARE_W-1:0] swing1 = $signed(
      {{SWING_EXT{z1[WRC_FE_W-1]}}, z1}
  ) - $signed(
      {{SWING_EXT{z3[WRC_FE_W-1]}}, z3}
  );

  reg pre1_valid_reg;
  reg [WRC_SEQ_W-1:0] pre1_seq_reg;
  reg signed [SUM_W-1:0] pre1_sum_reg;
  reg [SQUARE_W-1:0] pre1_square0_reg;
  reg [SQUARE_W-1:0] pre1_square1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pre1_valid_reg <= 1'b0;
    end else begin
      pre1_valid_reg <= out_valid && (out_erase == {WRC_LANES{1'b0}}) &&
          (word_index < cfg_pre_words);
    end
  end

  always @(posedge clk) begin
    pre1_seq_reg <= out_sb[WRC_SB_SEQ_LSB+:WRC_SEQ_W];
    pre1_sum_reg <= $signed(
        {{2{z0[WRC_FE_W-1]}}, z0} + {{2{z1[WRC_FE_W-1]}}, z1} +
        {{2{z2[WRC_FE_W-1]}}, z2} + {{2{z3[WRC_FE_W-1]}}, z3}
    );
    pre1_square0_reg <= $unsigned(swing0 * swing0);
    pre1_square1_reg <= $unsigned(swing1 * swing1);
  end

  // preamble error, scaled deltas (E2)
  wire signed [PRE_AGC_W-1:0] pre_agc_error;

  assign pre_agc_error = $signed(
      {2'b00, agc_ref_use}
  ) - $signed(
      {2'b00, pre1_square0_reg} + {2'b00, pre1_square1_reg}
  );

  reg                        pre2_valid_reg;
  reg        [WRC_SEQ_W-1:0] pre2_seq_reg;
  reg signed [  DELTA_W-1:0] pre2_dc_delta_reg;
  reg signed [  DELTA_W-1:0] pre2_agc_delta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pre2_valid_reg <= 1'b0;
    end else begin
      pre2_valid_reg <= pre1_valid_reg;
    end
  end

  always @(posedge clk) begin
    pre2_seq_reg <= pre1_seq_reg;
    pre2_dc_delta_reg <= ($signed(
        {{(DELTA_W - SUM_W) {pre1_sum_reg[SUM_W-1]}}, pre1_sum_reg}
    ) <<< FRAC) >>> dc_pre_shift_use;
    pre2_agc_delta_reg <= ($signed(
        {{(DELTA_W - PRE_AGC_W) {pre_agc_error[PRE_AGC_W-1]}}, pre_agc_error}
    ) <<< FRAC) >>> agc_pre_shift_use;
  end

  // decision-directed error, input register (D1)
  reg                        dd1_valid_reg;
  reg        [WRC_SEQ_W-1:0] dd1_seq_reg;
  reg signed [ DD_SUM_W-1:0] dd_dc_error_reg;
  reg signed [ DD_SUM_W-1:0] dd_agc_error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dd1_valid_reg <= 1'b0;
    end else begin
      dd1_valid_reg <= dd_valid;
    end
  end

  always @(posedge clk) begin
    dd1_seq_reg      <= dd_seq;
    dd_dc_error_reg  <= $signed(dd_dc_error);
    dd_agc_error_reg <= $signed(dd_agc_error);
  end

  // decision-directed error, scaled deltas (D2)
  reg                        dd3_valid_reg;
  reg        [WRC_SEQ_W-1:0] dd3_seq_reg;
  reg signed [  DELTA_W-1:0] dd3_dc_delta_reg;
  reg signed [  DELTA_W-1:0] dd3_agc_delta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dd3_valid_reg <= 1'b0;
    end else begin
      dd3_valid_reg <= dd1_valid_reg;
    end
  end

  always @(posedge clk) begin
    dd3_seq_reg <= dd1_seq_reg;
    dd3_dc_delta_reg <= ($signed(
        {{(DELTA_W - DD_SUM_W) {dd_dc_error_reg[DD_SUM_W-1]}}, dd_dc_error_reg}
    ) <<< FRAC) >>> dc_dd_shift_use;
    dd3_agc_delta_reg <= ($signed(
        {{(DELTA_W - DD_SUM_W) {dd_agc_error_reg[DD_SUM_W-1]}}, dd_agc_error_reg}
    ) <<< FRAC) >>> agc_dd_shift_use;
  end

  // state update
  wire pre_pending;
  wire dd_pending;
  wire dc_step;
  wire agc_step;

  assign pre_pending = pre2_valid_reg && (pre2_seq_reg == seq_reg);
  assign dd_pending = dd3_valid_reg && (dd3_seq_reg == seq_reg);
  assign dc_step = open_reg && !close && !cfg_dc_freeze && !hold && (pre_pending || dd_pending);
  assign agc_step = open_reg && !close && !cfg_agc_freeze && !hold && (pre_pending || dd_pending);

  wire signed [DELTA_W-1:0] dc_delta;
  wire signed [DELTA_W-1:0] agc_delta;
  wire signed [  ACC_W-1:0] dc_sum;
  wire signed [  ACC_W-1:0] agc_sum;
  reg signed  [   DC_W-1:0] dc_next;
  reg         [  AGC_W-1:0] agc_next;

  assign dc_delta = pre_pending ? pre2_dc_delta_reg : dd3_dc_delta_reg;
  assign agc_delta = pre_pending ? pre2_agc_delta_reg : dd3_agc_delta_reg;
  assign dc_sum = $signed(
      {{(ACC_W - DC_W) {dc_reg[DC_W-1]}}, dc_reg}
  ) + $signed(
      {{(ACC_W - DELTA_W) {dc_delta[DELTA_W-1]}}, dc_delta}
  );
  assign agc_sum = $signed(
      {{(ACC_W - AGC_W) {1'b0}}, agc_reg}
  ) + $signed(
      {{(ACC_W - DELTA_W) {agc_delta[DELTA_W-1]}}, agc_delta}
  );

  always @(*) begin
    if (dc_sum > DC_MAX) begin
      dc_next = $signed(DC_MAX[DC_W-1:0]);
    end else if (dc_sum < DC_MIN) begin
      dc_next = $signed(DC_MIN[DC_W-1:0]);
    end else begin
      dc_next = $signed(dc_sum[DC_W-1:0]);
    end
    if (agc_sum > AGC_MAX) begin
      agc_next = AGC_MAX[AGC_W-1:0];
    end else if (agc_sum[ACC_W-1]) begin
      agc_next = {AGC_W{1'b0}};
    end else begin
      agc_next = agc_sum[AGC_W-1:0];
    end
  end

  wire signed [DC_W-1:0] dc_commit;

  assign dc_commit = $signed(
      {commit_offset_init[WRC_OFFSET_W-1], commit_offset_init, {FRAC{1'b0}}}
  ) + $signed(
      {{(DC_W - DC_FINE_W) {commit_dc_fine[DC_FINE_W-1]}}, commit_dc_fine}
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg          <= 1'b0;
      seq_reg           <= {WRC_SEQ_W{1'b0}};
      dc_reg            <= {DC_W{1'b0}};
      agc_reg           <= AGC_RESET;
      agc_ref_reg       <= {AGC_REF_W{1'b0}};
      dc_pre_shift_reg  <= {SHIFT_W{1'b0}};
      dc_dd_shift_reg   <= {SHIFT_W{1'b0}};
      agc_pre_shift_reg <= {SHIFT_W{1'b0}};
      agc_dd_shift_reg  <= {SHIFT_W{1'b0}};
    end else if (commit) begin
      open_reg          <= 1'b1;
      seq_reg           <= commit_seq;
      dc_reg            <= dc_commit;
      agc_reg           <= {commit_vga_init, {FRAC{1'b0}}};
      agc_ref_reg       <= commit_agc_ref;
      dc_pre_shift_reg  <= commit_dc_pre_shift;
      dc_dd_shift_reg   <= commit_dc_dd_shift;
      agc_pre_shift_reg <= commit_agc_pre_shift;
      agc_dd_shift_reg  <= commit_agc_dd_shift;
    end else begin
      if (close) begin
        open_reg <= 1'b0;
      end
      if (dc_step) begin
        dc_reg <= dc_next;
      end
      if (agc_step) begin
        agc_reg <= agc_next;
      end
    end
  end

  // write-back record
  reg                           wb_valid_reg;
  reg        [   WRC_SEQ_W-1:0] wb_seq_reg;
  reg        [   WRC_VGA_W-1:0] wb_vga_reg;
  reg        [WRC_OFFSET_W-1:0] wb_offset_reg;
  reg        [   DC_FINE_W-1:0] wb_dc_fine_reg;
  reg signed [          DC_W:0] fine_full;
  reg        [   DC_FINE_W-1:0] fine_now;

  always @(*) begin
    fine_full = $signed({dc_reg[DC_W-1], dc_reg}) -
        $signed({{(DC_W + 1 - WRC_OFFSET_W - FRAC) {offset_now[WRC_OFFSET_W-1]}}, offset_now,
                 {FRAC{1'b0}}});
    if (fine_full > FINE_MAX) begin
      fine_now = FINE_MAX[DC_FINE_W-1:0];
    end else if (fine_full < FINE_MIN) begin
      fine_now = FINE_MIN[DC_FINE_W-1:0];
    end else begin
      fine_now = fine_full[DC_FINE_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_reg <= 1'b0;
    end else begin
      wb_valid_reg <= close && open_reg && !commit;
    end
  end

  always @(posedge clk) begin
    if (close) begin
      wb_seq_reg     <= seq_reg;
      wb_vga_reg     <= vga_now;
      wb_offset_reg  <= $unsigned(offset_now);
      wb_dc_fine_reg <= fine_now;
    end
  end

  assign wb_valid   = wb_valid_reg;
  assign wb_seq     = wb_seq_reg;
  assign wb_vga     = wb_vga_reg;
  assign wb_offset  = wb_offset_reg;
  assign wb_dc_fine = wb_dc_fine_reg;

endmodule
