module wrc_progress_formal #(
    parameter int WORDS        = 5,
    parameter int SPACING      = 4,
    parameter int REPLAY_MIN   = 3,
    parameter int LIMIT        = 2 * WORDS,
    parameter int REPLAY_READY = 2,
    parameter int DRAIN        = 2,
    parameter bit TARGET_FOUND = 0
) (
    input logic       clk,
    input logic       replay_pick,
    input logic [1:0] replay_engine,
    input logic [4:0] replay_data_end,
    input logic [3:0] replay_ready,
    input logic       drain_pick
);

  localparam int ENGINES = 4;
  localparam int HALVES = 2 * ENGINES;
  localparam int SLOTS = 2;
  localparam int QUEUE = 8;

  logic [1:0] boot = 2'd0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (boot != 2'd2) boot <= boot + 2'd1;
  end
  assign rst_n = (boot == 2'd2);

  // scheduler, with every line window reserving one beat of a two-beat buffer
  logic [ HALVES-1:0] half_busy;
  logic [ENGINES-1:0] next_half;
  logic [ENGINES-1:0] next_context;
  logic [ENGINES-1:0] running;
  logic [       35:0] pairs_left;
  logic [ENGINES-1:0] loading_mask;
  logic [ENGINES-1:0] replay_mask;
  logic               target_valid;
  logic [        1:0] target_engine;
  logic               target_half;
  logic [ENGINES-1:0] line_candidate;
  logic               reserve_valid;
  logic [        1:0] reserve_engine;
  logic               drain_valid;
  logic [        1:0] drain_engine;
  logic [ENGINES-1:0] start_request;
  logic [       15:0] start_set;
  logic [ENGINES-1:0] start_grant;
  logic               table_read;
  logic               placing;

  wrc_scheduler #(
      .BUFFER_BEATS(2),
      .WINDOW_BEATS(1)
  ) u_scheduler (
      .clk                  (clk),
      .rst_n                (rst_n),
      .half_busy            (half_busy),
      .next_half            (next_half),
      .running              (running),
      .pairs_left           (pairs_left),
      .loading_mask         (loading_mask),
      .replay_mask          (replay_mask),
      .place_beats          (9'd1),
      .placing              (placing),
      .target_valid         (target_valid),
      .target_engine        (target_engine),
      .target_half          (target_half),
      .line_candidate       (line_candidate),
      .reserve_valid        (reserve_valid),
      .reserve_engine       (reserve_engine),
      .reserve_beats        (9'd1),
      .release_valid        (2'b00),
      .release_engine       (4'd0),
      .release_beats        (18'd0),
      .line_pop             (drain_valid ? 4'(1 << drain_engine) : 4'd0),
      .replay_reserve_valid (1'b0),
      .replay_reserve_engine(2'd0),
      .replay_drain_valid   (1'b0),
      .replay_drain_engine  (2'd0),
      .replay_full          (),
      .start_request        (start_request),
      .start_set            (start_set),
      .start_grant          (start_grant),
      .table_read           (table_read),
      .table_set            ()
  );

  // line windows of WORDS words each, due every SPACING cycles as within a codeword, loaded
  // one word a cycle into the target half and ready with their first word
  logic [      2:0] gap;
  logic [SLOTS-1:0] slot_valid;
  wire              line_due = rst_n && gap >= 3'(SPACING);
  assign placing = line_due && target_valid;
  wire              open_slot = slot_valid[0];
  logic [      1:0] slot_engine      [SLOTS];
  logic [SLOTS-1:0] slot_half;
  logic [      2:0] slot_left        [SLOTS];
  logic [SLOTS-1:0] slot_ready_sent;
  logic [SLOTS-1:0] slot_ready_cmd;
  logic             line_open;
  logic [      1:0] line_open_engine;
  logic             line_open_half;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_ready_cmd[slot] = slot_valid[slot] && !slot_ready_sent[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_engine <= '{default: '0};
      slot_half <= '0;
      slot_left <= '{default: '0};
      slot_ready_sent <= '0;
      line_open <= 1'b0;
      line_open_engine <= 2'd0;
      line_open_half <= 1'b0;
      gap <= 3'(SPACING);
    end else begin
      gap <= line_due ? 3'd1 : (gap == 3'd7 ? gap : gap + 3'd1);
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_valid[slot]) begin
          slot_left[slot] <= slot_left[slot] - 3'd1;
          if (slot_left[slot] == 3'd1) slot_valid[slot] <= 1'b0;
          if (slot_ready_cmd[slot]) slot_ready_sent[slot] <= 1'b1;
        end
      end
      line_open <= placing;
      if (placing) begin
        slot_valid[open_slot] <= 1'b1;
        slot_engine[open_slot] <= target_engine;
        slot_half[open_slot] <= target_half;
        slot_left[open_slot] <= 3'(WORDS);
        slot_ready_sent[open_slot] <= 1'b0;
        line_open_engine <= target_engine;
        line_open_half <= target_half;
      end
    end
  end

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      loading_mask[engine] = (slot_valid[0] && slot_engine[0] == 2'(engine)) ||
          (slot_valid[1] && slot_engine[1] == 2'(engine));
    end
  end

  assign reserve_valid  = line_open;
  assign reserve_engine = line_open_engine;

  // replay windows, dispatched as the replay unit may: on an idle engine in a cycle in which no
  // line window is due, while another engine stays a line candidate, with at most two replay
  // windows read at once
  logic [ENGINES-1:0] candidate;
  logic [        1:0] replay_count;
  logic               replay_open;
  logic [        1:0] replay_open_engine;
  logic               replay_open_half;
  logic [        4:0] replay_open_data_end;
  logic [ENGINES-1:0] replay_waiting;
  logic [ENGINES-1:0] replay_half;
  logic [        1:0] replay_wait        [ENGINES];
  logic [ENGINES-1:0] replay_ready_cmd;
  logic [ENGINES-1:0] replay_last;
  wire                dispatch = rst_n && replay_pick;

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      candidate[engine] = !half_busy[2*engine] && !half_busy[2*engine+1] && !running[engine] &&
          !loading_mask[engine] && !replay_mask[engine];
      replay_ready_cmd[engine] = replay_waiting[engine] &&
          (replay_ready[engine] || replay_wait[engine] == 2'(REPLAY_READY));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_count <= 2'd0;
      replay_open <= 1'b0;
      replay_open_engine <= 2'd0;
      replay_open_half <= 1'b0;
      replay_open_data_end <= 5'd0;
      replay_mask <= '0;
      replay_waiting <= '0;
      replay_half <= '0;
      replay_wait <= '{default: '0};
    end else begin
      replay_count <= replay_count + 2'(dispatch) - 2'($countones(replay_last));
      replay_open <= dispatch;
      if (dispatch) begin
        replay_open_engine <= replay_engine;
        replay_open_half <= next_half[replay_engine];
        replay_open_data_end <= replay_data_end;
      end
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (start_grant[engine] && next_context[engine]) replay_mask[engine] <= 1'b0;
        if (dispatch && replay_engine == 2'(engine)) replay_mask[engine] <= 1'b1;
        if (replay_waiting[engine]) replay_wait[engine] <= replay_wait[engine] + 2'd1;
        if (replay_ready_cmd[engine]) replay_waiting[engine] <= 1'b0;
        if (replay_open && replay_open_engine == 2'(engine)) begin
          replay_waiting[engine] <= 1'b1;
          replay_half[engine] <= replay_open_half;
          replay_wait[engine] <= 2'd1;
        end
      end
    end
  end

  // lanes with their engines and input stores left free
  logic [ENGINES-1:0] line_last;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_lane
    wire line_here = line_open && line_open_engine == engine;
    wire replay_here = replay_open && replay_open_engine == engine;
    wire ready_0 = slot_ready_cmd[0] && slot_engine[0] == engine;
    wire ready_1 = slot_ready_cmd[1] && slot_engine[1] == engine;

    wrc_detector_bank_lane u_lane (
        .clk                (clk),
        .rst_n              (rst_n),
        .wr_en              (1'b0),
        .wr_half            (1'b0),
        .wr_index           (8'd0),
        .wr_data            (32'd0),
        .open_valid         (line_here || replay_here),
        .open_half          (replay_here ? replay_open_half : line_open_half),
        .open_first         (1'b1),
        .open_state         (4'd0),
        .open_history       (16'd0),
        .open_set           (4'd0),
        .open_context       (replay_here),
        .end_valid          (line_here || replay_here),
        .end_half           (replay_here ? replay_open_half : line_open_half),
        .end_data_end       (replay_here ? 10'(replay_open_data_end) : 10'(4 * WORDS)),
        .end_erase_from     (10'h3ff),
        .end_codeword_last  (1'b0),
        .end_abort          (1'b0),
        .ready_valid        (ready_0 || ready_1 || replay_ready_cmd[engine]),
        .ready_half         (replay_ready_cmd[engine] ? replay_half[engine] :
                             ready_1 ? slot_half[1] : slot_half[0]),
        .ready_history_valid(1'b0),
        .ready_history      (16'd0),
        .cancel_valid       (1'b0),
        .cancel_half        (1'b0),
        .set_ready          ({16{!table_read}}),
        .start_request      (start_request[engine]),
        .start_set          (start_set[4*engine+:4]),
        .start_grant        (start_grant[engine]),
        .table_data         (1152'd0),
        .half_busy          (half_busy[2*engine+:2]),
        .next_half          (next_half[engine]),
        .next_context       (next_context[engine]),
        .running            (running[engine]),
        .pairs_left         (pairs_left[9*engine+:9]),
        .replay_fetch       (),
        .replay_sub         (),
        .replay_last        (replay_last[engine]),
        .replay_word        (32'd0),
        .replay_prior       (24'd0),
        .window_start       (),
        .pair_valid         (),
        .pair_context       (),
        .pair_llr           (),
        .pair_dec           (),
        .pair_erase         (),
        .pair_emit          (),
        .pair_window_end    (),
        .pair_codeword_end  (),
        .pair_abort         (),
        .done_valid         (),
        .done_set           ()
    );

    assign line_last[engine] = u_lane.last_pair && !u_lane.replay_half;

    // the lane has one ready port
    always_comb begin
      if (rst_n) a_one_ready : assert (!(replay_ready_cmd[engine] && (ready_0 || ready_1)));
    end
  end

  // line reservations drain in placement order, each within DRAIN cycles of its window's
  // last pair once the windows ahead of it have drained
  logic [        1:0] queue_engine[QUEUE];
  logic [        2:0] queue_head;
  logic [        3:0] queue_count;
  logic [        1:0] finished    [ENGINES];
  logic [        1:0] drain_wait;
  wire  [        1:0] head_engine = queue_engine[queue_head];
  wire                drainable = queue_count != 4'd0 && finished[head_engine] != 2'd0;

  assign drain_engine = head_engine;
  assign drain_valid  = drainable && (drain_pick || drain_wait == 2'(DRAIN));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_engine <= '{default: '0};
      queue_head <= 3'd0;
      queue_count <= 4'd0;
      finished <= '{default: '0};
      drain_wait <= 2'd0;
    end else begin
      if (line_open) queue_engine[3'(queue_head+queue_count[2:0])] <= line_open_engine;
      queue_count <= queue_count + 4'(line_open) - 4'(drain_valid);
      if (drain_valid) queue_head <= queue_head + 3'd1;
      drain_wait <= (drainable && !drain_valid) ? drain_wait + 2'd1 : 2'd0;
      for (int engine = 0; engine < ENGINES; engine++) begin
        finished[engine] <= finished[engine] + 2'(line_last[engine]) -
            2'(drain_valid && head_engine == 2'(engine));
      end
    end
  end

  // age of every line window from the cycle its half was taken, as in wrc_scheduler_checker
  logic [HALVES-1:0] busy_seen;
  logic [HALVES-1:0] line_waiting;
  logic [       4:0] age         [HALVES];
  logic [HALVES-1:0] waiting_now;
  logic [       4:0] age_now     [HALVES];

  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      if (half_busy[half] && !busy_seen[half]) begin
        waiting_now[half] = !replay_mask[half/2];
        age_now[half] = 5'd0;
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
      for (int half = 0; half < HALVES; half++) begin
        line_waiting[half] <= waiting_now[half] &&
            !(start_grant[half/2] && next_half[half/2] == half[0]);
        age[half] <= (age_now[half] == 5'h1f) ? age_now[half] : age_now[half] + 5'd1;
      end
    end
  end

  // environment
  always_comb begin
    if (!rst_n) assume (!replay_pick);
    assume (replay_data_end >= 5'(2 * REPLAY_MIN) && replay_data_end <= 5'(4 * WORDS));
    if (replay_pick) begin
      assume (!line_due && candidate[replay_engine] && replay_count < 2'd2);
      assume ((line_candidate & ~4'(1 << replay_engine)) != 4'd0);
    end
  end

  // rule 1
  logic bound_held;
  always_comb begin
    bound_held = 1'b1;
    for (int half = 0; half < HALVES; half++) begin
      if (waiting_now[half] && age_now[half] > 5'(LIMIT)) bound_held = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (TARGET_FOUND) assume (!line_due || target_valid);
      else a_line_target : assert (!line_due || target_valid);
      a_slot_free : assert (!line_due || !(&slot_valid));
      a_line_start_bound : assert (bound_held);
    end
  end

endmodule
