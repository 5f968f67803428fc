module wrc_ext_in_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        tready,
    input logic [ 2:0] state,
    input logic        ring_write,
    input logic [13:3] beat,
    input logic [10:0] ring_base,
    input logic [10:0] entries,
    input logic        loading,
    input logic        start,
    input logic        superseded,
    input logic        replay_end
);

  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_LOOKUP = 3'd1;
  localparam logic [2:0] STATE_WAIT = 3'd2;

  a_ready_reset :
  assert property (@(posedge clk) !rst_n |=> !tready)
  else $error("s_axis_ext: tready in the cycle after a reset cycle");

  a_no_accept_between :
  assert property (@(posedge clk) disable iff (!rst_n)
      state inside {STATE_IDLE, STATE_LOOKUP, STATE_WAIT} |-> !tready)
  else $error("wrc_ext_in: beat accepted before the packet was looked up");

  // a ring entry is never written over one that a window still needs
  a_ring_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_write |-> {2'b00, beat} < {2'b00, ring_base} + 13'd64)
  else $error("wrc_ext_in: ring entry %0d written with base %0d", beat, ring_base);

  a_entries_grow :
  assert property (@(posedge clk) disable iff (!rst_n)
      loading && !start && $past(loading) |-> entries >= $past(entries))
  else $error("wrc_ext_in: prior entries went back during a replay");

  a_start_not_superseded :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !superseded)
  else $error("wrc_ext_in: replay started on a slot that a new sector supersedes");

  a_one_replay :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !loading)
  else $error("wrc_ext_in: replay started while another loads");

  a_end_loading :
  assert property (@(posedge clk) disable iff (!rst_n) replay_end |-> loading)
  else $error("wrc_ext_in: replay end without a loading replay");

endmodule

bind wrc_ext_in wrc_ext_in_checker u_wrc_ext_in_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .tready    (s_axis_ext_tready),
    .state     (state_reg),
    .ring_write(ring_write),
    .beat      (beat_reg[13:3]),
    .ring_base (ring_base),
    .entries   (entries_reg),
    .loading   (loading_reg),
    .start     (start_now),
    .superseded(named_superseded),
    .replay_end(replay_end)
);
