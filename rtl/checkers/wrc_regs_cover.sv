module wrc_regs_cover #(
    parameter int CAUSES = 26
) (
    input logic              clk,
    input logic              rst_n,
    input logic [CAUSES-1:0] events,
    input logic [CAUSES-1:0] raw,
    input logic              irq,
    input logic              sos_pulse,
    input logic [       1:0] sos_zone,
    input logic [       3:0] update_pending
);

  // one bin per interrupt cause, in the bit order of IRQ_RAW
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  covergroup cg_interrupt_cause with function sample (int sampled_cause);
    cp_cause: coverpoint sampled_cause {bins cause[] = {[0 : CAUSES - 1]};}
  endgroup
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

  cg_interrupt_cause interrupt_causes = new;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < CAUSES; index++) begin
        if (events[index]) interrupt_causes.sample(index);
      end
    end
  end

  c_irq_raised :
  cover property (@(posedge clk) disable iff (!rst_n) !irq ##1 irq);
  c_two_causes_pending :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(raw) >= 2);

  // a staged coefficient set is copied at the sector start of its zone
  c_c4_copy_at_sector_start :
  cover property (@(posedge clk) disable iff (!rst_n) sos_pulse && update_pending[sos_zone]);

endmodule

bind wrc_regs wrc_regs_cover #(
    .CAUSES(IRQ_BITS)
) u_wrc_regs_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .events        (events),
    .raw           (irq_raw_reg),
    .irq           (irq),
    .sos_pulse     (sos_pulse),
    .sos_zone      (sos_zone),
    .update_pending(update_pending)
);
