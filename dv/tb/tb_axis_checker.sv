module tb_axis_checker #(
    parameter string NAME          = "axis",
    parameter bit    DUT_IS_SOURCE = 1'b1,
    parameter bit    LENGTH_FLAG   = 1'b0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        tvalid,
    input logic        tready,
    input logic [31:0] tdata,
    input logic [ 3:0] tkeep,
    input logic        tlast,
    input logic [15:0] tuser
);

  logic       in_packet;
  logic [7:0] packet_tag;
  logic       past_reset = 1'b0;
  logic       reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n) begin
      in_packet  <= 1'b0;
      past_reset <= 1'b1;
    end else if (tvalid && tready) begin
      in_packet  <= !tlast;
      packet_tag <= tuser[7:0];
    end
  end

  function automatic bit lanes_ok(input logic [31:0] data, input logic [3:0] keep);
    for (int i = 0; i < 4; i++) begin
      if (keep[i]) begin
        if (!(data[8*i+5+:3] inside {3'b000, 3'b111})) return 1'b0;
        if (data[8*i+:8] == 8'he0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // no transfer while in reset
  if (DUT_IS_SOURCE) begin : g_source
    a_reset_quiet :
    assert property (@(posedge clk) past_reset && !rst_n |-> !tvalid)
    else $error("%s: tvalid high while rst_n is low", NAME);
  end else begin : g_sink
    // tready of a sink is a register, so it follows one edge into the reset
    a_reset_quiet :
    assert property (@(posedge clk) past_reset && !rst_n && reset_seen |-> !tready)
    else $error("%s: tready high while rst_n is low", NAME);
  end

  // handshake
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) past_reset |-> !$isunknown({tvalid, tready}))
  else $error("%s: unknown tvalid or tready", NAME);

  a_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
      {tdata, tkeep, tlast, tuser}
  ))
  else $error("%s: unknown payload on a valid beat", NAME);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      {tdata, tkeep, tlast, tuser}
  ))
  else $error("%s: beat changed or withdrawn before tready", NAME);

  // beat format
  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |-> tkeep == 4'hf)
  else $error("%s: tkeep 0x%h on a beat without tlast", NAME, tkeep);

  a_keep_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    tvalid && tlast |-> tkeep inside {4'h1, 4'h3, 4'h7, 4'hf})
  else $error("%s: tkeep 0x%h on the last beat", NAME, tkeep);

  // a prior byte may take any value, because the extrinsic input saturates it
  if (DUT_IS_SOURCE) begin : g_lanes
    a_lanes :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> lanes_ok(tdata, tkeep))
    else $error("%s: lane not a sign-extended llr in -31..31 (tdata 0x%h)", NAME, tdata);
  end

  a_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !tuser[15])
  else $error("%s: reserved tuser bit set", NAME);

  a_last_flags :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |-> tuser[14:12] == 3'b000)
  else $error("%s: abort, overflow or length flag on a beat without tlast", NAME);

  if (!LENGTH_FLAG) begin : g_no_length
    a_no_length :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !tuser[14])
    else $error("%s: length error flag on a stream that has none", NAME);
  end

  a_tag_constant :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && in_packet |-> tuser[7:0] == packet_tag)
  else $error("%s: tag changed inside a packet", NAME);

endmodule
