module wrc_sova_acs_step_formal #(
    parameter int FIRST  = 0,
    parameter int SECOND = 1,
    parameter int CHECK  = 0
) (
    input logic         clk,
    input logic         rst_n,
    input logic         branch_first,
    input logic         branch_known,
    input logic [  3:0] branch_state,
    input logic [255:0] branch_early,
    input logic [255:0] branch_late
);

  localparam int BRANCH_W = 8;
  localparam int METRIC_W = 12;
  localparam int STATES = 16;
  localparam int CANDIDATES = 4;
  localparam int BRANCH_MAX = (1 << BRANCH_W) - 1;
  localparam int SPREAD_BOUND = 4 * BRANCH_MAX;
  localparam int PAIR_MAX = 2 * BRANCH_MAX;
  localparam int FIRST_CLASS = FIRST / 4;
  localparam int SECOND_CLASS = SECOND / 4;

  // check kinds
  localparam int PAIR = 0;
  localparam int RESET = 1;
  localparam int START = 2;
  localparam int UPDATE = 3;
  localparam int GAP = 4;
  localparam int GAP_BOUND = 6 * BRANCH_MAX;
  localparam int WRAP_LIMIT = 1 << (METRIC_W - 1);

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  wrc_sova_acs dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .branch_first(branch_first),
      .branch_known(branch_known),
      .branch_state(branch_state),
      .branch_early(branch_early),
      .branch_late (branch_late),
      .select      (),
      .delta       (),
      .best_state  ()
  );

  function automatic logic close_to(input logic [METRIC_W-1:0] a, input logic [METRIC_W-1:0] b,
                                    input int bound);
    logic [METRIC_W-1:0] difference;
    difference = a - b;
    return ($signed(difference) <= bound) && ($signed(difference) >= -bound);
  endfunction

  function automatic logic related(input int a, input int b);
    logic [METRIC_W-1:0] metric_a;
    logic [METRIC_W-1:0] metric_b;
    logic one_valid;
    metric_a  = dut.metric_reg[a];
    metric_b  = dut.metric_reg[b];
    one_valid = $countones(dut.valid_reg) == 1;
    if (a / 4 == b / 4 && dut.valid_reg[a] != dut.valid_reg[b] && !one_valid) return 1'b0;
    if (!dut.valid_reg[a] || !dut.valid_reg[b]) return 1'b1;
    return close_to(metric_a, metric_b, (a / 4 == b / 4) ? PAIR_MAX : SPREAD_BOUND);
  endfunction

  function automatic logic bounded(input int s);
    for (int j = 0; j < CANDIDATES; j++) begin
      if (int'(dut.pair_reg[s][j]) > PAIR_MAX) return 1'b0;
    end
    return 1'b1;
  endfunction

  // every state pair among the predecessors of both classes
  logic before_ok;
  always_comb begin
    before_ok = 1'b1;
    for (int a = 0; a < STATES; a++) begin
      for (int b = a + 1; b < STATES; b++) begin
        if ((a % 4 == FIRST_CLASS || a % 4 == SECOND_CLASS) &&
            (b % 4 == FIRST_CLASS || b % 4 == SECOND_CLASS) && !related(a, b)) begin
          before_ok = 1'b0;
        end
      end
    end
    for (int s = 0; s < STATES; s++) begin
      if (s / 4 == FIRST_CLASS || s / 4 == SECOND_CLASS) begin
        if (!bounded(s)) before_ok = 1'b0;
      end
    end
  end

  logic after_ok;
  logic update_ok;
  always_comb begin
    after_ok = 1'b1;
    for (int a = 0; a < STATES; a++) begin
      for (int b = a + 1; b < STATES; b++) begin
        if (!related(a, b)) after_ok = 1'b0;
      end
    end
    for (int s = 0; s < STATES; s++) begin
      if (!bounded(s)) after_ok = 1'b0;
    end
  end

  // next metrics of the pair, straight from the compare
  logic pair_ok;
  always_comb begin
    pair_ok = 1'b1;
    if (dut.valid_next[FIRST] && dut.valid_next[SECOND] &&
        !close_to(dut.metric_next[FIRST], dut.metric_next[SECOND],
                  FIRST_CLASS == SECOND_CLASS ? PAIR_MAX : SPREAD_BOUND)) begin
      pair_ok = 1'b0;
    end
  end

  // candidates of the first state, all from the predecessors of its class
  logic gap_ok;
  always_comb begin
    gap_ok = GAP_BOUND < WRAP_LIMIT;
    for (int j = 0; j < CANDIDATES; j++) begin
      for (int i = j + 1; i < CANDIDATES; i++) begin
        if (dut.cand_valid[FIRST][j] && dut.cand_valid[FIRST][i] &&
            !close_to(dut.cand[FIRST][j], dut.cand[FIRST][i], GAP_BOUND)) begin
          gap_ok = 1'b0;
        end
      end
    end
  end

  logic [METRIC_W-1:0] expected_metric[STATES];
  logic [STATES-1:0] expected_valid;
  always_ff @(posedge clk) begin
    for (int s = 0; s < STATES; s++) expected_metric[s] <= dut.metric_next[s];
    expected_valid <= dut.valid_next;
  end

  always_comb begin
    update_ok = dut.valid_reg == expected_valid;
    for (int s = 0; s < STATES; s++) begin
      if (dut.metric_reg[s] != expected_metric[s]) update_ok = 1'b0;
      if (!bounded(s)) update_ok = 1'b0;
    end
    for (int a = 0; a < STATES; a++) begin
      for (int b = a + 1; b < STATES; b++) begin
        if (a / 4 == b / 4 && dut.valid_reg[a] != dut.valid_reg[b] &&
            $countones(dut.valid_reg) != 1) begin
          update_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (CHECK == PAIR) begin
      if (first) begin
        assume (before_ok);
        a_pair : assert (pair_ok);
      end
    end else if (CHECK == GAP) begin
      if (first) begin
        assume (before_ok);
        a_candidate_gap : assert (gap_ok);
      end
    end else if (first) begin
      if (CHECK == RESET) assume (!rst_n);
      if (CHECK == START) assume (rst_n && branch_first);
      if (CHECK == UPDATE) assume (rst_n && !branch_first && after_ok);
    end else if (CHECK == UPDATE) begin
      a_update : assert (update_ok);
    end else begin
      a_after : assert (after_ok);
    end
  end

endmodule
