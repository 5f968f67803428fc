module wrc_scheduler_checker #(
    parameter int ENGINES      = 4,
    parameter int START_LIMIT  = 320,
    parameter int BUFFER_BEATS = 256
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [  2*ENGINES-1:0] half_busy,
    input logic [    ENGINES-1:0] next_half,
    input logic [    ENGINES-1:0] replay_mask,
    input logic [    ENGINES-1:0] start_request,
    input logic [    ENGINES-1:0] start_grant,
    input logic [    ENGINES-1:0] queued,
    input logic [    ENGINES-1:0] queue,
    input logic [    ENGINES-1:0] empty,
    input logic [    ENGINES-1:0] room,
    input logic [  9*ENGINES-1:0] pairs_left,
    input logic                   target_valid,
    input logic [            1:0] target_engine,
    input logic [  9*ENGINES-1:0] line_beats,
    input logic [  2*ENGINES-1:0] replay_hold
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(start_grant))
  else $error("wrc_scheduler: two window starts in one cycle");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (start_grant & ~start_request) == '0)
  else $error("wrc_scheduler: grant without a request");

  a_grant_any :
  assert property (@(posedge clk) disable iff (!rst_n) |start_request |-> |start_grant)
  else $error("wrc_scheduler: requests left without a grant");

  // line space in beats, replay space in windows
  generate
    for (genvar engine = 0; engine < ENGINES; engine++) begin : g_hold
      a_line_room :
      assert property (@(posedge clk) disable iff (!rst_n)
          int'(line_beats[9*engine+:9]) <= BUFFER_BEATS)
      else $error("wrc_scheduler: %0d line beats reserved on engine %0d", line_beats[9*engine+:9],
                  engine);

      a_hold_range :
      assert property (@(posedge clk) disable iff (!rst_n) replay_hold[2*engine+:2] <= 2'd2)
      else $error("wrc_scheduler: %0d replay windows reserved on engine %0d",
                  replay_hold[2*engine+:2], engine);

      // a queued line window goes behind the window that ends first
      a_queue_soonest :
      assert property (@(posedge clk) disable iff (!rst_n)
          target_valid && !empty[target_engine] && queue[engine] && room[engine] |->
          pairs_left[9*engine+:9] >= pairs_left[9*int'(target_engine)+:9])
      else $error("wrc_scheduler: line window queued behind engine %0d, engine %0d ends first",
                  target_engine, engine);
    end
  endgenerate

  a_empty_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      target_valid && !empty[target_engine] |-> (empty & room) == '0)
  else $error("wrc_scheduler: line window queued while an engine is free");

  a_target_unmasked :
  assert property (@(posedge clk) disable iff (!rst_n)
      target_valid |-> !replay_mask[target_engine])
  else $error("wrc_scheduler: line target engine %0d holds a replay window", target_engine);

  // queued line windows win the table port
  a_queued_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (start_request & queued) != '0 |-> (start_grant & queued) != '0)
  else $error("wrc_scheduler: queued line window lost the table port");

  // rule 1, a line window starts within START_LIMIT cycles of taking its half, the start being
  // its table port grant
  logic [2*ENGINES-1:0] busy_seen;
  logic [2*ENGINES-1:0] line_waiting;
  logic [          9:0] age          [2*ENGINES];
  logic [2*ENGINES-1:0] waiting_now;
  logic [          9:0] age_now      [2*ENGINES];
  logic [2*ENGINES-1:0] granted;

  // a replay window is masked from its dispatch until it starts, so its half rises under the mask
  always_comb begin
    for (int half = 0; half < 2 * ENGINES; half++) begin
      granted[half] = start_grant[half/2] && next_half[half/2] == half[0];
      if (half_busy[half] && !busy_seen[half]) begin
        waiting_now[half] = !replay_mask[half/2];
        age_now[half] = 10'd0;
      end else begin
        waiting_now[half] = line_waiting[half] && half_busy[half];
        age_now[half] = age[half];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_seen <= '0;
      line_waiting <= '0;
      age <= '{default: '0};
    end else begin
      busy_seen <= half_busy;
      for (int half = 0; half < 2 * ENGINES; half++) begin
        line_waiting[half] <= waiting_now[half] && !granted[half];
        age[half] <= (age_now[half] == 10'h3ff) ? age_now[half] : age_now[half] + 10'd1;
      end
    end
  end

  generate
    for (genvar half = 0; half < 2 * ENGINES; half++) begin : g_start
      a_line_start_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          waiting_now[half] |-> int'(age_now[half]) <= START_LIMIT)
      else $error("wrc_scheduler: line window in half %0d of engine %0d waited %0d cycles",
                  half % 2, half / 2, age_now[half]);
    end
  endgenerate

endmodule

bind wrc_scheduler wrc_scheduler_checker #(
    .ENGINES     (ENGINES),
    .BUFFER_BEATS(BUFFER_BEATS)
) u_wrc_scheduler_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .half_busy    (half_busy),
    .next_half    (next_half),
    .replay_mask  (replay_mask),
    .start_request(start_request),
    .start_grant  (start_grant),
    .queued       (queued_reg),
    .queue        (queue),
    .empty        (empty),
    .room         (room),
    .pairs_left   (pairs_left),
    .target_valid (target_valid),
    .target_engine(target_engine),
    .line_beats   (line_beats_reg),
    .replay_hold  (replay_hold_reg)
);
