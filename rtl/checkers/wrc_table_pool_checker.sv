module wrc_table_pool_checker #(
    parameter int SETS  = 16,
    parameter int REF_W = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  alloc_ok,
    input logic                  take_valid,
    input logic [      SETS-1:0] used,
    input logic [SETS*REF_W-1:0] refs,
    input logic [SETS*REF_W-1:0] refs_next,
    input logic                  derive_busy
);

  // the pool is sized so that the sector format never exhausts it
  a_pool_not_exhausted :
  assert property (@(posedge clk) disable iff (!rst_n) used != {SETS{1'b1}})
  else $error("wrc_table_pool: every table set is in use");

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> $past(alloc_ok))
  else $error("wrc_table_pool: set taken that was not offered");

  a_one_derivation :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> !derive_busy)
  else $error("wrc_table_pool: set taken while a derivation runs");

  generate
    for (genvar set = 0; set < SETS; set++) begin : g_set
      a_refs_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(refs[set*REF_W+:REF_W] == '1 && refs_next[set*REF_W+:REF_W] == '0) &&
          !(refs[set*REF_W+:REF_W] == '0 && refs_next[set*REF_W+:REF_W] == '1))
      else $error("wrc_table_pool: reference count of set %0d wrapped", set);

      a_refs_only_used :
      assert property (@(posedge clk) disable iff (!rst_n)
          !used[set] |-> refs[set*REF_W+:REF_W] == '0)
      else $error("wrc_table_pool: free set %0d still referenced", set);
    end
  endgenerate

endmodule

bind wrc_table_pool wrc_table_pool_checker #(
    .SETS (SETS),
    .REF_W(REF_W)
) u_wrc_table_pool_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc_ok   (alloc_ok),
    .take_valid (take_valid),
    .used       (used_reg),
    .refs       (refs_reg),
    .refs_next  (refs_next),
    .derive_busy(derive_busy)
);
