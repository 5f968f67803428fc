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
    input logic        st_fit_valid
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

  a_fit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) st_fit_valid |=> !st_fit_valid)
  else $error("wrc_timing: fit status longer than one cycle");

  a_wb_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |=> !wb_valid)
  else $error("wrc_timing: write-back longer than one cycle");

endmodule

bind wrc_timing wrc_timing_checker u_timing_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .fe_valid  (fe_valid),
    .fe_sb     (fe_sb),
    .tr_valid  (tr_valid),
    .tr_count  (tr_count),
    .tr_data   (tr_data),
    .tr_erase  (tr_erase),
    .tr_track  (tr_track),
    .tr_sb     (tr_sb),
    .tr_index  (tr_index),
    .tr_mu     (tr_mu),
    .nco_phase (nco_phase),
    .correction($unsigned(correction)),
    .wb_valid  (wb_valid),
    .st_fit_valid(st_fit_valid)
);
