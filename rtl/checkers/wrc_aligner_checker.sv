module wrc_aligner_checker #(
    parameter int unsigned CAP = 256
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   eq_valid,
    input logic [            2:0] eq_count,
    input logic [           21:0] eq_sb,
    input logic                   al_valid,
    input logic [           21:0] al_sb,
    input logic [           31:0] al_data,
    input logic [            3:0] al_dec,
    input logic [  $clog2(CAP):0] occupancy,
    input logic [  $clog2(CAP):0] write_ptr,
    input logic [$clog2(CAP)-2:0] read_ptr,
    input logic [            3:0] write_count,
    input logic [            2:0] offered_count,
    input logic                   offered_close,
    input logic                   drop_now,
    input logic                   evt_overflow
);

  // only some of the shared definitions are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wrc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // a word in flight between the read and the outputs and a partial word
  localparam int unsigned SLACK = 7;
  // a drop needs the ring within 13 entries of full, which the ideal queue
  // below can trail by at most SLACK entries
  localparam int unsigned DROP_LEVEL = CAP - 13 - SLACK;

  logic eq_open;
  logic al_open;
  int unsigned actual_backlog;
  int unsigned offered_backlog;
  int unsigned offered_entries;

  // queues that drain one word a cycle, fed with the written and the
  // offered entries
  assign offered_entries = offered_close ? 32'(write_count) : 32'(offered_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eq_open         <= 1'b0;
      al_open         <= 1'b0;
      actual_backlog  <= 0;
      offered_backlog <= 0;
    end else begin
      if (eq_valid && eq_sb[WRC_SB_SOS]) eq_open <= 1'b1;
      else if (eq_valid && eq_sb[WRC_SB_EOS]) eq_open <= 1'b0;
      if (al_valid && al_sb[WRC_SB_EOS]) al_open <= 1'b0;
      else if (al_valid && al_sb[WRC_SB_SOS]) al_open <= 1'b1;
      actual_backlog <= (actual_backlog + 32'(write_count) > 4) ?
          actual_backlog + 32'(write_count) - 4 : 0;
      offered_backlog <= (offered_backlog + offered_entries > 4) ?
          offered_backlog + offered_entries - 4 : 0;
    end
  end

  // input stream contract
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      eq_valid |-> (eq_count >= 3'd3 && eq_count <= 3'd5))
  else $error("wrc_aligner: eq_count %0d", eq_count);

  a_eq_sos_after_eos :
  assert property (@(posedge clk) disable iff (!rst_n)
      (eq_valid && eq_sb[WRC_SB_SOS]) |-> !eq_open && !eq_sb[WRC_SB_EOS])
  else $error("wrc_aligner: input SOS while a sector is open");

  a_eq_eos_after_sos :
  assert property (@(posedge clk) disable iff (!rst_n) (eq_valid && eq_sb[WRC_SB_EOS]) |-> eq_open)
  else $error("wrc_aligner: input EOS without an open sector");

  // output markers: every SOS is closed by exactly one EOS
  a_al_sos_after_eos :
  assert property (@(posedge clk) disable iff (!rst_n) (al_valid && al_sb[WRC_SB_SOS]) |-> !al_open)
  else $error("wrc_aligner: output SOS while a sector is open");

  a_al_eos_after_sos :
  assert property (@(posedge clk) disable iff (!rst_n)
      (al_valid && al_sb[WRC_SB_EOS]) |-> (al_open || al_sb[WRC_SB_SOS]))
  else $error("wrc_aligner: output EOS without an open sector");

  // ring bounds
  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(occupancy) <= CAP)
  else $error("wrc_aligner: occupancy %0d past %0d", occupancy, CAP);

  a_occupancy_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy == write_ptr - {read_ptr, 2'b00})
  else $error("wrc_aligner: occupancy %0d does not match the pointers", occupancy);

  a_drains :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(occupancy) <= actual_backlog + SLACK)
  else $error("wrc_aligner: occupancy %0d with a backlog of %0d", occupancy, actual_backlog);

  a_drop_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) drop_now |-> 32'(occupancy) > CAP - 13)
  else $error("wrc_aligner: drop at occupancy %0d", occupancy);

  // backlog bound: no overflow unless the offered load itself came near the ring size
  a_backlog_bound :
  assert property (@(posedge clk) disable iff (!rst_n) drop_now |-> offered_backlog >= DROP_LEVEL)
  else $error("wrc_aligner: drop with an offered backlog of %0d", offered_backlog);

  // a drop seen in a reset cycle never takes effect, because the reset clears the event
  a_overflow_event :
  assert property (@(posedge clk) disable iff (!rst_n) evt_overflow == ($past(
      drop_now
  ) && $past(
      rst_n
  )))
  else $error("wrc_aligner: evt_overflow does not follow a drop");

  // an erased sample or a padding lane never carries a decision
  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    a_erased_no_decision :
    assert property (@(posedge clk) disable iff (!rst_n)
        al_valid && al_data[8*lane+:8] == 8'h80 |-> !al_dec[lane])
    else $error("wrc_aligner: erased lane %0d with a decision", lane);
  end

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({al_valid, evt_overflow}))
  else $error("wrc_aligner: unknown control output");

endmodule

bind wrc_aligner wrc_aligner_checker #(
    .CAP(CAP)
) u_aligner_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .eq_valid     (eq_valid),
    .eq_count     (eq_count),
    .eq_sb        (eq_sb),
    .al_valid     (al_valid),
    .al_sb        (al_sb),
    .al_data      (al_data),
    .al_dec       (al_dec),
    .occupancy    (occupancy),
    .write_ptr    (write_ptr_reg),
    .read_ptr     (read_ptr_reg),
    .write_count  (write_count),
    .offered_count(sel_count_reg),
    .offered_close(sel_close_reg),
    .drop_now     (drop_now),
    .evt_overflow (evt_overflow)
);
