module wrc_noise_stats_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        fr_valid,
    input logic [21:0] fr_sb,
    input logic        ns_valid,
    input logic        ns_first,
    input logic        ns_last,
    input logic        take,
    input logic [ 2:0] take_seq,
    input logic        sos_pulse,
    input logic [ 2:0] sos_seq,
    input logic        rb_valid,
    input logic        rb_ready,
    input logic [ 1:0] rb_slot,
    input logic [10:0] rb_word,
    input logic        rb_data_valid,
    input logic        stage_pop,
    input logic [ 5:0] write_entry,
    input logic [ 5:0] beat_entry,
    input logic [ 5:0] free_entry,
    input logic        report_now,
    input logic [ 4:0] report_entry,
    input logic        report_abort,
    input logic        report_freeze,
    input logic        wb_valid,
    input logic [ 2:0] wb_seq,
    input logic        evt_reused,
    input logic        stat_valid,
    input logic        evt_done,
    input logic        evt_discard,
    input logic        evt_withheld
);

  // only some of the shared definitions are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wrc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned REPORT_DELAY = 12;
  localparam int unsigned READ_WAIT_MAX = 12;

  logic                    run_open;
  logic [REPORT_DELAY-1:0] last_history;
  logic                    sector_taken;
  logic [             2:0] staged;
  logic [             4:0] read_wait;
  logic                    sector_ended;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_open     <= 1'b0;
      last_history <= '0;
      sector_taken <= 1'b0;
      sector_ended <= 1'b0;
      staged       <= '0;
      read_wait    <= '0;
    end else begin
      staged <= staged + 3'(rb_data_valid) - 3'(stage_pop);
      read_wait <= (rb_valid && !rb_ready) ? read_wait + 5'd1 : 5'd0;
      if (ns_valid && ns_last) run_open <= 1'b0;
      else if (ns_valid && ns_first) run_open <= 1'b1;
      last_history <= {last_history[REPORT_DELAY-2:0], ns_valid && ns_last};
      if (fr_valid && fr_sb[WRC_SB_EOS]) begin
        sector_ended <= 1'b1;
      end else if (fr_valid && fr_sb[WRC_SB_SOS]) begin
        sector_ended <= 1'b0;
      end
      if (fr_valid && fr_sb[WRC_SB_SOS]) sector_taken <= 1'b0;
      if (take) sector_taken <= 1'b1;
    end
  end

  // queue and ring
  a_queue_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> ((write_entry - free_entry) < 6'd32))
  else $error("wrc_noise_stats: sector taken with the queue full");

  // read-back requests and staging
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rb_valid && !rb_ready) |=> (rb_valid && $stable(
      rb_slot
  ) && $stable(
      rb_word
  )))
  else $error("wrc_noise_stats: read-back request dropped before its grant");

  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rb_valid |-> (rb_slot != 2'd3))
  else $error("wrc_noise_stats: read-back of a slot that does not exist");

  a_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n) read_wait < 5'(READ_WAIT_MAX))
  else $error("wrc_noise_stats: read-back request waited too long");

  a_stage_space :
  assert property (@(posedge clk) disable iff (!rst_n) !(rb_data_valid && staged == 3'd4))
  else $error("wrc_noise_stats: staging overrun");

  // every beat finds its line staged
  a_stage_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ns_valid |-> (staged != 3'd0))
  else $error("wrc_noise_stats: beat before its samples were read back");

  // runs of decisions
  a_run_opens_on_taken_sector :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ns_valid && ns_first) |-> (!run_open && beat_entry != write_entry))
  else $error("wrc_noise_stats: decisions for a sector that was not taken");

  a_run_has_first :
  assert property (@(posedge clk) disable iff (!rst_n) (ns_valid && !ns_first) |-> run_open)
  else $error("wrc_noise_stats: decision beat outside a run");

  a_sector_end_before_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ns_valid && ns_last && beat_entry == (write_entry - 6'd1)) |->
          (!sector_taken || sector_ended))
  else $error("wrc_noise_stats: last decision before the sector's last word");

  // report timing and content
  a_report_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wb_valid || stat_valid || evt_done || evt_discard) |-> last_history[REPORT_DELAY-1])
  else $error("wrc_noise_stats: report not 12 cycles after the last decision");

  a_report_every_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_history[REPORT_DELAY-1] |-> (evt_done ^ evt_discard))
  else $error("wrc_noise_stats: run without a report");

  a_no_record_when_discarded :
  assert property (@(posedge clk) disable iff (!rst_n) report_now |=> !(wb_valid && ($past(
      report_abort
  ) || $past(
      report_freeze
  ))))
  else $error("wrc_noise_stats: record for an aborted or frozen sector");

  // starts of each seq, counted apart from the design's flags; a record whose count moved since
  // its take names a sector that a later start has replaced
  logic [4:0] start_count [8];
  logic [4:0] taken_count [32];
  logic [4:0] reported_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int seq = 0; seq < 8; seq++) start_count[seq] <= '0;
    end else if (sos_pulse) begin
      start_count[sos_seq] <= start_count[sos_seq] + 5'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) taken_count[write_entry[4:0]] <= start_count[take_seq];
    if (report_now) reported_count <= taken_count[report_entry];
  end

  a_record_seq_not_reused :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_valid |-> (start_count[wb_seq] == reported_count))
  else $error("wrc_noise_stats: record for a seq that a later sector start has taken");

  a_reused_without_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_reused |-> (stat_valid && !wb_valid && !evt_withheld))
  else $error("wrc_noise_stats: reused event without a status or with a record");

  a_withheld_with_status :
  assert property (@(posedge clk) disable iff (!rst_n) evt_withheld |-> (stat_valid && !wb_valid))
  else $error("wrc_noise_stats: withheld event without a status or with a record");

  a_report_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_now |-> ((beat_entry - free_entry) != 6'd0))
  else $error("wrc_noise_stats: report for a sector whose decisions have not ended");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {wb_valid, stat_valid, evt_done, evt_discard, evt_withheld, evt_reused}
  ))
  else $error("wrc_noise_stats: unknown control output");

endmodule

bind wrc_noise_stats wrc_noise_stats_checker u_noise_stats_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .fr_valid     (fr_valid),
    .fr_sb        (fr_sb),
    .ns_valid     (ns_valid),
    .ns_first     (ns_first),
    .ns_last      (ns_last),
    .take         (take),
    .take_seq     (stage_seq_reg),
    .sos_pulse    (sos_pulse),
    .sos_seq      (sos_seq),
    .rb_valid     (rb_valid),
    .rb_ready     (rb_ready),
    .rb_slot      (rb_slot),
    .rb_word      (rb_word),
    .rb_data_valid(rb_data_valid),
    .stage_pop    (stage_pop),
    .write_entry  (write_entry_reg),
    .beat_entry   (beat_entry_reg),
    .free_entry   (free_entry_reg),
    .report_now   (report_now),
    .report_entry (report_entry),
    .report_abort (entry_abort_reg[report_entry] || entry_lost_reg[report_entry]),
    .report_freeze(entry_freeze_reg[report_entry]),
    .wb_valid     (wb_valid),
    .wb_seq       (wb_seq),
    .evt_reused   (evt_reused),
    .stat_valid   (stat_valid),
    .evt_done     (evt_done),
    .evt_discard  (evt_discard),
    .evt_withheld (evt_withheld)
);
