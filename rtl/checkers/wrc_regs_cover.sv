module wrc_regs_cover #(
    parameter int CAUSES = 27
) (
    input logic              clk,
    input logic              rst_n,
    input logic [CAUSES-1:0] events,
    input logic [CAUSES-1:0] raw,
    input logic              irq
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

endmodule

// the interrupt causes live in the status block since the register block was split
bind wrc_regs_status wrc_regs_cover #(
    .CAUSES(IRQ_BITS)
) u_wrc_regs_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .events(events),
    .raw   (irq_raw_reg),
    .irq   (irq)
);
