module wrc_table_pool_checker #(
    parameter int ENGINES = 4,
    parameter int SETS    = 16,
    parameter int SET_W   = 4,
    parameter int REF_W   = 4,
    parameter int TABLE_W = 1152
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  alloc_ok,
    input logic                  take_valid,
    input logic [      SETS-1:0] used,
    input logic [      SETS-1:0] ready,
    input logic [SETS*REF_W-1:0] refs,
    input logic [SETS*REF_W-1:0] refs_next,
    input logic                  derive_busy,
    input logic                  derive_done,
    input logic [   TABLE_W-1:0] derived,
    input logic                  write_high,
    input logic [     SET_W-1:0] deriving_set,
    input logic [   ENGINES-1:0] start_grant,
    input logic [     SET_W-1:0] granted_set,
    input logic                  table_read,
    input logic [     SET_W-1:0] table_set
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

  // both halves are written from one finished derivation
  logic               done_before;
  logic [TABLE_W-1:0] derived_before;
  logic [  SET_W-1:0] deriving_set_before;
  always_ff @(posedge clk) begin
    done_before <= derive_done;
    derived_before <= derived;
    deriving_set_before <= deriving_set;
  end

  a_high_half_stable :
  assert property (@(posedge clk) disable iff (!rst_n) write_high |->
      done_before && derived == derived_before && deriving_set == deriving_set_before)
  else $error("wrc_table_pool: derived set changed before its high half was written");

  // one read port, low half in the grant cycle and high half in the next unless a reset cuts in
  a_read_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n) table_read == ($past(
      |start_grant
  ) && $past(
      rst_n
  )))
  else $error("wrc_table_pool: table read does not follow its grant");

  logic [SET_W-1:0] granted_before;
  always_ff @(posedge clk) granted_before <= granted_set;

  a_read_set :
  assert property (@(posedge clk) disable iff (!rst_n) table_read |-> table_set == granted_before)
  else $error("wrc_table_pool: high half read from another set than the low half");

  a_read_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(table_read && |start_grant))
  else $error("wrc_table_pool: grant in the cycle of a high-half read");

  a_read_ready :
  assert property (@(posedge clk) disable iff (!rst_n) |start_grant |->
      used[granted_set] && ready[granted_set])
  else $error("wrc_table_pool: set %0d read before it was derived", granted_set);

  a_low_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) |start_grant |->
      !(derive_done && deriving_set == granted_set))
  else $error("wrc_table_pool: low half of set %0d read while it is written", granted_set);

  a_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) table_read |->
      !(write_high && deriving_set == table_set))
  else $error("wrc_table_pool: high half of set %0d read while it is written", table_set);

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
    .ENGINES(ENGINES),
    .SETS   (SETS),
    .SET_W  (SET_W),
    .REF_W  (REF_W),
    .TABLE_W(TABLE_W)
) u_wrc_table_pool_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .alloc_ok    (alloc_ok),
    .take_valid  (take_valid),
    .used        (used_reg),
    .ready       (ready_reg),
    .refs        (refs_reg),
    .refs_next   (refs_next),
    .derive_busy (derive_busy),
    .derive_done (derive_done),
    .derived     (derived),
    .write_high  (write_high_reg),
    .deriving_set(deriving_set_reg),
    .start_grant (start_grant),
    .granted_set (granted_set),
    .table_read  (table_read),
    .table_set   (table_set)
);
