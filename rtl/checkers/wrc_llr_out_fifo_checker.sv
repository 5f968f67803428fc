module wrc_llr_out_fifo_checker #(
    parameter int DEPTH   = 1024,
    parameter int COUNT_W = 11
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop_ready,
    input logic               pop_valid,
    input logic [COUNT_W-1:0] ram_count,
    input logic [        1:0] stage
);

  localparam logic [COUNT_W-1:0] DepthCount = COUNT_W'(unsigned'(DEPTH));

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> ram_count < DepthCount)
  else $error("wrc_llr_out_fifo: push into a full ram");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) ram_count <= DepthCount)
  else $error("wrc_llr_out_fifo: ram count %0d past depth", ram_count);

  a_stage_range :
  assert property (@(posedge clk) disable iff (!rst_n) stage <= 2'd2)
  else $error("wrc_llr_out_fifo: output stage overfilled");

  a_valid_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !pop_valid |-> stage == 2'd0)
  else $error("wrc_llr_out_fifo: spare entry without a head");

  a_head_holds :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && !pop_ready |=> pop_valid)
  else $error("wrc_llr_out_fifo: head dropped without a pop");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop_ready, pop_valid}))
  else $error("wrc_llr_out_fifo: unknown control");

endmodule

bind wrc_llr_out_fifo wrc_llr_out_fifo_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_wrc_llr_out_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .pop_ready(pop_ready),
    .pop_valid(pop_valid),
    .ram_count(ram_count_reg),
    .stage    ({1'b0, head_valid_reg} + {1'b0, spare_valid_reg})
);
