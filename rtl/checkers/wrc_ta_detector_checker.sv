module wrc_ta_detector_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        active,
    input logic        evt_ta,
    input logic [10:0] count,
    input logic        loop_hold,
    input logic        dc_step,
    input logic        agc_step
);

  // the counter never exceeds the largest hangover plus the covered words
  a_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 11'd1028)
  else $error("wrc_ta_detector: hangover counter %0d out of range", count);

  a_event_on_rise :
  assert property (@(posedge clk) disable iff (!rst_n) evt_ta |-> (active && !$past(active)))
  else $error("wrc_ta_detector: asperity event without a rising flag");

  a_rise_has_event :
  assert property (@(posedge clk) disable iff (!rst_n) (active && !$past(active)) |-> evt_ta)
  else $error("wrc_ta_detector: rising flag without an event");

  // the front end's loops hold while the flag is up
  a_loops_hold :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> (loop_hold && !dc_step && !agc_step))
  else $error("wrc_ta_detector: a loop stepped during an asperity");

endmodule

bind wrc_frontend wrc_ta_detector_checker u_ta_detector_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .active   (ta_active),
    .evt_ta   (evt_ta),
    .count    (u_ta.count_reg),
    .loop_hold(u_loop.hold),
    .dc_step  (u_loop.dc_step),
    .agc_step (u_loop.agc_step)
);
