module wrc_llr_out_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_beat_valid,
    input logic        s_beat_first,
    input logic        s_beat_last,
    input logic        admitted,
    input logic        push,
    input logic [10:0] count,
    input logic        tvalid,
    input logic        tready,
    input logic [31:0] tdata,
    input logic [ 3:0] tkeep,
    input logic        tlast,
    input logic [15:0] tuser
);

  logic       in_packet;
  logic [7:0] packet_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet  <= 1'b0;
      packet_tag <= '0;
    end else if (tvalid && tready) begin
      in_packet  <= !tlast;
      packet_tag <= tuser[7:0];
    end
  end

  // stream rules
  a_valid_holds :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("m_axis_llr: tvalid fell without a transfer");

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tlast
  ) && $stable(
      tuser
  ))
  else $error("m_axis_llr: beat changed while stalled");

  a_reset_idle :
  assert property (@(posedge clk) !rst_n |-> !tvalid)
  else $error("m_axis_llr: tvalid during reset");

  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |-> tkeep == 4'hf)
  else $error("m_axis_llr: partial tkeep before tlast");

  a_flags_last :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |-> tuser[13:12] == 2'b00)
  else $error("m_axis_llr: abort or overflow flag on a data beat");

  a_one_tag :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && in_packet |->
      tuser[7:0] == packet_tag)
  else $error("m_axis_llr: tag changed inside a packet");

  a_push_fits :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < 11'd1024)
  else $error("wrc_llr_out: beat written into a full fifo");

  // the closing beat of an admitted codeword always fits
  a_close_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_beat_valid && s_beat_last && !s_beat_first && admitted |-> push)
  else $error("wrc_llr_out: closing beat lost");

endmodule

bind wrc_llr_out wrc_llr_out_checker u_wrc_llr_out_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_beat_valid(s_beat_valid),
    .s_beat_first(s_beat_first),
    .s_beat_last (s_beat_last),
    .admitted    (open_reg),
    .push        (push),
    .count       (count),
    .tvalid      (m_axis_llr_tvalid),
    .tready      (m_axis_llr_tready),
    .tdata       (m_axis_llr_tdata),
    .tkeep       (m_axis_llr_tkeep),
    .tlast       (m_axis_llr_tlast),
    .tuser       (m_axis_llr_tuser)
);
