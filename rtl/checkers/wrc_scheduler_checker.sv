module wrc_scheduler_checker #(
    parameter int ENGINES = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ENGINES-1:0] start_request,
    input logic [ENGINES-1:0] start_grant,
    input logic [       15:0] hold
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(start_grant))
  else $error("wrc_scheduler: two window starts in one cycle");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (start_grant & ~start_request) == '0)
  else $error("wrc_scheduler: grant without a request");

  a_grant_any :
  assert property (@(posedge clk) disable iff (!rst_n) |start_request |-> |start_grant)
  else $error("wrc_scheduler: requests left without a grant");

  // two reserved windows at most per buffer
  generate
    for (genvar slot = 0; slot < 8; slot++) begin : g_hold
      a_hold_range :
      assert property (@(posedge clk) disable iff (!rst_n) hold[2*slot+:2] <= 2'd2)
      else $error("wrc_scheduler: reservation count %0d of buffer %0d", hold[2*slot+:2], slot);
    end
  endgenerate

endmodule

bind wrc_scheduler wrc_scheduler_checker #(
    .ENGINES(ENGINES)
) u_wrc_scheduler_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .start_request(start_request),
    .start_grant  (start_grant),
    .hold         (hold_reg)
);
