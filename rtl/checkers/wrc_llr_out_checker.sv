module wrc_llr_out_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_beat_valid,
    input logic        s_beat_first,
    input logic        s_beat_last,
    input logic [23:0] s_beat_llr,
    input logic [ 3:0] s_beat_erase,
    input logic [ 3:0] s_beat_keep,
    input logic        s_beat_abort,
    input logic [ 7:0] s_beat_tag,
    input logic [ 5:0] s_beat_take,
    input logic        truncated,
    input logic        evt_overflow,
    input logic [ 5:0] evt_overflow_take,
    input logic        evt_drop,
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

  // written beats leave once, in order, with their fields; also proved in the line fifo formal wrapper
  logic [52:0] written[$];
  logic [52:0] entry;
  logic        beat_ok;
  logic [ 1:0] waited;
  wire         transfer = tvalid && tready;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      entry[8*lane+:8] = {{2{s_beat_llr[6*lane+5]}}, s_beat_llr[6*lane+:6]};
    end
    entry[32+:4] = s_beat_last ? s_beat_keep : 4'hf;
    entry[36] = s_beat_last;
    entry[37+:8] = s_beat_tag;
    entry[45+:4] = s_beat_erase;
    entry[49] = s_beat_last && s_beat_abort;
    entry[50] = s_beat_last && truncated;
    entry[52:51] = 2'b00;
  end

  always_ff @(posedge clk) begin
    beat_ok <= 1'b1;
    if (!rst_n) begin
      written.delete();
      waited <= '0;
    end else begin
      if (transfer) begin
        beat_ok <= written.size() != 0 && written[0] == {tuser, tlast, tkeep, tdata};
        if (written.size() != 0) void'(written.pop_front());
      end
      if (push) written.push_back(entry);
      if (transfer || !tready || count == '0) waited <= '0;
      else if (waited != 2'd3) waited <= waited + 2'd1;
    end
  end

  a_beat_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) beat_ok)
  else $error("m_axis_llr: beat lost, repeated or changed in the fifo");

  a_beat_moves :
  assert property (@(posedge clk) disable iff (!rst_n) waited != 2'd3)
  else $error("m_axis_llr: beat held three cycles with tready high");

  a_overflow_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_beat_valid && !s_beat_first && admitted && !push && !truncated |=> evt_overflow)
  else $error("wrc_llr_out: beat dropped without an overflow event");

  a_drop_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_beat_valid && s_beat_first && !push |=> evt_drop && evt_overflow)
  else $error("wrc_llr_out: codeword dropped without a drop event");

  // the slot table attributes the event by the take, so every beat of a packet carries the first one's
  logic [5:0] first_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_take <= '0;
    end else if (s_beat_valid && s_beat_first) begin
      first_take <= s_beat_take;
    end
  end

  a_take_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_beat_valid && !s_beat_first && admitted |-> s_beat_take == first_take)
  else $error("wrc_llr_out: take of the packet changed from %0d to %0d", first_take, s_beat_take);

  a_overflow_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_overflow |-> evt_overflow_take == $past(s_beat_take))
  else $error("wrc_llr_out: overflow event with take %0d, not that of its packet", evt_overflow_take);

  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_beat_valid && !s_beat_last && !push && (s_beat_first || admitted) && !truncated |->
      count >= 11'd1023)
  else $error("wrc_llr_out: beat dropped with room in the fifo");

endmodule

bind wrc_llr_out wrc_llr_out_checker u_wrc_llr_out_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_beat_valid(s_beat_valid),
    .s_beat_first(s_beat_first),
    .s_beat_last (s_beat_last),
    .s_beat_llr  (s_beat_llr),
    .s_beat_erase(s_beat_erase),
    .s_beat_keep (s_beat_keep),
    .s_beat_abort(s_beat_abort),
    .s_beat_tag  (s_beat_tag),
    .s_beat_take (s_beat_take),
    .truncated   (truncate_reg),
    .evt_overflow(evt_llr_overflow),
    .evt_overflow_take(evt_llr_overflow_take),
    .evt_drop    (evt_llr_drop),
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
