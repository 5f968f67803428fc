module wrc_sova_acs (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         branch_first,
    input  wire         branch_known,
    input  wire [  3:0] branch_state,
    input  wire [255:0] branch_early,
    input  wire [255:0] branch_late,
    output wire [ 31:0] select,
    output wire [447:0] delta,
    output wire [  3:0] best_state
);

  localparam STATES = 16;
  localparam STATE_W = 4;
  localparam CANDIDATES = 4;
  localparam BRANCH_W = 8;
  localparam PAIR_W = 9;
  localparam METRIC_W = 12;
  localparam REL_W = 7;
  localparam [REL_W-1:0] REL_MAX = 7'd127;

  integer                  s;
  integer                  j;
  integer                  i;
  integer                  node;

  // radix-4 branch sums
  reg     [    PAIR_W-1:0] pair_reg         [    0:STATES-1] [0:CANDIDATES-1];
  reg     [    PAIR_W-1:0] pair_next        [    0:STATES-1] [0:CANDIDATES-1];

  // path metrics and add-compare-select
  reg     [  METRIC_W-1:0] metric_reg       [    0:STATES-1];
  reg     [  METRIC_W-1:0] metric_next      [    0:STATES-1];
  reg     [    STATES-1:0] valid_reg;
  reg     [    STATES-1:0] valid_next;
  reg     [    STATES-1:0] start_valid;
  reg     [  METRIC_W-1:0] result_reg       [    0:STATES-1];
  reg     [    STATES-1:0] result_valid_reg;
  reg     [CANDIDATES-1:0] picks;
  reg     [  METRIC_W-1:0] cand             [    0:STATES-1] [0:CANDIDATES-1];
  reg     [CANDIDATES-1:0] cand_valid       [    0:STATES-1];
  reg     [CANDIDATES-1:0] wins;
  reg     [  METRIC_W-1:0] difference;
  reg                      less             [0:CANDIDATES-1] [0:CANDIDATES-1];
  reg     [           1:0] select_next      [    0:STATES-1];

  // candidates kept for the metric differences
  reg     [  METRIC_W-1:0] cand_reg         [    0:STATES-1] [0:CANDIDATES-1];
  reg     [CANDIDATES-1:0] cand_valid_reg   [    0:STATES-1];
  reg     [           1:0] select_reg       [    0:STATES-1];

  reg     [     REL_W-1:0] delta_reg        [    0:STATES-1] [0:CANDIDATES-1];
  reg     [     REL_W-1:0] delta_next       [    0:STATES-1] [0:CANDIDATES-1];
  reg     [           1:0] select_d_reg     [    0:STATES-1];
  reg     [  METRIC_W-1:0] gap;

  // best state over two cycles, entries are {valid, index, metric}
  localparam ENTRY_W = 1 + STATE_W + METRIC_W;

  reg [ENTRY_W-1:0] quarter_reg [       0:3];
  reg [ENTRY_W-1:0] quarter_next[       0:3];
  reg [ENTRY_W-1:0] entry       [0:STATES-1];
  reg [STATE_W-1:0] best_reg;
  // only the index of the final entry is kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ENTRY_W-1:0] best_next;
  /* verilator lint_on UNUSEDSIGNAL */

  // the upper entry wins only when strictly better, so the lower index wins a tie
  function [ENTRY_W-1:0] choose;
    input [ENTRY_W-1:0] lower;
    input [ENTRY_W-1:0] upper;
    reg [METRIC_W-1:0] diff;
    reg lower_valid;
    reg upper_valid;
    begin
      lower_valid = lower[ENTRY_W-1];
      upper_valid = upper[ENTRY_W-1];
      diff = upper[METRIC_W-1:0] - lower[METRIC_W-1:0];
      if ((upper_valid & ~lower_valid) | ((upper_valid == lower_valid) & diff[METRIC_W-1])) begin
        choose = upper;
      end else begin
        choose = lower;
      end
    end
  endfunction

  // radix-4 sum, predecessor 4j + s[3:2]
  always @(*) begin
    for (s = 0; s < STATES; s = s + 1) begin
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        pair_next[s][j] = {1'b0, branch_early[(8*j+s/2)*BRANCH_W+:BRANCH_W]} +
            {1'b0, branch_late[(16*(j%2)+s)*BRANCH_W+:BRANCH_W]};
      end
    end
  end

  // cleared so that the metric bound holds from the first cycle after reset
  always @(posedge clk) begin
    for (s = 0; s < STATES; s = s + 1) begin
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        if (!rst_n) begin
          pair_reg[s][j] <= {PAIR_W{1'b0}};
        end else begin
          pair_reg[s][j] <= pair_next[s][j];
        end
      end
    end
  end

  // add-compare-select
  always @(*) begin
    for (s = 0; s < STATES; s = s + 1) begin
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        cand[s][j] = metric_reg[4*j+s/4] + {{(METRIC_W - PAIR_W) {1'b0}}, pair_reg[s][j]};
        cand_valid[s][j] = valid_reg[4*j+s/4];
      end

      // one carry chain per compare, with the two candidate sums folded in
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        for (i = 0; i < CANDIDATES; i = i + 1) begin
          difference = metric_reg[4*j+s/4] + {{(METRIC_W - PAIR_W) {1'b0}}, pair_reg[s][j]} -
              metric_reg[4*i+s/4] - {{(METRIC_W - PAIR_W) {1'b0}}, pair_reg[s][i]};
          less[j][i] = difference[METRIC_W-1];
        end
      end

      // lowest candidate wins a tie
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        wins[j] = 1'b1;
        for (i = 0; i < CANDIDATES; i = i + 1) begin
          if (i < j) begin
            wins[j] = wins[j] & ((cand_valid[s][j] & ~cand_valid[s][i]) |
                                 ((cand_valid[s][j] == cand_valid[s][i]) & less[j][i]));
          end else if (i > j) begin
            wins[j] = wins[j] & ((cand_valid[s][j] & ~cand_valid[s][i]) |
                                 ((cand_valid[s][j] == cand_valid[s][i]) & ~less[i][j]));
          end
        end
      end

      // a state with only invalid candidates may see no single winner, which is harmless
      picks[0] = wins[0];
      picks[1] = wins[1] & ~wins[0];
      picks[2] = wins[2] & ~wins[1] & ~wins[0];
      picks[3] = ~wins[2] & ~wins[1] & ~wins[0];
      select_next[s] = {picks[3] | picks[2], picks[3] | picks[1]};
      metric_next[s] = {METRIC_W{1'b0}};
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        metric_next[s] = metric_next[s] | (cand[s][j] & {METRIC_W{picks[j]}});
      end
      valid_next[s] = |cand_valid[s];
    end
  end

  // a window restarts at the register input, so the start flag stays out of the loop
  always @(*) begin
    for (s = 0; s < STATES; s = s + 1) begin
      start_valid[s] = ~branch_known | (branch_state == s[STATE_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {STATES{1'b1}};
      for (s = 0; s < STATES; s = s + 1) begin
        metric_reg[s] <= {METRIC_W{1'b0}};
      end
    end else if (branch_first) begin
      valid_reg <= start_valid;
      for (s = 0; s < STATES; s = s + 1) begin
        metric_reg[s] <= {METRIC_W{1'b0}};
      end
    end else begin
      valid_reg <= valid_next;
      for (s = 0; s < STATES; s = s + 1) begin
        metric_reg[s] <= metric_next[s];
      end
    end
  end

  // metrics after every update, for the best-state search
  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid_reg <= {STATES{1'b1}};
      for (s = 0; s < STATES; s = s + 1) begin
        result_reg[s] <= {METRIC_W{1'b0}};
      end
    end else begin
      result_valid_reg <= valid_next;
      for (s = 0; s < STATES; s = s + 1) begin
        result_reg[s] <= metric_next[s];
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < STATES; s = s + 1) begin
      select_reg[s] <= select_next[s];
      cand_valid_reg[s] <= cand_valid[s];
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        cand_reg[s][j] <= cand[s][j];
      end
    end
  end

  // metric differences to the winner, limited to the reliability range
  always @(*) begin
    for (s = 0; s < STATES; s = s + 1) begin
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        gap = cand_reg[s][j] - cand_reg[s][select_reg[s]];
        if (~cand_valid_reg[s][j] | (|gap[METRIC_W-1:REL_W])) begin
          delta_next[s][j] = REL_MAX;
        end else begin
          delta_next[s][j] = gap[REL_W-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < STATES; s = s + 1) begin
      select_d_reg[s] <= select_reg[s];
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        delta_reg[s][j] <= delta_next[s][j];
      end
    end
  end

  // best state: 16 to 4, then 4 to 1
  always @(*) begin
    for (s = 0; s < STATES; s = s + 1) begin
      entry[s] = {result_valid_reg[s], s[STATE_W-1:0], result_reg[s]};
    end
    for (node = 0; node < 4; node = node + 1) begin
      quarter_next[node] =
          choose(choose(entry[4*node], entry[4*node+1]), choose(entry[4*node+2], entry[4*node+3]));
    end
    best_next =
        choose(choose(quarter_reg[0], quarter_reg[1]), choose(quarter_reg[2], quarter_reg[3]));
  end

  always @(posedge clk) begin
    for (node = 0; node < 4; node = node + 1) begin
      quarter_reg[node] <= quarter_next[node];
    end
    best_reg <= best_next[METRIC_W+STATE_W-1:METRIC_W];
  end

  genvar g;
  genvar h;
  generate
    for (g = 0; g < STATES; g = g + 1) begin : g_out
      assign select[2*g+:2] = select_d_reg[g];
      for (h = 0; h < CANDIDATES; h = h + 1) begin : g_delta
        assign delta[(CANDIDATES*g+h)*REL_W+:REL_W] = delta_reg[g][h];
      end
    end
  endgenerate

  assign best_state = best_reg;

endmodule
