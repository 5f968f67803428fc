module wrc_framer_cover #(
    parameter int CANDIDATES    = 8,
    parameter int GROUPS        = 4,
    parameter int GROUP_COUNT_W = 4,
    parameter int DISTANCE_W    = 6
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        count_valid,
    input logic [CANDIDATES*GROUPS*GROUP_COUNT_W-1:0] counts,
    input logic [                      DISTANCE_W-1:0] primary_threshold,
    input logic [                      DISTANCE_W-1:0] alternate_threshold,
    input logic [                                 3:0] primary_hit,
    input logic [                                 3:0] alternate_hit
);

  // candidate 2i+m is the mark ending at lane i, m = 0 primary, m = 1 alternate
  logic primary_at_threshold;
  logic alternate_at_threshold;
  logic primary_past_threshold;
  logic alternate_past_threshold;
  always_comb begin
    primary_at_threshold = 1'b0;
    alternate_at_threshold = 1'b0;
    primary_past_threshold = 1'b0;
    alternate_past_threshold = 1'b0;
    for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
      logic [DISTANCE_W-1:0] distance;
      distance = '0;
      for (int group = 0; group < GROUPS; group++) begin
        distance += DISTANCE_W'(counts[(candidate*GROUPS+group)*GROUP_COUNT_W+:GROUP_COUNT_W]);
      end
      if (candidate % 2 == 1) begin
        alternate_at_threshold |= distance == alternate_threshold;
        alternate_past_threshold |= distance == alternate_threshold + 1'b1;
      end else begin
        primary_at_threshold |= distance == primary_threshold;
        primary_past_threshold |= distance == primary_threshold + 1'b1;
      end
    end
  end

  c_primary_at_threshold :
  cover property (@(posedge clk) disable iff (!rst_n) count_valid && primary_at_threshold);
  c_primary_one_past_threshold :
  cover property (@(posedge clk) disable iff (!rst_n) count_valid && primary_past_threshold);
  c_alternate_at_threshold :
  cover property (@(posedge clk) disable iff (!rst_n) count_valid && alternate_at_threshold);
  c_alternate_one_past_threshold :
  cover property (@(posedge clk) disable iff (!rst_n) count_valid && alternate_past_threshold);
  c_alternate_hit_alone :
  cover property (@(posedge clk) disable iff (!rst_n) alternate_hit != 4'd0 && primary_hit == 4'd0);

endmodule

bind wrc_framer_search wrc_framer_cover #(
    .CANDIDATES   (CANDIDATES),
    .GROUPS       (GROUPS),
    .GROUP_COUNT_W(GROUP_COUNT_W),
    .DISTANCE_W   (DISTANCE_W)
) u_wrc_framer_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .count_valid        (count_valid_reg),
    .counts             (count_reg),
    .primary_threshold  (count_primary_threshold_reg),
    .alternate_threshold(count_alternate_threshold_reg),
    .primary_hit        (primary_hit_reg),
    .alternate_hit      (alternate_hit_reg)
);
