module wrc_llr_out_cover #(
    parameter int DEPTH   = 1024,
    parameter int COUNT_W = 11
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_beat_valid,
    input logic               s_beat_first,
    input logic               s_beat_last,
    input logic               push,
    input logic               truncate,
    input logic [COUNT_W-1:0] count,
    input logic               evt_llr_overflow,
    input logic               evt_llr_drop
);

  localparam logic [COUNT_W-1:0] FullLevel = COUNT_W'(DEPTH);
  localparam logic [COUNT_W-1:0] DataFullLevel = COUNT_W'(DEPTH - 1);

  // the closing beat takes the entry that data beats leave free
  c_close_into_last_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_beat_valid && s_beat_last && !s_beat_first && push && count == DataFullLevel);
  c_close_after_truncation :
  cover property (@(posedge clk) disable iff (!rst_n) s_beat_valid && s_beat_last && push && truncate);
  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == FullLevel);
  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) evt_llr_overflow);
  c_codeword_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) evt_llr_drop);
  c_reset_full :
  cover property (@(posedge clk) rst_n && count >= DataFullLevel ##1 !rst_n);

endmodule

bind wrc_llr_out wrc_llr_out_cover #(
    .DEPTH  (FIFO_DEPTH),
    .COUNT_W(COUNT_W)
) u_wrc_llr_out_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_beat_valid    (s_beat_valid),
    .s_beat_first    (s_beat_first),
    .s_beat_last     (s_beat_last),
    .push            (push),
    .truncate        (truncate_reg),
    .count           (count),
    .evt_llr_overflow(evt_llr_overflow),
    .evt_llr_drop    (evt_llr_drop)
);
