module wrc_dispatch_formal (
    input logic         clk,
    input logic [  7:0] half_busy,
    input logic [  3:0] next_half,
    input logic [  3:0] running,
    input logic [  3:0] loading_mask,
    input logic         place_due,
    input logic         reserve_valid,
    input logic [  1:0] reserve_engine,
    input logic [ 35:0] pairs_left,
    input logic [  8:0] place_beats,
    input logic [  8:0] reserve_beats,
    input logic [  1:0] release_valid,
    input logic [  3:0] release_engine,
    input logic [ 17:0] release_beats,
    input logic [  3:0] line_pop,
    input logic [  1:0] drain_valid,
    input logic [  3:0] drain_engine,
    input logic         replay_start,
    input logic [  1:0] replay_slot,
    input logic [ 47:0] slot_length,
    input logic [ 10:0] prior_entries,
    input logic         prior_full,
    input logic         prior_done,
    input logic         prior_length_error,
    input logic [  3:0] lane_fetch,
    input logic [ 11:0] lane_sub,
    input logic [  3:0] lane_last,
    input logic [  3:0] lane_started,
    input logic [  1:0] rd_ready,
    input logic [  1:0] rd_data_valid
);

  logic [1:0] boot = 2'd0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (boot != 2'd2) boot <= boot + 2'd1;
  end
  assign rst_n = (boot == 2'd2);

  logic       target_valid;
  logic [1:0] target_engine;
  logic       target_half;
  logic [3:0] replay_full;
  logic [3:0] line_candidate;
  logic [3:0] replay_mask;
  logic       open_valid;
  logic [1:0] open_engine;
  logic       replay_end;
  wire        placing = place_due && target_valid;

  wrc_scheduler u_scheduler (
      .clk                  (clk),
      .rst_n                (rst_n),
      .half_busy            (half_busy),
      .next_half            (next_half),
      .running              (running),
      .pairs_left           (pairs_left),
      .loading_mask         (loading_mask),
      .replay_mask          (replay_mask),
      .place_beats          (place_beats),
      .placing              (placing),
      .target_valid         (target_valid),
      .target_engine        (target_engine),
      .target_half          (target_half),
      .line_candidate       (line_candidate),
      .reserve_valid        (reserve_valid),
      .reserve_engine       (reserve_engine),
      .reserve_beats        (reserve_beats),
      .release_valid        (release_valid),
      .release_engine       (release_engine),
      .release_beats        (release_beats),
      .line_pop             (line_pop),
      .replay_reserve_valid (open_valid),
      .replay_reserve_engine(open_engine),
      .replay_drain_valid   (drain_valid[1]),
      .replay_drain_engine  (drain_engine[3:2]),
      .replay_full          (replay_full),
      .start_request        (4'd0),
      .start_set            (16'd0),
      .start_grant          (),
      .table_read           (),
      .table_set            ()
  );

  wrc_detector_bank_replay u_replay (
      .clk               (clk),
      .rst_n             (rst_n),
      .replay_start      (replay_start),
      .replay_slot       (replay_slot),
      .replay_tag        (8'd0),
      .slot_length       (slot_length),
      .slot_set          (12'd0),
      .slot_start        (12'd0),
      .replay_end        (replay_end),
      .prior_entries     (prior_entries),
      .prior_full        (prior_full),
      .prior_done        (prior_done),
      .prior_length_error(prior_length_error),
      .ring_base         (),
      .ring_rd_en        (),
      .ring_rd_entry     (),
      .ring_rd_data      (192'd0),
      .half_busy         (half_busy),
      .running           (running),
      .next_half         (next_half),
      .loading_mask      (loading_mask),
      .place_due         (place_due),
      .line_candidate    (line_candidate),
      .replay_full       (replay_full),
      .open_valid        (open_valid),
      .open_engine       (open_engine),
      .open_half         (),
      .open_first        (),
      .open_state        (),
      .open_set          (),
      .open_data_end     (),
      .open_codeword_last(),
      .open_length_error (),
      .open_tag          (),
      .replay_mask       (replay_mask),
      .ready_valid       (),
      .ready_engine      (),
      .ready_half        (),
      .ready_first       (),
      .ready_history     (),
      .lane_fetch        (lane_fetch),
      .lane_sub          (lane_sub),
      .lane_last         (lane_last),
      .lane_started      (lane_started),
      .lane_word         (),
      .lane_prior        (),
      .rd_valid          (),
      .rd_slot           (),
      .rd_word           (),
      .rd_ready          (rd_ready),
      .rd_data_valid     (rd_data_valid),
      .rd_data           (256'd0)
  );

  // the bank places a line window only on the scheduler's target, one replay at a time,
  // and returns only reservations it holds
  always_comb begin
    if (!rst_n) assume (!replay_start && !place_due);
    if (place_due) assume (target_valid);
    if (reserve_valid) assume (placing && reserve_engine == target_engine);
    if (replay_start) assume (!u_replay.active_reg);
    for (int slot = 0; slot < 3; slot++) assume (slot_length[16*slot+:16] <= 16'd36864);
    assume (reserve_beats <= 9'd128);
    for (int engine = 0; engine < 4; engine++) begin
      if (drain_valid[1] && drain_engine[3:2] == 2'(engine)) begin
        assume (u_scheduler.replay_hold_reg[2*engine+:2] != 2'd0);
      end
      assume (10'(u_scheduler.line_beats_reg[9*engine+:9]) +
              10'(reserve_valid && reserve_engine == 2'(engine) ? reserve_beats : 9'd0) >=
              10'(release_valid[0] && release_engine[1:0] == 2'(engine) ? release_beats[8:0] : 9'd0) +
              10'(release_valid[1] && release_engine[3:2] == 2'(engine) ? release_beats[17:9] : 9'd0) +
              10'(line_pop[engine]));
    end
  end

  // engine state in the cycle the replay unit chose its engine
  wire        dispatch = u_replay.dispatch;
  wire [1:0]  chosen = u_replay.chosen;
  logic       chose_reg;
  logic [1:0] chosen_reg;
  logic       idle_reg;
  logic       last_reg;
  logic       done_reg;
  always_ff @(posedge clk) begin
    chose_reg <= rst_n && dispatch;
    chosen_reg <= chosen;
    idle_reg <= !half_busy[2*chosen] && !half_busy[2*chosen+1] && !running[chosen] &&
        !loading_mask[chosen] && !replay_full[chosen];
    last_reg <= u_replay.window_reg + 7'd1 == u_replay.total_reg;
    done_reg <= prior_done;
  end

  // a window that meets every dispatch condition waits at most one cycle
  wire due = u_replay.active_reg && u_replay.window_reg < u_replay.total_reg &&
      u_replay.priors_loaded && u_replay.stream_free && u_replay.found && u_replay.line_kept &&
      !place_due;
  logic due_reg;
  always_ff @(posedge clk) due_reg <= rst_n && due && !dispatch;

  always_comb begin
    if (rst_n) begin
      a_dispatch_prompt : assert (!(due_reg && due) || dispatch);
      a_open_dispatched : assert (open_valid == chose_reg);
      a_open_engine : assert (!open_valid || open_engine == chosen_reg);
      a_replay_idle : assert (!open_valid || idle_reg);
      a_line_apart : assert (!(placing && (replay_mask[target_engine] ||
                                           (dispatch && chosen == target_engine))));
      a_last_priors : assert (!open_valid || !last_reg || done_reg);
      a_window_count : assert (!u_replay.active_reg || u_replay.total_reg ==
                               7'((u_replay.length_reg + 16'd511) >> 9));
      a_window_range : assert (!u_replay.active_reg || u_replay.window_reg <= u_replay.total_reg);
      a_last_known : assert (!(u_replay.active_reg && u_replay.settled_reg &&
                               u_replay.window_reg < u_replay.total_reg) ||
                             u_replay.next_last_reg == (u_replay.window_reg + 7'd1 == u_replay.total_reg));
      a_replay_reservations : assert (!(dispatch && replay_full[chosen]));
      a_line_kept : assert (!dispatch || (u_replay.spare & ~4'(1 << chosen)) != 4'd0);
    end
  end

endmodule
