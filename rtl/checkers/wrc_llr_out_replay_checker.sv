module wrc_llr_out_replay_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        push,
    input logic        s_beat_ready,
    input logic [23:0] s_beat_llr,
    input logic [ 3:0] s_beat_erase,
    input logic [ 3:0] s_beat_keep,
    input logic        s_beat_last,
    input logic        s_beat_length_error,
    input logic [ 7:0] s_beat_tag,
    input logic [ 4:0] count,
    input logic        tvalid,
    input logic        tready,
    input logic [31:0] tdata,
    input logic [ 3:0] tkeep,
    input logic        tlast,
    input logic [15:0] tuser,
    input logic        evt_replay_done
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

  a_valid_holds :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("m_axis_rllr: tvalid fell without a transfer");

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=>
      $stable(tdata) && $stable(tkeep) && $stable(tlast) && $stable(tuser))
  else $error("m_axis_rllr: beat changed while stalled");

  a_reset_idle :
  assert property (@(posedge clk) !rst_n |-> !tvalid)
  else $error("m_axis_rllr: tvalid during reset");

  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |-> tkeep == 4'hf)
  else $error("m_axis_rllr: partial tkeep before tlast");

  a_keep_low :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && tlast |->
      tkeep inside {4'h1, 4'h3, 4'h7, 4'hf})
  else $error("m_axis_rllr: last beat with lanes out of order");

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid |-> tuser[13:12] == 2'b00 && tuser[15] == 1'b0 && (tlast || !tuser[14]))
  else $error("m_axis_rllr: abort, overflow or length flag out of place");

  a_one_tag :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && in_packet |->
      tuser[7:0] == packet_tag)
  else $error("m_axis_rllr: tag changed inside a packet");

  a_push_fits :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < 5'd16)
  else $error("wrc_llr_out_replay: beat written into a full fifo");

  // written beats leave once, in order, with their fields; also proved in the replay fifo formal wrapper
  logic [52:0] written[$];
  logic [52:0] entry;
  logic        beat_ok;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      entry[8*lane+:8] = {{2{s_beat_llr[6*lane+5]}}, s_beat_llr[6*lane+:6]};
    end
    entry[32+:4] = s_beat_keep;
    entry[36] = s_beat_last;
    entry[37+:8] = s_beat_tag;
    entry[45+:4] = s_beat_erase;
    entry[50:49] = 2'b00;
    entry[51] = s_beat_last && s_beat_length_error;
    entry[52] = 1'b0;
  end

  always_ff @(posedge clk) begin
    beat_ok <= 1'b1;
    if (!rst_n) begin
      written.delete();
    end else begin
      if (tvalid && tready) begin
        beat_ok <= written.size() != 0 && written[0] == {tuser, tlast, tkeep, tdata};
        if (written.size() != 0) void'(written.pop_front());
      end
      if (push) written.push_back(entry);
    end
  end

  a_beat_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) beat_ok)
  else $error("m_axis_rllr: beat lost, repeated or changed in the fifo");

  a_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_beat_ready == (count < 5'd16))
  else $error("wrc_llr_out_replay: ready does not follow the fifo level");

  a_done_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) evt_replay_done == (tvalid && tready && tlast))
  else $error("wrc_llr_out_replay: replay done event without the transfer of tlast");

  a_valid_with_count :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid == (count != 5'd0))
  else $error("m_axis_rllr: tvalid does not follow the fifo level");

endmodule

bind wrc_llr_out_replay wrc_llr_out_replay_checker u_wrc_llr_out_replay_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .push  (push),
    .s_beat_ready(s_beat_ready),
    .s_beat_llr(s_beat_llr),
    .s_beat_erase(s_beat_erase),
    .s_beat_keep(s_beat_keep),
    .s_beat_last(s_beat_last),
    .s_beat_length_error(s_beat_length_error),
    .s_beat_tag(s_beat_tag),
    .count (count_reg),
    .tvalid(m_axis_rllr_tvalid),
    .tready(m_axis_rllr_tready),
    .tdata (m_axis_rllr_tdata),
    .tkeep (m_axis_rllr_tkeep),
    .tlast (m_axis_rllr_tlast),
    .tuser (m_axis_rllr_tuser),
    .evt_replay_done(evt_replay_done)
);
