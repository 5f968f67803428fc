module wrc_sova_bm_cover (
    input logic         clk,
    input logic         rst_n,
    input logic         pair_known,
    input logic [ 15:0] pair_sample,
    input logic [ 11:0] pair_prior,
    input logic         branch_known,
    input logic [255:0] branch_early,
    input logic [255:0] branch_late
);

  localparam int BRANCHES = 32;
  localparam logic [7:0] BRANCH_MAX = 8'd255;
  localparam logic [5:0] PRIOR_MAX = 6'sd31;
  localparam logic [5:0] PRIOR_MIN = -6'sd31;

  logic capped;
  always_comb begin
    capped = 1'b0;
    for (int branch = 0; branch < BRANCHES; branch++) begin
      capped |= branch_early[8*branch+:8] == BRANCH_MAX || branch_late[8*branch+:8] == BRANCH_MAX;
    end
  end

  logic prior_extreme;
  assign prior_extreme = pair_known && (pair_prior[5:0] == PRIOR_MAX || pair_prior[5:0] == PRIOR_MIN ||
      pair_prior[11:6] == PRIOR_MAX || pair_prior[11:6] == PRIOR_MIN);

  // an erased sample, which adds no channel metric
  c_erased_sample :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair_known && (pair_sample[7:0] == 8'h80 || pair_sample[15:8] == 8'h80));

  // a branch metric at its cap, and one while the largest priors pass the engine
  c_branch_capped :
  cover property (@(posedge clk) disable iff (!rst_n) branch_known && capped);
  c_prior_extreme :
  cover property (@(posedge clk) disable iff (!rst_n) prior_extreme);
  c_capped_with_extreme_prior :
  cover property (@(posedge clk) disable iff (!rst_n) prior_extreme ##[1:4] branch_known && capped);

endmodule

bind wrc_sova_bm wrc_sova_bm_cover u_wrc_sova_bm_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .pair_known  (pair_known),
    .pair_sample (pair_sample),
    .pair_prior  (pair_prior),
    .branch_known(branch_known),
    .branch_early(branch_early),
    .branch_late (branch_late)
);
