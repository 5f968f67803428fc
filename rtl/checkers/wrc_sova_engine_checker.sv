// the checkers of the engine's submodules share this file
/* verilator lint_off DECLFILENAME */
module wrc_sova_engine_checker #(
    parameter int TAG_W   = 8,
    parameter int TABLE_W = 1152
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_first,
    input logic             in_last,
    input logic [      1:0] in_emit,
    input logic [TAG_W-1:0] in_tag,
    input logic             out_valid,
    input logic             out_first,
    input logic             out_last,
    input logic [      1:0] out_emit,
    input logic [TAG_W-1:0] out_tag,
    input logic [     11:0] out_llr
);

  localparam int LATENCY = 37;
  localparam int SPAN_PAIRS = 23;
  localparam int MIN_WINDOW = SPAN_PAIRS + 1;
  localparam int LAYOUT_W = 8 * 48 + 32 * 24;
  localparam logic [5:0] LLR_FORBIDDEN = 6'b100000;

  logic [LATENCY-1:0] valid_line;
  logic [TAG_W+3:0] side_line[LATENCY];
  int line_filled;
  int window_pairs;
  int pairs_after_emit;
  logic window_open;

  initial begin
    assert (TABLE_W == LAYOUT_W)
    else $fatal(1, "wrc_sova_engine: TABLE_W %0d differs from the table layout", TABLE_W);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_pairs <= 0;
      pairs_after_emit <= 0;
      window_open <= 1'b0;
    end else if (in_valid) begin
      window_pairs <= in_first ? 1 : window_pairs + 1;
      pairs_after_emit <= (in_emit != 2'b00) ? 0 : pairs_after_emit + 1;
      window_open <= !in_last;
    end
  end

  // input rules of the bank
  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) window_open |-> in_valid)
  else $error("wrc_sova_engine: no pair inside an open window");

  a_window_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid && in_last) |-> (!in_first && window_pairs + 1 >= MIN_WINDOW))
  else $error("wrc_sova_engine: window shorter than %0d pairs", MIN_WINDOW);

  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n) (in_valid && !window_open) |-> in_first)
  else $error("wrc_sova_engine: pair outside a window");

  a_emit_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid && in_last) |-> (in_emit == 2'b00 && pairs_after_emit + 1 >= SPAN_PAIRS))
  else $error("wrc_sova_engine: emitted bit within %0d pairs of the window end", SPAN_PAIRS);

  // fixed delay, against a delay line of the checker's own
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_line  <= '0;
      line_filled <= 0;
    end else begin
      valid_line  <= {valid_line[LATENCY-2:0], in_valid};
      line_filled <= (line_filled < LATENCY) ? line_filled + 1 : LATENCY;
    end
    side_line[0] <= {in_first, in_last, in_emit, in_tag};
    for (int stage = 1; stage < LATENCY; stage++) side_line[stage] <= side_line[stage-1];
  end

  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_filled == LATENCY |-> out_valid == valid_line[LATENCY-1])
  else $error("wrc_sova_engine: out_valid is not in_valid delayed by %0d", LATENCY);

  a_flags_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (line_filled == LATENCY && out_valid) |->
      ({out_first, out_last, out_emit, out_tag} == side_line[LATENCY-1]))
  else $error("wrc_sova_engine: output flags are not the input flags delayed by %0d", LATENCY);

  a_llr_symmetric :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && out_emit[0]) |-> (out_llr[5:0] != LLR_FORBIDDEN))
  else $error("wrc_sova_engine: llr of -32 on bit 0");

  a_llr_symmetric_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && out_emit[1]) |-> (out_llr[11:6] != LLR_FORBIDDEN))
  else $error("wrc_sova_engine: llr of -32 on bit 1");

endmodule

module wrc_sova_acs_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        first_in,
    input logic        known_in,
    input logic [ 3:0] state_in,
    input logic [ 8:0] pair    [16][4],
    input logic [11:0] metric  [16],
    input logic [15:0] valid,
    input logic [ 1:0] selected[16]
);

  localparam int STATES = 16;
  localparam int MODULO = 4096;
  localparam int SPREAD_BOUND = 1020;
  localparam int GAP_BOUND = 1530;
  localparam int WRAP_LIMIT = 2048;

  // window start flags, aligned with the radix-4 sums
  logic first;
  logic known;
  logic [3:0] state;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first <= 1'b0;
      known <= 1'b0;
      state <= '0;
    end else begin
      first <= first_in;
      known <= known_in;
      state <= state_in;
    end
  end

  // reference metrics in true arithmetic, kept as an offset from base
  int                shadow         [STATES];
  logic [STATES-1:0] shadow_valid;
  int                base;

  int                source         [STATES];
  logic [STATES-1:0] source_valid;
  int                cand           [STATES] [4];
  logic              cand_valid     [STATES] [4];
  int                winner         [STATES];
  int                expected       [STATES];
  logic [STATES-1:0] expected_valid;
  int                worst_gap;
  int                lowest;
  int                highest;
  logic              metric_ok;
  logic              select_ok;

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      source[s] = first ? 0 : shadow[s];
      source_valid[s] = first ? (!known || int'(state) == s) : shadow_valid[s];
    end

    worst_gap = 0;
    select_ok = 1'b1;
    for (int s = 0; s < STATES; s++) begin
      winner[s] = -1;
      for (int j = 0; j < 4; j++) begin
        cand[s][j] = source[4*j+s/4] + int'(pair[s][j]);
        cand_valid[s][j] = source_valid[4*j+s/4];
        if (cand_valid[s][j] && (winner[s] < 0 || cand[s][j] < cand[s][winner[s]])) begin
          winner[s] = j;
        end
      end
      for (int j = 0; j < 4; j++) begin
        for (int i = 0; i < 4; i++) begin
          if (cand_valid[s][j] && cand_valid[s][i] && cand[s][j] - cand[s][i] > worst_gap) begin
            worst_gap = cand[s][j] - cand[s][i];
          end
        end
      end
      expected_valid[s] = winner[s] >= 0;
      expected[s] = expected_valid[s] ? cand[s][winner[s]] : 0;
      if (expected_valid[s] && int'(selected[s]) != winner[s]) select_ok = 1'b0;
    end

    lowest  = -1;
    highest = -1;
    for (int s = 0; s < STATES; s++) begin
      if (expected_valid[s]) begin
        if (lowest < 0 || expected[s] < lowest) lowest = expected[s];
        if (highest < 0 || expected[s] > highest) highest = expected[s];
      end
    end

    metric_ok = 1'b1;
    for (int s = 0; s < STATES; s++) begin
      if (shadow_valid[s] && int'(metric[s]) != (shadow[s] + base) % MODULO) metric_ok = 1'b0;
    end
    if (valid != shadow_valid) metric_ok = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < STATES; s++) shadow[s] <= 0;
      shadow_valid <= '1;
      base <= 0;
    end else begin
      for (int s = 0; s < STATES; s++) shadow[s] <= expected[s] - lowest;
      shadow_valid <= expected_valid;
      // a window start restarts the metrics from zero, so the offset restarts too
      base <= ((first ? 0 : base) + lowest) % MODULO;
    end
  end

  a_metric_match :
  assert property (@(posedge clk) disable iff (!rst_n) metric_ok)
  else $error("wrc_sova_acs: path metrics differ from the reference compare-select");

  a_select_match :
  assert property (@(posedge clk) disable iff (!rst_n) select_ok)
  else $error("wrc_sova_acs: survivor choice differs from the reference compare-select");

  a_candidate_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      worst_gap <= GAP_BOUND && worst_gap < WRAP_LIMIT)
  else $error("wrc_sova_acs: candidates differ by %0d", worst_gap);

  a_spread :
  assert property (@(posedge clk) disable iff (!rst_n) highest - lowest <= SPREAD_BOUND)
  else $error("wrc_sova_acs: path metric spread %0d", highest - lowest);

endmodule

module wrc_sova_tables_checker (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic busy,
    input logic done
);

  localparam int DONE_DELAY = 37;

  a_done_delay :
  assert property (@(posedge clk) disable iff (!rst_n) (start && !busy) |-> ##DONE_DELAY done)
  else $error("wrc_sova_tables: done not %0d cycles after start", DONE_DELAY);

  a_busy_between :
  assert property (@(posedge clk) disable iff (!rst_n)
      (start && !busy) |=> busy [* (DONE_DELAY - 1)] ##1 !busy)
  else $error("wrc_sova_tables: busy not held until done");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done)
  else $error("wrc_sova_tables: done longer than one cycle");

  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({busy, done}))
  else $error("wrc_sova_tables: unknown busy or done");

endmodule

bind wrc_sova_engine wrc_sova_engine_checker #(
    .TAG_W  (TAG_W),
    .TABLE_W(TABLE_W)
) u_wrc_sova_engine_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_first (in_first),
    .in_last  (in_last),
    .in_emit  (in_emit),
    .in_tag   (in_tag),
    .out_valid(out_valid),
    .out_first(out_first),
    .out_last (out_last),
    .out_emit (out_emit),
    .out_tag  (out_tag),
    .out_llr  (out_llr)
);

bind wrc_sova_acs wrc_sova_acs_checker u_wrc_sova_acs_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .first_in(branch_first),
    .known_in(branch_known),
    .state_in(branch_state),
    .pair    (pair_reg),
    .metric  (result_reg),
    .valid   (result_valid_reg),
    .selected(select_next)
);

bind wrc_sova_tables wrc_sova_tables_checker u_wrc_sova_tables_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .start(start),
    .busy (busy),
    .done (done)
);
