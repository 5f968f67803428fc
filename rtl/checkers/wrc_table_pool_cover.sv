module wrc_table_pool_cover #(
    parameter int SETS = 16
) (
    input logic            clk,
    input logic            rst_n,
    input logic [SETS-1:0] used,
    input logic [SETS-1:0] pinned,
    input logic            take_valid
);

  // the detector chapter's worst case, with the sector format at its shortest
  localparam int LEVEL_W = $clog2(SETS + 1);
  localparam logic [LEVEL_W-1:0] MostInUse = LEVEL_W'(14);
  localparam logic [LEVEL_W-1:0] InFlight = LEVEL_W'(4);
  localparam logic [LEVEL_W-1:0] SlotsPinned = LEVEL_W'(3);
  localparam logic [LEVEL_W-1:0] TwoPinned = LEVEL_W'(2);

  logic [LEVEL_W-1:0] in_use;
  logic [LEVEL_W-1:0] pinned_count;
  always_comb begin
    in_use = '0;
    pinned_count = '0;
    for (int set = 0; set < SETS; set++) begin
      in_use += LEVEL_W'(used[set]);
      pinned_count += LEVEL_W'(pinned[set]);
    end
  end

  // two line sectors and two replays in flight
  c_four_sets_in_use :
  cover property (@(posedge clk) disable iff (!rst_n) in_use >= InFlight);

  // three line sectors in the detector at once, after an early abort
  c_three_unpinned_sets :
  cover property (@(posedge clk) disable iff (!rst_n) in_use - pinned_count >= SlotsPinned);
  c_most_sets_in_use :
  cover property (@(posedge clk) disable iff (!rst_n) in_use == MostInUse);
  c_three_pinned :
  cover property (@(posedge clk) disable iff (!rst_n) pinned_count == SlotsPinned);
  c_take_while_pinned :
  cover property (@(posedge clk) disable iff (!rst_n) take_valid && pinned_count >= TwoPinned);

endmodule

bind wrc_table_pool wrc_table_pool_cover #(
    .SETS(SETS)
) u_wrc_table_pool_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .used      (used_reg),
    .pinned    (pinned_reg),
    .take_valid(take_valid)
);
