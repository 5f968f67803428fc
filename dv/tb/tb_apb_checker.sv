module tb_apb_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr,
    input logic        irq,
    input logic [ 6:0] afe_vga_code,
    input logic [ 6:0] afe_offset_code
);

  // checks start once one edge has passed in reset, because the state before it is random
  logic past_reset = 1'b0;
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) past_reset <= 1'b1;
    reset_seen <= !rst_n;
  end

  // reset behaviour of the ports, which are registered and so follow one edge into the reset
  a_pready_reset :
  assert property (@(posedge clk) past_reset && !rst_n && reset_seen |-> !pready)
  else $error("apb: pready high while rst_n is low");

  a_irq_reset :
  assert property (@(posedge clk) past_reset && !rst_n && reset_seen |-> !irq)
  else $error("irq high while rst_n is low");

  // the afe codes reach their reset values one edge into the reset
  a_afe_reset :
  assert property (@(posedge clk) past_reset && !rst_n && reset_seen |->
    afe_vga_code == 7'd64 && afe_offset_code == 7'd0)
  else $error("afe codes %0d and %0d in reset, expected 64 and 0", afe_vga_code, afe_offset_code);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) past_reset |-> !$isunknown(
      {pready, irq, afe_vga_code, afe_offset_code}
  ))
  else $error("unknown pready, irq or afe code after reset");

  // host side protocol
  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(psel) |-> !penable)
  else $error("apb: penable in the setup phase");

  a_access_follows :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("apb: setup phase not followed by an access phase");

  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable && $stable(
      {paddr, pwrite, pwdata, pstrb}
  ))
  else $error("apb: request changed during wait states");

  // completer side
  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |-> !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )))
  else $error("apb: unknown response");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready)
  else $error("apb: pslverr outside a completed access");

endmodule
