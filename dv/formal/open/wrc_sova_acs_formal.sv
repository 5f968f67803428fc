module wrc_sova_acs_formal (
    input logic         clk,
    input logic         branch_first,
    input logic         branch_known,
    input logic [  3:0] branch_state,
    input logic [255:0] branch_early,
    input logic [255:0] branch_late
);

  localparam int BRANCH_W = 8;
  localparam int METRIC_W = 12;

  // spread 4B, candidates 6B for a per-bit metric capped at B
  localparam int STATES = 16;
  localparam int CANDIDATES = 4;
  localparam int BRANCH_MAX = (1 << BRANCH_W) - 1;
  localparam int SPREAD_BOUND = 4 * BRANCH_MAX;
  localparam int GAP_BOUND = 6 * BRANCH_MAX;
  localparam int PAIR_MAX = 2 * BRANCH_MAX;
  localparam int WRAP_LIMIT = 1 << (METRIC_W - 1);

  logic [1:0] boot = 2'd0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (boot != 2'd2) boot <= boot + 2'd1;
  end
  assign rst_n = (boot == 2'd2);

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

  // metrics of valid states, compared as 12-bit modulo differences
  logic [METRIC_W-1:0] metric[STATES];
  logic [STATES-1:0] valid;
  logic [BRANCH_W:0] pair[STATES][CANDIDATES];
  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      metric[s] = dut.metric_reg[s];
      for (int j = 0; j < CANDIDATES; j++) begin
        pair[s][j] = dut.pair_reg[s][j];
      end
    end
    valid = dut.valid_reg;
  end

  function automatic logic close_to(input logic [METRIC_W-1:0] a, input logic [METRIC_W-1:0] b,
                                    input int bound);
    logic [METRIC_W-1:0] difference;
    difference = a - b;
    return ($signed(difference) <= bound) && ($signed(difference) >= -bound);
  endfunction

  // states of one class (equal s / 4) come from the same four predecessors, so they stay within
  // one radix-4 sum of each other and share validity, except right after a known start
  logic spread_ok;
  logic gap_ok;
  logic pair_ok;
  logic class_ok;
  logic one_valid;
  logic [METRIC_W-1:0] cand[CANDIDATES];
  always_comb begin
    spread_ok = 1'b1;
    for (int a = 0; a < STATES; a++) begin
      for (int b = a + 1; b < STATES; b++) begin
        if (valid[a] && valid[b] && !close_to(metric[a], metric[b], SPREAD_BOUND)) spread_ok = 1'b0;
      end
    end
    class_ok  = 1'b1;
    one_valid = $countones(valid) == 1;
    for (int a = 0; a < STATES; a++) begin
      for (int b = a + 1; b < STATES; b++) begin
        if (a / 4 == b / 4) begin
          if (valid[a] && valid[b] && !close_to(metric[a], metric[b], PAIR_MAX)) class_ok = 1'b0;
          if (valid[a] != valid[b] && !one_valid) class_ok = 1'b0;
        end
      end
    end
    gap_ok  = 1'b1;
    pair_ok = 1'b1;
    for (int s = 0; s < STATES; s++) begin
      for (int j = 0; j < CANDIDATES; j++) begin
        cand[j] = metric[4*j+s/4] + METRIC_W'(pair[s][j]);
        if (int'(pair[s][j]) > PAIR_MAX) pair_ok = 1'b0;
      end
      for (int j = 0; j < CANDIDATES; j++) begin
        for (int i = j + 1; i < CANDIDATES; i++) begin
          if (valid[4*j+s/4] && valid[4*i+s/4] && !close_to(cand[j], cand[i], GAP_BOUND)) gap_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_pair_max : assert (pair_ok);
      a_class : assert (class_ok);
      a_candidate_gap : assert (gap_ok);
      a_spread : assert (spread_ok);
      a_window : assert (GAP_BOUND < WRAP_LIMIT);
    end
  end

endmodule
