module wrc_regs_copy_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       sos_pulse,
    input logic [1:0] sos_zone,
    input logic [3:0] update_pending
);

  // a staged coefficient set is copied at the sector start of its zone
  c_c4_copy_at_sector_start :
  cover property (@(posedge clk) disable iff (!rst_n) sos_pulse && update_pending[sos_zone]);

endmodule

bind wrc_regs wrc_regs_copy_cover u_wrc_regs_copy_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .sos_pulse     (sos_pulse),
    .sos_zone      (sos_zone),
    .update_pending(update_pending)
);
