module wrc_timing_zps (
    input wire clk,
    input wire rst_n,

    // front-end words as they arrive
    input wire        fe_valid,
    input wire [31:0] fe_data,
    input wire [ 3:0] fe_erase,
    input wire        fe_sos,
    input wire        fe_eos,
    input wire        fe_afe_step,
    input wire [ 1:0] cfg_zps_skip,

    // sector values latched at the commit
    input wire               sector_fit,
    input wire signed [23:0] sector_freq,
    input wire signed [15:0] sector_prog,
    input wire        [15:0] sector_clamp,

    // load point and load values
    output wire               zps_ref,
    output wire               fit_ready,
    output wire signed [23:0] fit_freq,
    output wire               fit_clamped,
    output wire               load_ready,
    output wire        [24:0] load_phi,
    output wire        [ 1:0] load_q
);

  `include "wrc_defs.vh"

  localparam INDEX_W = 6;
  localparam [INDEX_W-1:0] INDEX_MAX = 63;
  localparam BLOCKS = 22;
  localparam [INDEX_W-1:0] LAST_BLOCK = BLOCKS - 1;
  localparam [INDEX_W-1:0] LOAD_WORD = 14;
  localparam BLOCK_W = 5;
  localparam LANE_W = 10;
  localparam SUM_W = 15;
  localparam XY_W = 18;
  localparam ANGLE_W = 16;
  localparam STAGES = 5;
  localparam ITERATIONS = 2 * STAGES;
  localparam FIT_W = 30;
  localparam I_W = 24;
  localparam WINDOW_W = 26;

  localparam [ANGLE_W-1:0] QUARTER_TURN = 16'd16384;

  // arctangent of 2^-i in 2^-16 turn
  function [ANGLE_W-1:0] atan_turns;
    input integer iteration;
    begin
      case (iteration)
        0: atan_turns = 16'd8192;
        1: atan_turns = 16'd4836;
        2: atan_turns = 16'd2555;
        3: atan_turns = 16'd1297;
        4: atan_turns = 16'd651;
        5: atan_turns = 16'd326;
        6: atan_turns = 16'd163;
        7: atan_turns = 16'd81;
        8: atan_turns = 16'd41;
        default: atan_turns = 16'd20;
      endcase
    end
  endfunction

  integer               stage;
  integer               step;

  // word index since the sos word
  reg     [INDEX_W-1:0] index_reg;
  reg     [        1:0] skip_reg;
  reg                   window_ok_reg;
  reg                   window_erased_reg;
  reg                   sum_go_reg;
  wire    [INDEX_W-1:0] word_index = fe_sos ? {INDEX_W{1'b0}} : index_reg;
  wire    [        1:0] skip = fe_sos ? cfg_zps_skip : skip_reg;
  wire    [INDEX_W-1:0] relative = word_index - {4'd0, skip};
  wire                  in_window = (word_index >= {4'd0, skip}) && (relative <= LAST_BLOCK);
  wire                  window_last = in_window && (relative == LAST_BLOCK);
  wire                  block_marked = in_window && fe_afe_step;

  assign zps_ref = fe_valid && (word_index >= {4'd0, skip}) && (relative == LOAD_WORD);

  always @(posedge clk) begin
    if (!rst_n) begin
      index_reg         <= INDEX_MAX;
      skip_reg          <= 2'd0;
      window_ok_reg     <= 1'b0;
      window_erased_reg <= 1'b0;
    end else if (fe_valid) begin
      skip_reg <= skip;
      if (word_index != INDEX_MAX) index_reg <= word_index + 1'b1;
      else index_reg <= INDEX_MAX;
      // an eos before the last window word leaves the sector without a load
      if (fe_sos) window_ok_reg <= !fe_eos;
      else if (fe_eos && index_reg < {4'd0, skip_reg} + LAST_BLOCK) window_ok_reg <= 1'b0;
      // a zeroed lane gives its block a fixed angle, which the fit cannot tell from the preamble
      if (fe_sos) window_erased_reg <= in_window && (fe_erase != 4'd0);
      else if (in_window && (fe_erase != 4'd0)) window_erased_reg <= 1'b1;
    end
  end

  // verdict of the window in the pipeline, kept until the next window ends, because the next sos
  // can arrive before the window's results leave
  reg result_ok_reg;
  reg result_erased_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_ok_reg     <= 1'b0;
      result_erased_reg <= 1'b0;
    end else if (fe_valid && sum_go_reg) begin
      result_ok_reg     <= window_ok_reg;
      result_erased_reg <= window_erased_reg;
    end
  end

  wire fit_used = sector_fit && !result_erased_reg;

  // block values of the 2t bin, erased lanes as zero
  wire signed [LANE_W-1:0] lane0 = $signed(
      fe_erase[0] ? {LANE_W{1'b0}} : {{2{fe_data[7]}}, fe_data[7:0]}
  );
  wire signed [LANE_W-1:0] lane1 = $signed(
      fe_erase[1] ? {LANE_W{1'b0}} : {{2{fe_data[15]}}, fe_data[15:8]}
  );
  wire signed [LANE_W-1:0] lane2 = $signed(
      fe_erase[2] ? {LANE_W{1'b0}} : {{2{fe_data[23]}}, fe_data[23:16]}
  );
  wire signed [LANE_W-1:0] lane3 = $signed(
      fe_erase[3] ? {LANE_W{1'b0}} : {{2{fe_data[31]}}, fe_data[31:24]}
  );

  reg signed [SUM_W-1:0] sum_i_reg;
  reg signed [SUM_W-1:0] sum_q_reg;

  wire signed [SUM_W-1:0] term_i = $signed(
      {{(SUM_W - LANE_W) {lane0[LANE_W-1]}}, lane0}
  ) - $signed(
      {{(SUM_W - LANE_W) {lane2[LANE_W-1]}}, lane2}
  );
  wire signed [SUM_W-1:0] term_q = $signed(
      {{(SUM_W - LANE_W) {lane3[LANE_W-1]}}, lane3}
  ) - $signed(
      {{(SUM_W - LANE_W) {lane1[LANE_W-1]}}, lane1}
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_i_reg  <= {SUM_W{1'b0}};
      sum_q_reg  <= {SUM_W{1'b0}};
      sum_go_reg <= 1'b0;
    end else if (fe_valid) begin
      sum_go_reg <= window_last;
      if (in_window && relative == {INDEX_W{1'b0}}) begin
        sum_i_reg <= term_i;
        sum_q_reg <= term_q;
      end else if (in_window) begin
        sum_i_reg <= sum_i_reg + term_i;
        sum_q_reg <= sum_q_reg + term_q;
      end
    end
  end

  // sums of the second segment, restarted at each marked block
  reg signed [SUM_W-1:0] second_i_reg;
  reg signed [SUM_W-1:0] second_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      second_i_reg <= {SUM_W{1'b0}};
      second_q_reg <= {SUM_W{1'b0}};
    end else if (fe_valid) begin
      if (in_window && (relative == {INDEX_W{1'b0}} || block_marked)) begin
        second_i_reg <= term_i;
        second_q_reg <= term_q;
      end else if (in_window) begin
        second_i_reg <= second_i_reg + term_i;
        second_q_reg <= second_q_reg + term_q;
      end
    end
  end

  // sums of the first segment, the blocks before the last marked block. a marked block 0 takes the
  // last window's sums, which no load uses, because that block splits nothing
  reg signed [SUM_W-1:0] first_i_reg;
  reg signed [SUM_W-1:0] first_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_i_reg <= {SUM_W{1'b0}};
      first_q_reg <= {SUM_W{1'b0}};
    end else if (fe_valid && block_marked) begin
      first_i_reg <= sum_i_reg;
      first_q_reg <= sum_q_reg;
    end
  end

  // cordic pre-rotation of a block as it arrives, scaled by 32
  reg pre_valid_reg;
  reg pre_mark_reg;
  reg [BLOCK_W-1:0] pre_index_reg;
  reg signed [XY_W-1:0] pre_x_reg;
  reg signed [XY_W-1:0] pre_y_reg;
  reg [ANGLE_W-1:0] pre_z_reg;

  wire signed [XY_W-1:0] block_i_scaled = $signed(
      {{(XY_W - LANE_W - 5) {term_i[LANE_W-1]}}, term_i[LANE_W-1:0], 5'd0}
  );
  wire signed [XY_W-1:0] block_q_scaled = $signed(
      {{(XY_W - LANE_W - 5) {term_q[LANE_W-1]}}, term_q[LANE_W-1:0], 5'd0}
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      pre_valid_reg <= 1'b0;
      pre_mark_reg  <= 1'b0;
      pre_index_reg <= {BLOCK_W{1'b0}};
      pre_x_reg     <= {XY_W{1'b0}};
      pre_y_reg     <= {XY_W{1'b0}};
      pre_z_reg     <= {ANGLE_W{1'b0}};
    end else if (fe_valid) begin
      pre_valid_reg <= in_window;
      pre_mark_reg  <= block_marked;
      pre_index_reg <= relative[BLOCK_W-1:0];
      if (!block_q_scaled[XY_W-1]) begin
        pre_x_reg <= block_q_scaled;
        pre_y_reg <= -block_i_scaled;
        pre_z_reg <= QUARTER_TURN;
      end else begin
        pre_x_reg <= -block_q_scaled;
        pre_y_reg <= block_i_scaled;
        pre_z_reg <= -QUARTER_TURN;
      end
    end
  end

  // cordic iterations, two per stage; the last stage writes the block angle
  reg                      cordic_valid_reg[  0:STAGES-2];
  reg                      cordic_mark_reg [  0:STAGES-2];
  reg        [BLOCK_W-1:0] cordic_index_reg[  0:STAGES-2];
  reg signed [   XY_W-1:0] cordic_x_reg    [  0:STAGES-2];
  reg signed [   XY_W-1:0] cordic_y_reg    [  0:STAGES-2];
  reg        [ANGLE_W-1:0] cordic_z_reg    [  0:STAGES-2];

  reg signed [   XY_W-1:0] iter_x          [0:ITERATIONS];
  reg signed [   XY_W-1:0] iter_y          [0:ITERATIONS];
  reg        [ANGLE_W-1:0] iter_z          [0:ITERATIONS];
  reg signed [   XY_W-1:0] start_x;
  reg signed [   XY_W-1:0] start_y;
  reg        [ANGLE_W-1:0] start_z;

  always @(*) begin
    for (step = 0; step <= ITERATIONS; step = step + 1) begin
      iter_x[step] = {XY_W{1'b0}};
      iter_y[step] = {XY_W{1'b0}};
      iter_z[step] = {ANGLE_W{1'b0}};
    end
    for (step = 0; step < ITERATIONS; step = step + 1) begin
      if (step == 0) begin
        start_x = pre_x_reg;
        start_y = pre_y_reg;
        start_z = pre_z_reg;
      end else if (step % 2 == 0) begin
        start_x = cordic_x_reg[step/2-1];
        start_y = cordic_y_reg[step/2-1];
        start_z = cordic_z_reg[step/2-1];
      end else begin
        start_x = iter_x[step];
        start_y = iter_y[step];
        start_z = iter_z[step];
      end
      if (!start_y[XY_W-1]) begin
        iter_x[step+1] = start_x + (start_y >>> step);
        iter_y[step+1] = start_y - (start_x >>> step);
        iter_z[step+1] = start_z + atan_turns(step);
      end else begin
        iter_x[step+1] = start_x - (start_y >>> step);
        iter_y[step+1] = start_y + (start_x >>> step);
        iter_z[step+1] = start_z - atan_turns(step);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < STAGES - 1; stage = stage + 1) begin
        cordic_valid_reg[stage] <= 1'b0;
        cordic_mark_reg[stage]  <= 1'b0;
        cordic_index_reg[stage] <= {BLOCK_W{1'b0}};
        cordic_x_reg[stage]     <= {XY_W{1'b0}};
        cordic_y_reg[stage]     <= {XY_W{1'b0}};
        cordic_z_reg[stage]     <= {ANGLE_W{1'b0}};
      end
    end else if (fe_valid) begin
      for (stage = 0; stage < STAGES - 1; stage = stage + 1) begin
        cordic_valid_reg[stage] <= (stage == 0) ? pre_valid_reg : cordic_valid_reg[stage-1];
        cordic_mark_reg[stage]  <= (stage == 0) ? pre_mark_reg : cordic_mark_reg[stage-1];
        cordic_index_reg[stage] <= (stage == 0) ? pre_index_reg : cordic_index_reg[stage-1];
        cordic_x_reg[stage]     <= iter_x[2*stage+2];
        cordic_y_reg[stage]     <= iter_y[2*stage+2];
        cordic_z_reg[stage]     <= iter_z[2*stage+2];
      end
    end
  end

  // block angles
  wire               last_valid = cordic_valid_reg[STAGES-2];
  wire               last_mark = cordic_mark_reg[STAGES-2];
  wire [BLOCK_W-1:0] last_index = cordic_index_reg[STAGES-2];

  reg                angle_valid_reg;
  reg                angle_mark_reg;
  reg  [BLOCK_W-1:0] angle_index_reg;
  reg  [ANGLE_W-1:0] angle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      angle_valid_reg <= 1'b0;
      angle_mark_reg  <= 1'b0;
      angle_index_reg <= {BLOCK_W{1'b0}};
      angle_reg       <= {ANGLE_W{1'b0}};
    end else if (fe_valid) begin
      angle_valid_reg <= last_valid;
      if (last_valid) begin
        angle_mark_reg  <= last_mark;
        angle_index_reg <= last_index;
        angle_reg       <= iter_z[ITERATIONS];
      end
    end
  end

  // angles of the window sums and of the two segments' sums, scaled by 2, on cordics of their own
  // with one iteration a step. the next window's first block can follow the last block directly, so
  // the block cordic has no step for the sums. a window's sums come at most once in 22 steps, and the
  // ten iterations end in the step before the mean of the segment phases reads the angles
  localparam ITERATION_W = 4;
  localparam [ITERATION_W-1:0] LAST_ITERATION = ITERATIONS - 1;

  reg centre_busy_reg;
  reg [ITERATION_W-1:0] centre_iteration_reg;
  reg signed [XY_W-1:0] centre_x_reg;
  reg signed [XY_W-1:0] centre_y_reg;
  reg [ANGLE_W-1:0] centre_z_reg;
  reg signed [XY_W-1:0] second_x_reg;
  reg signed [XY_W-1:0] second_y_reg;
  reg signed [XY_W-1:0] first_x_reg;
  reg signed [XY_W-1:0] first_y_reg;
  reg [ANGLE_W-1:0] first_z_reg;
  reg [ANGLE_W-1:0] span_reg;

  wire signed [XY_W-1:0] sum_i_scaled = $signed(
      {{(XY_W - SUM_W - 1) {sum_i_reg[SUM_W-1]}}, sum_i_reg, 1'b0}
  );
  wire signed [XY_W-1:0] sum_q_scaled = $signed(
      {{(XY_W - SUM_W - 1) {sum_q_reg[SUM_W-1]}}, sum_q_reg, 1'b0}
  );
  wire signed [XY_W-1:0] second_i_scaled = $signed(
      {{(XY_W - SUM_W - 1) {second_i_reg[SUM_W-1]}}, second_i_reg, 1'b0}
  );
  wire signed [XY_W-1:0] second_q_scaled = $signed(
      {{(XY_W - SUM_W - 1) {second_q_reg[SUM_W-1]}}, second_q_reg, 1'b0}
  );
  wire signed [XY_W-1:0] first_i_scaled = $signed(
      {{(XY_W - SUM_W - 1) {first_i_reg[SUM_W-1]}}, first_i_reg, 1'b0}
  );
  wire signed [XY_W-1:0] first_q_scaled = $signed(
      {{(XY_W - SUM_W - 1) {first_q_reg[SUM_W-1]}}, first_q_reg, 1'b0}
  );
  wire signed [XY_W-1:0] centre_x_shifted = centre_x_reg >>> centre_iteration_reg;
  wire signed [XY_W-1:0] centre_y_shifted = centre_y_reg >>> centre_iteration_reg;
  wire signed [XY_W-1:0] second_x_shifted = second_x_reg >>> centre_iteration_reg;
  wire signed [XY_W-1:0] second_y_shifted = second_y_reg >>> centre_iteration_reg;
  wire signed [XY_W-1:0] first_x_shifted = first_x_reg >>> centre_iteration_reg;
  wire signed [XY_W-1:0] first_y_shifted = first_y_reg >>> centre_iteration_reg;
  wire [ANGLE_W-1:0] centre_atan = atan_turns($signed({28'd0, centre_iteration_reg}));
  wire centre_start = fe_valid && sum_go_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      centre_busy_reg      <= 1'b0;
      centre_iteration_reg <= {ITERATION_W{1'b0}};
      centre_x_reg         <= {XY_W{1'b0}};
      centre_y_reg         <= {XY_W{1'b0}};
      centre_z_reg         <= {ANGLE_W{1'b0}};
    end else if (centre_start) begin
      centre_busy_reg      <= 1'b1;
      centre_iteration_reg <= {ITERATION_W{1'b0}};
      if (!sum_q_scaled[XY_W-1]) begin
        centre_x_reg <= sum_q_scaled;
        centre_y_reg <= -sum_i_scaled;
        centre_z_reg <= QUARTER_TURN;
      end else begin
        centre_x_reg <= -sum_q_scaled;
        centre_y_reg <= sum_i_scaled;
        centre_z_reg <= -QUARTER_TURN;
      end
    end else if (fe_valid && centre_busy_reg) begin
      centre_busy_reg      <= centre_iteration_reg != LAST_ITERATION;
      centre_iteration_reg <= centre_iteration_reg + 1'b1;
      if (!centre_y_reg[XY_W-1]) begin
        centre_x_reg <= centre_x_reg + centre_y_shifted;
        centre_y_reg <= centre_y_reg - centre_x_shifted;
        centre_z_reg <= centre_z_reg + centre_atan;
      end else begin
        centre_x_reg <= centre_x_reg - centre_y_shifted;
        centre_y_reg <= centre_y_reg + centre_x_shifted;
        centre_z_reg <= centre_z_reg - centre_atan;
      end
    end
  end

  // the segments' cordics run in step with the centre cordic and share its count
  always @(posedge clk) begin
    if (!rst_n) begin
      second_x_reg <= {XY_W{1'b0}};
      second_y_reg <= {XY_W{1'b0}};
    end else if (centre_start) begin
      if (!second_q_scaled[XY_W-1]) begin
        second_x_reg <= second_q_scaled;
        second_y_reg <= -second_i_scaled;
      end else begin
        second_x_reg <= -second_q_scaled;
        second_y_reg <= second_i_scaled;
      end
    end else if (fe_valid && centre_busy_reg) begin
      if (!second_y_reg[XY_W-1]) begin
        second_x_reg <= second_x_reg + second_y_shifted;
        second_y_reg <= second_y_reg - second_x_shifted;
      end else begin
        second_x_reg <= second_x_reg - second_y_shifted;
        second_y_reg <= second_y_reg + second_x_shifted;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      first_x_reg <= {XY_W{1'b0}};
      first_y_reg <= {XY_W{1'b0}};
      first_z_reg <= {ANGLE_W{1'b0}};
    end else if (centre_start) begin
      if (!first_q_scaled[XY_W-1]) begin
        first_x_reg <= first_q_scaled;
        first_y_reg <= -first_i_scaled;
        first_z_reg <= QUARTER_TURN;
      end else begin
        first_x_reg <= -first_q_scaled;
        first_y_reg <= first_i_scaled;
        first_z_reg <= -QUARTER_TURN;
      end
    end else if (fe_valid && centre_busy_reg) begin
      if (!first_y_reg[XY_W-1]) begin
        first_x_reg <= first_x_reg + first_y_shifted;
        first_y_reg <= first_y_reg - first_x_shifted;
        first_z_reg <= first_z_reg + centre_atan;
      end else begin
        first_x_reg <= first_x_reg - first_y_shifted;
        first_y_reg <= first_y_reg + first_x_shifted;
        first_z_reg <= first_z_reg - centre_atan;
      end
    end
  end

  // the second segment's angle is kept as its difference from the first one's, Zb - Za, so that
  // the mean of the two needs no subtraction in the step after the last iteration
  localparam [ANGLE_W-1:0] HALF_TURN = 16'd32768;

  wire second_rises = !second_y_reg[XY_W-1];
  wire first_rises = !first_y_reg[XY_W-1];
  wire [ANGLE_W-1:0] span_step = (second_rises == first_rises) ? {ANGLE_W{1'b0}} :
      second_rises ? {centre_atan[ANGLE_W-2:0], 1'b0} : -{centre_atan[ANGLE_W-2:0], 1'b0};

  always @(posedge clk) begin
    if (!rst_n) begin
      span_reg <= {ANGLE_W{1'b0}};
    end else if (centre_start) begin
      span_reg <= (second_q_scaled[XY_W-1] == first_q_scaled[XY_W-1]) ? {ANGLE_W{1'b0}} : HALF_TURN;
    end else if (fe_valid && centre_busy_reg) begin
      span_reg <= span_reg + span_step;
    end
  end

  // frequency fit of the block angles
  wire                      fit_raw_valid;
  wire signed [  FIT_W-1:0] fit_raw;
  wire        [BLOCK_W-1:0] fit_split;

  wrc_timing_zps_fit u_fit (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (fe_valid),
      .angle_valid(angle_valid_reg),
      .angle_mark (angle_mark_reg),
      .angle_index(angle_index_reg),
      .angle      (angle_reg),
      .fit_valid  (fit_raw_valid),
      .fit_raw    (fit_raw),
      .fit_split  (fit_split)
  );

  // clamp to the window around the programmed word; the bounds and their 24-bit form are
  // sector constants, registered ahead of the fit
  localparam signed [FIT_W-1:0] I_MAX = (1 <<< (I_W - 1)) - 1;
  localparam signed [FIT_W-1:0] I_MIN = -(1 <<< (I_W - 1));

  wire signed [17:0] prog_wide = $signed({{2{sector_prog[15]}}, sector_prog});
  wire signed [17:0] clamp_wide = $signed({2'b00, sector_clamp});
  wire signed [17:0] window_low = prog_wide - clamp_wide;
  wire signed [17:0] window_high = prog_wide + clamp_wide;
  wire signed [FIT_W-1:0] low_next = $signed(
      {{(FIT_W - WINDOW_W) {window_low[17]}}, window_low, 8'd0}
  );
  wire signed [FIT_W-1:0] high_next = $signed(
      {{(FIT_W - WINDOW_W) {window_high[17]}}, window_high, 8'd0}
  );

  reg signed [FIT_W-1:0] fit_low_reg;
  reg signed [FIT_W-1:0] fit_high_reg;
  reg signed [FIT_W-1:0] fit_floor_reg;
  reg signed [FIT_W-1:0] fit_ceiling_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fit_low_reg     <= {FIT_W{1'b0}};
      fit_high_reg    <= {FIT_W{1'b0}};
      fit_floor_reg   <= {FIT_W{1'b0}};
      fit_ceiling_reg <= {FIT_W{1'b0}};
    end else begin
      fit_low_reg     <= low_next;
      fit_high_reg    <= high_next;
      fit_floor_reg   <= (low_next > I_MAX) ? I_MAX : (low_next < I_MIN) ? I_MIN : low_next;
      fit_ceiling_reg <= (high_next > I_MAX) ? I_MAX : (high_next < I_MIN) ? I_MIN : high_next;
    end
  end

  wire fit_below = fit_raw < fit_low_reg;
  wire fit_above = fit_raw > fit_high_reg;
  // sat24 of the clamp equals the clamp to the bounds in 24 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [FIT_W-1:0] fit_windowed = (fit_raw < fit_floor_reg) ? fit_floor_reg :
                                         (fit_raw > fit_ceiling_reg) ? fit_ceiling_reg : fit_raw;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [I_W-1:0] fit_saturated = $signed(fit_windowed[I_W-1:0]);

  reg fit_ready_reg;
  reg fit_clamped_reg;
  reg signed [I_W-1:0] fit_freq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fit_ready_reg   <= 1'b0;
      fit_clamped_reg <= 1'b0;
      fit_freq_reg    <= {I_W{1'b0}};
    end else if (fe_valid) begin
      // held to the load step, which the sector logic also uses for the fit status
      if (fit_raw_valid) fit_ready_reg <= result_ok_reg && fit_used;
      else if (load_ready) fit_ready_reg <= 1'b0;
      if (fit_raw_valid) begin
        fit_clamped_reg <= fit_below || fit_above;
        fit_freq_reg    <= fit_saturated;
      end
    end
  end

  // load phase from the angles of the sums
  wire signed [I_W-1:0] load_freq = fit_used ? fit_saturated : sector_freq;

  wrc_timing_zps_load u_load (
      .clk         (clk),
      .rst_n       (rst_n),
      .step        (fe_valid),
      .start       (fit_raw_valid),
      .freq        (load_freq),
      .split       (fit_split),
      .window_ok   (result_ok_reg),
      .centre_angle(centre_z_reg),
      .first_angle (first_z_reg),
      .span        (span_reg),
      .load_ready  (load_ready),
      .load_phi    (load_phi),
      .load_q      (load_q)
  );

  assign fit_ready   = fit_ready_reg;
  assign fit_freq    = fit_freq_reg;
  assign fit_clamped = fit_clamped_reg;

endmodule
