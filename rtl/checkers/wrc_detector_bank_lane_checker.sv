module wrc_detector_bank_lane_checker #(
    parameter int START_LIMIT = 320
) (
    input logic       clk,
    input logic       rst_n,
    input logic       wr_en,
    input logic       wr_half,
    input logic [7:0] wr_index,
    input logic       open_valid,
    input logic       open_half,
    input logic       open_first,
    input logic       cancel_valid,
    input logic       cancel_half,
    input logic       start_grant,
    input logic       start_request,
    input logic       next_half,
    input logic [1:0] busy,
    input logic [1:0] ready,
    input logic       fetch,
    input logic       read_half,
    input logic [9:0] read_rel,
    input logic [9:0] read_erase_from,
    input logic       running,
    input logic [9:0] read_sample_end,
    input logic [8:0] pairs_left,
    input logic       in_valid,
    input logic       in_first,
    input logic       in_last
);

  logic [8:0] written     [2];
  logic [1:0] started;
  int         age         [2];
  logic       window_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '{default: '0};
      started <= '0;
      age <= '{default: 0};
      window_open <= 1'b0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        if (busy[half] && !started[half]) age[half] <= age[half] + 1;
      end
      if (wr_en) written[wr_half] <= 9'(wr_index) + 9'd1;
      if (start_grant) started[next_half] <= 1'b1;
      if (open_valid) begin
        written[open_half] <= (wr_en && wr_half == open_half) ? 9'(wr_index) + 9'd1 :
            (open_first ? 9'd16 : 9'd0);
        started[open_half] <= 1'b0;
        age[open_half] <= 0;
      end
      if (cancel_valid) started[cancel_half] <= 1'b0;
      if (in_valid && in_first) window_open <= !in_last;
      else if (in_valid && in_last) window_open <= 1'b0;
    end
  end

  // the loader writes each half in order
  a_write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |->
      9'(wr_index) == (open_valid ? (open_first ? 9'd16 : 9'd0) : written[wr_half]))
  else $error("wrc_detector_bank_lane: word %0d written out of order", wr_index);

  // the read never overtakes the write
  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) fetch |->
      (9'(read_rel[9:2]) < written[read_half]) || (read_rel >= read_erase_from))
  else $error("wrc_detector_bank_lane: word %0d read before it was written", read_rel[9:2]);

  // the registered count equals the pairs the read pointer still has to cover
  logic [8:0] expected_left;
  assign expected_left = running ? 9'((read_sample_end - read_rel) >> 1) : 9'd0;

  a_pairs_left :
  assert property (@(posedge clk) disable iff (!rst_n) pairs_left == expected_left)
  else $error("wrc_detector_bank_lane: %0d pairs left reported, %0d expected", pairs_left,
              expected_left);

  a_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n) start_grant |->
      start_request && busy[next_half] && ready[next_half])
  else $error("wrc_detector_bank_lane: window started before it was ready");

  // an open window gets a pair on every cycle
  a_pair_every_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) window_open |-> in_valid)
  else $error("wrc_detector_bank_lane: engine starved inside a window");

  a_first_outside :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_first |-> !window_open)
  else $error("wrc_detector_bank_lane: window started inside another");

  // rule 1, every placed window starts within 320 cycles of its first sample
  generate
    for (genvar half = 0; half < 2; half++) begin : g_half
      a_start_bound :
      assert property (@(posedge clk) disable iff (!rst_n) busy[half] && !started[half] |->
          age[half] <= START_LIMIT)
      else $error("wrc_detector_bank_lane: half %0d waited %0d cycles to start", half, age[half]);
    end
  endgenerate

endmodule

bind wrc_detector_bank_lane wrc_detector_bank_lane_checker u_wrc_detector_bank_lane_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .wr_en          (wr_en),
    .wr_half        (wr_half),
    .wr_index       (wr_index),
    .open_valid     (open_valid),
    .open_half      (open_half),
    .open_first     (open_first),
    .cancel_valid   (cancel_valid),
    .cancel_half    (cancel_half),
    .start_grant    (start_grant),
    .start_request  (start_request),
    .next_half      (next_half_reg),
    .busy           (busy_reg),
    .ready          (ready_reg),
    .fetch          (fetch & !replay_half),
    .read_half      (half_reg),
    .read_rel       (rel_reg),
    .read_erase_from(erase_from_reg[half_reg]),
    .running        (run_reg),
    .read_sample_end(sample_end_reg[half_reg]),
    .pairs_left     (pairs_left),
    .in_valid       (pair_valid_reg),
    .in_first       (pair_first_reg),
    .in_last        (pair_last_reg)
);
