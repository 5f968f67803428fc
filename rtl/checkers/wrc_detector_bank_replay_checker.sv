module wrc_detector_bank_replay_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       replay_start,
    input logic       dispatch,
    input logic       priors_loaded,
    input logic [6:0] window,
    input logic [6:0] total,
    input logic [3:0] candidate,
    input logic [1:0] chosen,
    input logic [3:0] replay_full,
    input logic [1:0] stream_active,
    input logic [3:0] lane_fetch,
    input logic [1:0] stream_engine0,
    input logic [1:0] stream_engine1,
    input logic [1:0] count0,
    input logic [1:0] count1,
    input logic [1:0] inflight0,
    input logic [1:0] inflight1,
    input logic [1:0] finish,
    input logic [7:0] half_busy,
    input logic [3:0] running,
    input logic [3:0] loading_mask,
    input logic       place_due,
    input logic [3:0] replay_mask,
    input logic       next_last,
    input logic       prior_done,
    input logic       active,
    input logic       line_kept,
    input logic [3:0] spare
);

  // codeword order, checked against a window count of its own
  logic [6:0] dispatched;
  always_ff @(posedge clk) begin
    if (!rst_n || replay_start) begin
      dispatched <= '0;
    end else if (dispatch) begin
      dispatched <= dispatched + 7'd1;
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch |-> window == dispatched)
  else $error("wrc_detector_bank_replay: window %0d dispatched after %0d", window, dispatched);

  a_in_codeword :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch |-> window < total)
  else $error("wrc_detector_bank_replay: window past the codeword dispatched");

  a_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch |-> priors_loaded)
  else $error("wrc_detector_bank_replay: window dispatched before its priors were loaded");

  // output space is reserved before the window opens
  a_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch |-> candidate[chosen] && !replay_full[chosen])
  else $error("wrc_detector_bank_replay: window dispatched without output space");

  a_two_streams :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch |-> !(&stream_active))
  else $error("wrc_detector_bank_replay: third replay window dispatched");

  a_streams_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      &stream_active |-> stream_engine0 != stream_engine1)
  else $error("wrc_detector_bank_replay: two replay windows on one engine");

  // an engine never reads a pair its stream does not hold
  a_fed0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_active[0] && lane_fetch[stream_engine0] |-> count0 != 2'd0)
  else $error("wrc_detector_bank_replay: stream 0 ran dry");

  a_fed1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_active[1] && lane_fetch[stream_engine1] |-> count1 != 2'd0)
  else $error("wrc_detector_bank_replay: stream 1 ran dry");

  a_drained0 :
  assert property (@(posedge clk) disable iff (!rst_n) finish[0] |-> inflight0 == 2'd0)
  else $error("wrc_detector_bank_replay: stream 0 ended with reads in flight");

  a_drained1 :
  assert property (@(posedge clk) disable iff (!rst_n) finish[1] |-> inflight1 == 2'd0)
  else $error("wrc_detector_bank_replay: stream 1 ended with reads in flight");

  // engine ownership and priors, also proved in the dispatch formal wrapper
  a_replay_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch |->
      half_busy[2*chosen+:2] == 2'b00 && !running[chosen] && !loading_mask[chosen] &&
      !replay_full[chosen] && !replay_mask[chosen])
  else $error("wrc_detector_bank_replay: window dispatched to busy engine %0d", chosen);

  // the scheduler checker asserts that the line target is never a replay engine
  a_line_apart :
  assert property (@(posedge clk) disable iff (!rst_n) place_due |-> !dispatch)
  else $error("wrc_detector_bank_replay: window dispatched while a line window opens");

  // another engine stays a line candidate
  a_line_kept :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch |-> (spare & ~(4'b1 << chosen)) != '0)
  else $error("wrc_detector_bank_replay: window dispatched onto the last line candidate");

  // a dispatched window starts before the next line window is due, which is at least 38 cycles
  // after the one before
  localparam logic [5:0] HOLD_OUT_LIMIT = 6'd32;
  logic [5:0] masked[4];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      masked <= '{default: '0};
    end else begin
      for (int engine = 0; engine < 4; engine++) begin
        masked[engine] <= replay_mask[engine] ? masked[engine] + 6'd1 : 6'd0;
      end
    end
  end

  generate
    for (genvar engine = 0; engine < 4; engine++) begin : g_mask
      a_mask_short :
      assert property (@(posedge clk) disable iff (!rst_n) masked[engine] <= HOLD_OUT_LIMIT)
      else $error("wrc_detector_bank_replay: engine %0d held a replay window unstarted for %0d cycles",
                  engine, masked[engine]);
    end
  endgenerate

  // a window that meets every dispatch condition waits at most one cycle
  wire due = active && window < total && priors_loaded && !(&stream_active) && |candidate &&
      line_kept && !place_due;

  a_dispatch_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) due && !dispatch |=> !due || dispatch)
  else $error("wrc_detector_bank_replay: window ready for dispatch waited two cycles");

  a_last_priors :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch && next_last |-> prior_done)
  else $error("wrc_detector_bank_replay: last window dispatched before the packet's tlast");

endmodule

bind wrc_detector_bank_replay wrc_detector_bank_replay_checker u_wrc_detector_bank_replay_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .replay_start  (replay_start),
    .dispatch      (dispatch),
    .priors_loaded (priors_loaded),
    .window        (window_reg),
    .total         (total_reg),
    .candidate     (candidate),
    .chosen        (chosen),
    .replay_full   (replay_full),
    .stream_active (stream_active_reg),
    .lane_fetch    (lane_fetch),
    .stream_engine0(stream_engine_reg[0]),
    .stream_engine1(stream_engine_reg[1]),
    .count0        (g_stream[0].count_reg),
    .count1        (g_stream[1].count_reg),
    .inflight0     (g_stream[0].inflight_reg),
    .inflight1     (g_stream[1].inflight_reg),
    .finish        (stream_finish),
    .half_busy     (half_busy),
    .running       (running),
    .loading_mask  (loading_mask),
    .place_due     (place_due),
    .replay_mask   (replay_mask),
    .next_last     (next_last_reg),
    .prior_done    (prior_done),
    .active        (active_reg),
    .line_kept     (line_kept),
    .spare         (spare)
);
