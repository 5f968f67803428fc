module wrc_llr_axis_checker #(
    parameter bit REPLAY = 1'b0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        tvalid,
    input logic        tready,
    input logic [31:0] tdata,
    input logic [ 3:0] tkeep,
    input logic        tlast,
    input logic [15:0] tuser,
    input logic [15:0] codeword_bits
);

  localparam int TagLsb = 0;
  localparam int EraseLsb = 8;
  localparam int Abort = 12;
  localparam int Overflow = 13;
  localparam int LengthError = 14;
  localparam int Reserved = 15;

  logic              in_packet;
  logic        [7:0] packet_tag;
  int unsigned       packet_bits;
  int unsigned       packets;
  int unsigned       beats;
  int unsigned       violations;

  wire               handshake = tvalid && tready;

  // handshake rules
  property stall_holds;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid;
  endproperty
  property stall_stable;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
        tdata
    ) && $stable(
        tkeep
    ) && $stable(
        tlast
    ) && $stable(
        tuser
    );
  endproperty
  assert_stall_holds :
  assert property (stall_holds)
  else violations++;
  assert_stall_stable :
  assert property (stall_stable)
  else violations++;
  assert_reset_idle :
  assert property (@(posedge clk) !rst_n |-> !tvalid)
  else violations++;
  assert_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else violations++;
  assert_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
      {tdata, tkeep, tlast, tuser}
  ))
  else violations++;

  // beat format
  function automatic bit lanes_ok(input logic [31:0] data, input logic [3:0] keep);
    for (int lane = 0; lane < 4; lane++) begin
      logic [7:0] value = data[8*lane+:8];
      if (keep[lane]) begin
        if (value[7:6] != {2{value[5]}}) return 0;
        if (value == 8'he0) return 0;
      end
    end
    return 1;
  endfunction

  assert_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |-> tkeep == 4'b1111)
  else violations++;
  assert_keep_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && tlast |-> tkeep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111})
  else violations++;
  assert_llr_range :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> lanes_ok(tdata, tkeep))
  else violations++;
  assert_flags_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && !tlast |-> tuser[Abort] == 1'b0 && tuser[Overflow] == 1'b0 && tuser[LengthError] == 1'b0)
  else violations++;
  assert_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> tuser[Reserved] == 1'b0)
  else violations++;
  if (!REPLAY) begin : g_line
    assert_no_length_error :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> tuser[LengthError] == 1'b0)
    else violations++;
  end
  assert_erase_in_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid |-> (tuser[EraseLsb+:4] & ~tkeep) == 4'b0000)
  else violations++;

  // every bit of a codeword once: a packet that is neither cut nor aborted holds all of them
  function automatic int unsigned kept(input logic [3:0] keep);
    return int'(keep[0]) + int'(keep[1]) + int'(keep[2]) + int'(keep[3]);
  endfunction

  assert_packet_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && tlast && codeword_bits != 0 && !tuser[Abort] && !tuser[Overflow] |->
      packet_bits + kept(
      tkeep
  ) == 32'(codeword_bits))
  else violations++;
  assert_abort_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && tlast && codeword_bits != 0 && tuser[Abort] |->
      packet_bits + kept(
      tkeep
  ) <= 32'(codeword_bits))
  else violations++;

  // one tag per packet
  assert_tag_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && in_packet |-> tuser[TagLsb+:8] == packet_tag)
  else violations++;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet   <= 1'b0;
      packet_tag  <= '0;
      packet_bits <= 0;
      packets     <= 0;
      beats       <= 0;
    end else if (handshake) begin
      beats <= beats + 1;
      if (tlast) begin
        in_packet   <= 1'b0;
        packet_bits <= 0;
        packets     <= packets + 1;
      end else begin
        in_packet   <= 1'b1;
        packet_bits <= packet_bits + 4;
        if (!in_packet) packet_tag <= tuser[TagLsb+:8];
      end
    end
  end

  initial violations = 0;

endmodule
