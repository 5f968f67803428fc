module wrc_timing_zps (
    input wire clk,
    input wire rst_n,

    // front-end words as they arrive
    input wire        fe_valid,
    input wire [31:0] fe_data,
    input wire        fe_sos,
    input wire [ 1:0] cfg_zps_skip,

    // load point and load values
    output wire        zps_ref,
    output wire [23:0] load_psi,
    output wire [ 1:0] load_q,
    output wire [23:0] load_freq,

    // frequency refinement from the third window
    output wire        refine_ref,
    output wire [23:0] refine_freq
);

  `include "wrc_defs.vh"

  localparam INDEX_W = 5;
  localparam [INDEX_W-1:0] INDEX_MAX = 31;
  localparam [INDEX_W-1:0] WINDOW_WORDS = 5'd4;
  localparam [INDEX_W-1:0] REFINE_GAP = 5'd16;
  localparam [INDEX_W-1:0] ONE_WORD = 5'd1;
  localparam TAG_W = 2;
  localparam [TAG_W-1:0] TAG_A = 2'd0;
  localparam [TAG_W-1:0] TAG_B = 2'd1;
  localparam [TAG_W-1:0] TAG_C = 2'd2;
  localparam ACC_W = 13;
  localparam XY_W = 18;
  localparam ANGLE_W = 16;
  localparam STAGES = 5;
  localparam ITERATIONS = 2 * STAGES;
  localparam FREQ_W = 24;
  localparam FREQ_SHIFT = 10;
  localparam REFINE_SHIFT = 8;

  localparam [ANGLE_W-1:0] QUARTER_TURN = 16'd16384;
  localparam [ANGLE_W-1:0] HALF_SAMPLE = 16'd8192;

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
  wire    [INDEX_W-1:0] word_index;
  wire    [        1:0] skip;
  wire    [INDEX_W-1:0] first_a;
  wire    [INDEX_W-1:0] first_b;
  wire    [INDEX_W-1:0] first_c;
  wire                  in_ab;
  wire                  in_c;
  wire                  in_window;
  wire                  window_start;
  wire                  window_end;
  wire    [  TAG_W-1:0] window_tag;

  assign word_index = fe_sos ? {INDEX_W{1'b0}} : index_reg;
  assign skip = fe_sos ? cfg_zps_skip : skip_reg;
  assign first_a = {3'b000, skip};
  assign first_b = first_a + WINDOW_WORDS;
  assign first_c = first_a + REFINE_GAP;
  assign in_ab = (word_index >= first_a) && (word_index < first_b + WINDOW_WORDS);
  assign in_c = (word_index >= first_c) && (word_index < first_c + WINDOW_WORDS);
  assign in_window = in_ab || in_c;
  assign window_start = (word_index == first_a) || (word_index == first_b) || (word_index == first_c);
  assign window_end = (word_index == first_b - ONE_WORD) || (word_index == first_b + WINDOW_WORDS - ONE_WORD) ||
                      (word_index == first_c + WINDOW_WORDS - ONE_WORD);
  assign window_tag = in_c ? TAG_C : (word_index >= first_b) ? TAG_B : TAG_A;
  assign zps_ref = fe_valid && (word_index == first_b);
  assign refine_ref = fe_valid && (word_index == first_c);

  always @(posedge clk) begin
    if (!rst_n) begin
      index_reg <= INDEX_MAX;
      skip_reg  <= 2'd0;
    end else if (fe_valid) begin
      skip_reg <= skip;
      if (word_index != INDEX_MAX) index_reg <= word_index + 1'b1;
      else index_reg <= INDEX_MAX;
    end
  end

  // window correlation
  wire signed [ACC_W-1:0] lane0 = $signed({{(ACC_W - WRC_FE_W) {fe_data[7]}}, fe_data[7:0]});
  wire signed [ACC_W-1:0] lane1 = $signed({{(ACC_W - WRC_FE_W) {fe_data[15]}}, fe_data[15:8]});
  wire signed [ACC_W-1:0] lane2 = $signed({{(ACC_W - WRC_FE_W) {fe_data[23]}}, fe_data[23:16]});
  wire signed [ACC_W-1:0] lane3 = $signed({{(ACC_W - WRC_FE_W) {fe_data[31]}}, fe_data[31:24]});
  wire signed [ACC_W-1:0] term_i = lane0 - lane2;
  wire signed [ACC_W-1:0] term_q = lane3 - lane1;

  reg signed  [ACC_W-1:0] acc_i_reg;
  reg signed  [ACC_W-1:0] acc_q_reg;
  reg                     acc_done_reg;
  reg         [TAG_W-1:0] acc_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_i_reg    <= {ACC_W{1'b0}};
      acc_q_reg    <= {ACC_W{1'b0}};
      acc_done_reg <= 1'b0;
      acc_tag_reg  <= TAG_A;
    end else if (fe_valid) begin
      acc_done_reg <= in_window && window_end;
      acc_tag_reg  <= window_tag;
      if (in_window) begin
        if (window_start) begin
          acc_i_reg <= term_i;
          acc_q_reg <= term_q;
        end else begin
          acc_i_reg <= acc_i_reg + term_i;
          acc_q_reg <= acc_q_reg + term_q;
        end
      end
    end
  end

  // cordic pre-rotation
  reg pre_valid_reg;
  reg [TAG_W-1:0] pre_tag_reg;
  reg signed [XY_W-1:0] pre_x_reg;
  reg signed [XY_W-1:0] pre_y_reg;
  reg [ANGLE_W-1:0] pre_z_reg;

  wire signed [XY_W-1:0] scaled_i = $signed(
      {{(XY_W - ACC_W - 3) {acc_i_reg[ACC_W-1]}}, acc_i_reg, 3'b000}
  );
  wire signed [XY_W-1:0] scaled_q = $signed(
      {{(XY_W - ACC_W - 3) {acc_q_reg[ACC_W-1]}}, acc_q_reg, 3'b000}
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      pre_valid_reg <= 1'b0;
      pre_tag_reg   <= TAG_A;
      pre_x_reg     <= {XY_W{1'b0}};
      pre_y_reg     <= {XY_W{1'b0}};
      pre_z_reg     <= {ANGLE_W{1'b0}};
    end else if (fe_valid) begin
      pre_valid_reg <= acc_done_reg;
      pre_tag_reg   <= acc_tag_reg;
      if (!acc_q_reg[ACC_W-1]) begin
        pre_x_reg <= scaled_q;
        pre_y_reg <= -scaled_i;
        pre_z_reg <= QUARTER_TURN;
      end else begin
        pre_x_reg <= -scaled_q;
        pre_y_reg <= scaled_i;
        pre_z_reg <= -QUARTER_TURN;
      end
    end
  end

  // cordic iterations, two per stage; the last stage writes the window angles
  reg                      cordic_valid_reg[  0:STAGES-2];
  reg        [  TAG_W-1:0] cordic_tag_reg  [  0:STAGES-2];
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
        cordic_tag_reg[stage]   <= TAG_A;
        cordic_x_reg[stage]     <= {XY_W{1'b0}};
        cordic_y_reg[stage]     <= {XY_W{1'b0}};
        cordic_z_reg[stage]     <= {ANGLE_W{1'b0}};
      end
    end else if (fe_valid) begin
      for (stage = 0; stage < STAGES - 1; stage = stage + 1) begin
        cordic_valid_reg[stage] <= (stage == 0) ? pre_valid_reg : cordic_valid_reg[stage-1];
        cordic_tag_reg[stage]   <= (stage == 0) ? pre_tag_reg : cordic_tag_reg[stage-1];
        cordic_x_reg[stage]     <= iter_x[2*stage+2];
        cordic_y_reg[stage]     <= iter_y[2*stage+2];
        cordic_z_reg[stage]     <= iter_z[2*stage+2];
      end
    end
  end

  // window angles
  reg  [ANGLE_W-1:0] angle_a_reg;
  reg  [ANGLE_W-1:0] angle_b_reg;
  reg  [ANGLE_W-1:0] angle_c_reg;
  reg                angle_b_new_reg;
  wire               last_valid = cordic_valid_reg[STAGES-2];
  wire [  TAG_W-1:0] last_tag = cordic_tag_reg[STAGES-2];

  always @(posedge clk) begin
    if (!rst_n) begin
      angle_a_reg     <= {ANGLE_W{1'b0}};
      angle_b_reg     <= {ANGLE_W{1'b0}};
      angle_c_reg     <= {ANGLE_W{1'b0}};
      angle_b_new_reg <= 1'b0;
    end else if (fe_valid) begin
      angle_b_new_reg <= last_valid && last_tag == TAG_B;
      if (last_valid && last_tag == TAG_A) angle_a_reg <= iter_z[ITERATIONS];
      if (last_valid && last_tag == TAG_B) angle_b_reg <= iter_z[ITERATIONS];
      if (last_valid && last_tag == TAG_C) angle_c_reg <= iter_z[ITERATIONS];
    end
  end

  // frequency estimate from the phase advance between the windows
  wire signed [ANGLE_W-1:0] advance_neg = $signed(angle_a_reg - angle_b_reg);
  wire signed [ANGLE_W+FREQ_SHIFT-1:0] freq_wide = $signed({advance_neg, {FREQ_SHIFT{1'b0}}});
  localparam signed [ANGLE_W+FREQ_SHIFT-1:0] FREQ_MAX = (1 <<< (FREQ_W - 1)) - 1;
  localparam signed [ANGLE_W+FREQ_SHIFT-1:0] FREQ_MIN = -(1 <<< (FREQ_W - 1));

  assign load_freq = (freq_wide > FREQ_MAX) ? FREQ_MAX[FREQ_W-1:0] :
                     (freq_wide < FREQ_MIN) ? FREQ_MIN[FREQ_W-1:0] : freq_wide[FREQ_W-1:0];

  // the refinement spans 16 words instead of 4
  wire [ANGLE_W-1:0] refine_neg = angle_a_reg - angle_c_reg;
  assign refine_freq = {refine_neg, {REFINE_SHIFT{1'b0}}};

  // first positive preamble bit after the window boundary, -ZA - D/2 - 1/2 sample; the
  // constant part comes with angle A so that only two adds follow angle B
  reg [ANGLE_W-1:0] start_a_reg;

  always @(posedge clk) begin
    if (!rst_n) start_a_reg <= {ANGLE_W{1'b0}};
    else if (fe_valid && last_valid && last_tag == TAG_A)
      start_a_reg <= -iter_z[ITERATIONS] - HALF_SAMPLE;
  end

  wire signed [ANGLE_W-1:0] advance = $signed(angle_b_reg - angle_a_reg);
  wire signed [ANGLE_W-1:0] half_advance = advance >>> 1;
  wire        [ANGLE_W-1:0] first_bit = start_a_reg - $unsigned(half_advance);
  reg         [       23:0] load_psi_reg;
  reg         [        1:0] load_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_psi_reg <= 24'd0;
      load_q_reg   <= 2'd0;
    end else if (fe_valid && angle_b_new_reg) begin
      load_psi_reg <= {first_bit[13:0], 10'd0};
      load_q_reg   <= -first_bit[15:14];
    end
  end

  assign load_psi = load_psi_reg;
  assign load_q   = load_q_reg;

endmodule
