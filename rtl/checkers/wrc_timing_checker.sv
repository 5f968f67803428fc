module wrc_timing_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        fe_valid,
    input logic [21:0] fe_sb,
    input logic        tr_valid,
    input logic [ 2:0] tr_count,
    input logic [39:0] tr_data,
    input logic [ 4:0] tr_erase,
    input logic [ 4:0] tr_track,
    input logic [21:0] tr_sb,
    input logic [14:0] tr_index,
    input logic [39:0] tr_mu,
    input logic [25:0] nco_phase,
    input logic [23:0] correction,
    input logic        wb_valid,
    input logic        st_fit_valid,
    input logic [ 2:0] cfg_acq_comp,
    input logic        nco_sos,
    input logic        nco_acq,
    input logic [ 2:0] loop_next_comp,
    input logic [ 2:0] loop_comp
);

  localparam int SB_SOS = 0;
  localparam int SB_EOS = 1;
  localparam int LANES = 5;
  localparam int DEPTH = 64;
  // phase stays below the longest step, 1 + 2^-5 sample
  localparam logic [25:0] PHASE_LIMIT = 26'd1 << 24 | 26'd1 << 19;

  // count of 3, 4 or 5
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) tr_valid |-> (tr_count >= 3'd3 && tr_count <= 3'd5))
  else $error("wrc_timing: tr_count %0d", tr_count);

  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) nco_phase < PHASE_LIMIT)
  else $error("wrc_timing: nco phase %h out of range", nco_phase);

  a_correction_range :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      correction
  ) >= -24'sd8388608 && $signed(
      correction
  ) <= 24'sd8388607)
  else $error("wrc_timing: correction out of range");

  a_valids_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({tr_valid, wb_valid}))
  else $error("wrc_timing: unknown valid");

  a_word_known :
  assert property (@(posedge clk) disable iff (!rst_n) tr_valid |-> !$isunknown(
      {tr_count, tr_data, tr_erase, tr_sb}
  ))
  else $error("wrc_timing: unknown output word");

  // instants inside the word and in increasing order; unused lanes are zero
  logic               order_ok;
  logic signed [11:0] position_prev;
  logic signed [11:0] position;

  always_comb begin
    order_ok = 1'b1;
    position_prev = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      position = $signed({tr_index[3*lane+2], tr_index[3*lane+:3], 8'd0}) +
          $signed({4'd0, tr_mu[8*lane+:8]});
      if (3'(unsigned'(lane)) < tr_count) begin
        if (tr_index[3*lane+:3] == 3'b100 || tr_index[3*lane+:3] == 3'b101 || tr_index[3*lane+:3] == 3'b110)
          order_ok = 1'b0;
        if (lane > 0 && position <= position_prev) order_ok = 1'b0;
        position_prev = position;
      end else if (tr_data[8*lane+:8] != 8'd0 || tr_erase[lane] || tr_track[lane] ||
                   tr_index[3*lane+:3] != 3'd0 || tr_mu[8*lane+:8] != 8'd0) begin
        order_ok = 1'b0;
      end
    end
  end

  a_instant_order :
  assert property (@(posedge clk) disable iff (!rst_n) tr_valid |-> order_ok)
  else $error("wrc_timing: instants out of order or unused lane not zero");

  // every fe word leaves as one tr word with its sideband, in order
  logic [21:0] sb_fifo  [DEPTH];
  logic [ 6:0] wr_count;
  logic [ 6:0] rd_count;
  logic [ 6:0] level;

  assign level = wr_count - rd_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_count <= '0;
      rd_count <= '0;
    end else begin
      if (fe_valid) begin
        sb_fifo[wr_count[5:0]] <= fe_sb;
        wr_count <= wr_count + 1'b1;
      end
      if (tr_valid) rd_count <= rd_count + 1'b1;
    end
  end

  a_word_order :
  assert property (@(posedge clk) disable iff (!rst_n) tr_valid |-> (level != 7'd0 && tr_sb == sb_fifo[rd_count[5:0]]))
  else $error("wrc_timing: tr word without its fe word or with another sideband");

  a_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) level <= 7'd28)
  else $error("wrc_timing: %0d words in flight", level);

  // sos and eos alternate on the output
  logic open;

  always_ff @(posedge clk) begin
    if (!rst_n) open <= 1'b0;
    else if (tr_valid && tr_sb[SB_SOS]) open <= 1'b1;
    else if (tr_valid && tr_sb[SB_EOS]) open <= 1'b0;
  end

  a_marker_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tr_valid |-> !(tr_sb[SB_SOS] && open) && !(tr_sb[SB_EOS] && !open))
  else $error("wrc_timing: markers out of order");

  // tracking lanes only between the markers of a sector
  a_track_open :
  assert property (@(posedge clk) disable iff (!rst_n) (tr_valid && tr_track != 5'd0) |-> (open || tr_sb[SB_SOS]) && !tr_sb[SB_EOS])
  else $error("wrc_timing: tracking lanes outside a sector");

  // an acquisition error is compensated with the acq_comp of its own sector, also when the next
  // sector's commit comes before the error reaches the loop filter
  localparam int COMP_DELAY = 5;
  logic [2:0] sector_comp;
  logic       acq_delay   [COMP_DELAY];
  logic [2:0] comp_delay  [COMP_DELAY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sector_comp <= '0;
      for (int stage = 0; stage < COMP_DELAY; stage++) begin
        acq_delay[stage]  <= 1'b0;
        comp_delay[stage] <= '0;
      end
    end else if (fe_valid) begin
      if (nco_sos) sector_comp <= cfg_acq_comp;
      acq_delay[0]  <= nco_acq;
      comp_delay[0] <= sector_comp;
      for (int stage = 1; stage < COMP_DELAY; stage++) begin
        acq_delay[stage]  <= acq_delay[stage-1];
        comp_delay[stage] <= comp_delay[stage-1];
      end
    end
  end

  // the history sum is shifted in the step before the filter step of the error
  a_comp_history :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (fe_valid && acq_delay[3]) |-> loop_next_comp == comp_delay[3])
  else $error("wrc_timing: history shift %0d, sector acq_comp %0d", loop_next_comp, comp_delay[3]);

  a_comp_own_sector :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (fe_valid && acq_delay[4]) |-> loop_comp == comp_delay[4])
  else $error("wrc_timing: compensation %0d, sector acq_comp %0d", loop_comp, comp_delay[4]);

  a_fit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) st_fit_valid |=> !st_fit_valid)
  else $error("wrc_timing: fit status longer than one cycle");

  a_wb_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |=> !wb_valid)
  else $error("wrc_timing: write-back longer than one cycle");

endmodule

bind wrc_timing wrc_timing_checker u_timing_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .fe_valid      (fe_valid),
    .fe_sb         (fe_sb),
    .tr_valid      (tr_valid),
    .tr_count      (tr_count),
    .tr_data       (tr_data),
    .tr_erase      (tr_erase),
    .tr_track      (tr_track),
    .tr_sb         (tr_sb),
    .tr_index      (tr_index),
    .tr_mu         (tr_mu),
    .nco_phase     (nco_phase),
    .correction    ($unsigned(correction)),
    .wb_valid      (wb_valid),
    .st_fit_valid  (st_fit_valid),
    .cfg_acq_comp  (cfg_acq_comp),
    .nco_sos       (word_sos),
    .nco_acq       (word_valid && cycle_acq),
    .loop_next_comp(u_loop.acq_comp),
    .loop_comp     (u_loop.le_comp_reg)
);

// the estimator's checker shares the file of the unit's checker
/* verilator lint_off DECLFILENAME */
module wrc_timing_zps_checker #(
    parameter ITERATION_W = 4,
    parameter [ITERATION_W-1:0] LAST_ITERATION = 9
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   fe_valid,
    input logic                   in_window,
    input logic                   first_block,
    input logic                   window_last,
    input logic                   centre_start,
    input logic                   centre_busy,
    input logic [ITERATION_W-1:0] centre_iteration,
    input logic                   slope_done,
    input logic                   centre_read
);

  // windows ended, sums taken, arctangents of the sums finished and slopes finished
  logic [7:0] window_count;
  logic [7:0] start_count;
  logic [7:0] centre_count;
  logic [7:0] slope_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_count <= '0;
      start_count  <= '0;
      centre_count <= '0;
      slope_count  <= '0;
    end else if (fe_valid) begin
      if (window_last) window_count <= window_count + 1'b1;
      if (centre_start) start_count <= start_count + 1'b1;
      if (centre_busy && centre_iteration == LAST_ITERATION) centre_count <= centre_count + 1'b1;
      if (slope_done) slope_count <= slope_count + 1'b1;
    end
  end

  // the next window's first block can follow the last block directly
  a_sums_before_next_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (fe_valid && in_window && first_block) |-> window_count == start_count + 8'(centre_start))
  else $error("wrc_timing_zps: a window starts before the sums of the last one were taken");

  a_centre_free :
  assert property (@(posedge clk) disable iff (!rst_n) centre_start |-> !centre_busy)
  else $error("wrc_timing_zps: sums taken while the last arctangent of the sums runs");

  // the load phase reads the angle of the sums of the window whose slope it uses
  a_centre_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (fe_valid && centre_read) |-> !centre_busy && centre_count == slope_count)
  else $error("wrc_timing_zps: load phase with the angle of the sums of another window");

endmodule
/* verilator lint_on DECLFILENAME */

bind wrc_timing_zps wrc_timing_zps_checker #(
    .ITERATION_W   (ITERATION_W),
    .LAST_ITERATION(LAST_ITERATION)
) u_timing_zps_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .fe_valid        (fe_valid),
    .in_window       (in_window),
    .first_block     (relative == 6'd0),
    .window_last     (window_last),
    .centre_start    (centre_start),
    .centre_busy     (centre_busy_reg),
    .centre_iteration(centre_iteration_reg),
    .slope_done      (u_fit.slope_done_reg),
    .centre_read     (u_load.freq_ready_reg)
);
