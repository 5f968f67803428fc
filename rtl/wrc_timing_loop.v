module wrc_timing_loop (
    input wire clk,
    input wire rst_n,
    input wire step,

    // tracking take of the nco step of cycle j times the normalized gains, in the step of j + 2
    input wire signed [37:0] track_product_p,
    input wire signed [37:0] track_product_i,
    input wire        [ 5:0] track_shift_p,
    input wire        [ 5:0] track_shift_i,

    // output word of cycle k in the step of cycle k + 4
    input wire        cycle_valid,
    input wire        cycle_acq,
    input wire        cycle_link,
    input wire [ 4:0] cycle_use,
    input wire [ 4:0] cycle_label,
    input wire [ 2:0] cycle_count,
    input wire [39:0] cycle_data,
    input wire [ 4:0] cycle_erase,
    input wire [ 4:0] acq_shift_p,
    input wire [ 4:0] acq_shift_i,
    input wire [ 2:0] acq_comp,

    // loop filter, cycle k in the step of cycle k + 5
    input wire               clear,
    input wire               commit,
    input wire signed [23:0] commit_value,
    input wire               preset,
    input wire signed [23:0] preset_value,

    output wire signed [23:0] correction,
    output wire signed [23:0] integrator,
    output reg                evt_freq_sat_reg,
    output reg                evt_phase_sat_reg
);

  localparam LANES = 5;
  localparam SAMPLE_W = 8;
  localparam E_W = 12;
  localparam ACQ_SCALE = 17;
  localparam TRACK_SCALE = 12;
  localparam TRACK_W = 38;
  localparam WIDE_W = TRACK_W + TRACK_SCALE;
  localparam LE_W = 32;
  localparam P_W = 24;
  localparam I_W = 24;
  localparam HIST_W = P_W + 2;
  localparam HELD_W = 26;
  localparam DIFF_W = HELD_W + 2;

  localparam signed [DIFF_W-1:0] P_MAX = (1 <<< (P_W - 1)) - 1;
  localparam signed [DIFF_W-1:0] P_MIN = -(1 <<< (P_W - 1));
  localparam signed [HELD_W+1:0] I_MAX = (1 <<< (I_W - 1)) - 1;
  localparam signed [HELD_W+1:0] I_MIN = -(1 <<< (I_W - 1));
  localparam signed [LE_W-1:0] HELD_MAX = (1 <<< (HELD_W - 1)) - 1;
  localparam signed [LE_W-1:0] HELD_MIN = -(1 <<< (HELD_W - 1));

  integer                   lane;

  // acquisition detector against the known pattern; every term is formed in parallel and
  // summed in one tree, with the two's complement carries of the inverted operands counted apart
  reg signed [SAMPLE_W-1:0] last_sample_reg;
  reg                       last_label_reg;
  reg                       last_erase_reg;

  reg        [   LANES-1:0] lane_in;
  reg        [     E_W-1:0] y_wide          [  0:LANES];
  reg        [     E_W-1:0] operand_a       [0:LANES-1];
  reg        [     E_W-1:0] operand_b       [  0:LANES];
  reg        [         3:0] inverted;
  reg        [     E_W-1:0] acq_sum;
  reg        [         2:0] lane_index;
  reg signed [SAMPLE_W-1:0] end_sample;
  reg                       end_label;
  reg                       end_erase;

  always @(*) begin
    // y_wide[0] is the last sample of the previous cycle, y_wide[j + 1] lane j
    y_wide[0] = {{(E_W - SAMPLE_W) {last_sample_reg[SAMPLE_W-1]}}, $unsigned(last_sample_reg)};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_index = lane[2:0];
      y_wide[lane+1] = {
        {(E_W - SAMPLE_W) {cycle_data[SAMPLE_W*lane+SAMPLE_W-1]}},
        cycle_data[SAMPLE_W*lane+:SAMPLE_W]
      };
      if (lane == 0)
        lane_in[lane] = cycle_use[lane] && cycle_link && !cycle_erase[lane] && !last_erase_reg;
      else
        lane_in[lane] = (lane_index < cycle_count) && cycle_use[lane] && !cycle_erase[lane] && !cycle_erase[lane-1];
    end

    // the term of lane j is P[j-1] * y[j] - P[j] * y[j-1]
    inverted = 4'd0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (!lane_in[lane]) operand_a[lane] = {E_W{1'b0}};
      else if ((lane == 0) ? last_label_reg : cycle_label[lane-1]) operand_a[lane] = y_wide[lane+1];
      else begin
        operand_a[lane] = ~y_wide[lane+1];
        inverted = inverted + 4'd1;
      end
      if (!lane_in[lane]) operand_b[lane] = {E_W{1'b0}};
      else if (!cycle_label[lane]) operand_b[lane] = y_wide[lane];
      else begin
        operand_b[lane] = ~y_wide[lane];
        inverted = inverted + 4'd1;
      end
    end
    operand_b[LANES] = {{(E_W - 4) {1'b0}}, inverted};
    acq_sum = operand_a[0] + operand_a[1] + operand_a[2] + operand_a[3] + operand_a[4] + operand_b[0] +
              operand_b[1] + operand_b[2] + operand_b[3] + operand_b[4] + operand_b[5];

    end_sample = last_sample_reg;
    end_label = last_label_reg;
    end_erase = last_erase_reg;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_index = lane[2:0];
      if (lane_index + 3'd1 == cycle_count) begin
        end_sample = $signed(cycle_data[SAMPLE_W*lane+:SAMPLE_W]);
        end_label  = cycle_label[lane];
        end_erase  = cycle_erase[lane];
      end
    end
  end

  wire signed [E_W-1:0] acq_error = $signed(acq_sum);

  always @(posedge clk) begin
    if (!rst_n) begin
      last_sample_reg <= {SAMPLE_W{1'b0}};
      last_label_reg  <= 1'b0;
      last_erase_reg  <= 1'b0;
    end else if (step && cycle_valid) begin
      last_sample_reg <= end_sample;
      last_label_reg  <= end_label;
      last_erase_reg  <= end_erase;
    end
  end

  // loop error of the cycle
  wire signed [LE_W-1:0] acq_wide = $signed(
      {{(LE_W - E_W - ACQ_SCALE) {acq_error[E_W-1]}}, acq_error, {ACQ_SCALE{1'b0}}}
  );
  wire signed [LE_W-1:0] acq_p_shifted = acq_wide >>> acq_shift_p;
  wire signed [LE_W-1:0] acq_i_shifted = acq_wide >>> acq_shift_i;
  localparam signed [LE_W-1:0] LE_ZERO = 0;
  wire signed [LE_W-1:0] acq_p = (acq_shift_p == 5'd0) ? LE_ZERO : acq_p_shifted;
  wire signed [LE_W-1:0] acq_i = (acq_shift_i == 5'd0) ? LE_ZERO : acq_i_shifted;

  // tracking error with its shift
  wire signed [WIDE_W-1:0] track_p_wide = $signed(
      {track_product_p, {TRACK_SCALE{1'b0}}}
  ) >>> track_shift_p;
  wire signed [WIDE_W-1:0] track_i_wide = $signed(
      {track_product_i, {TRACK_SCALE{1'b0}}}
  ) >>> track_shift_i;

  // clamping to the held width equals the chapter's sat32 followed by the held clamp
  localparam signed [WIDE_W-1:0] HELD_MAX_WIDE = (1 <<< (HELD_W - 1)) - 1;
  localparam signed [WIDE_W-1:0] HELD_MIN_WIDE = -(1 <<< (HELD_W - 1));

  function signed [HELD_W-1:0] held_wide;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > HELD_MAX_WIDE) held_wide = $signed(HELD_MAX_WIDE[HELD_W-1:0]);
      else if (value < HELD_MIN_WIDE) held_wide = $signed(HELD_MIN_WIDE[HELD_W-1:0]);
      else held_wide = $signed(value[HELD_W-1:0]);
    end
  endfunction

  // the held errors are clipped to 26 bits, which still saturates p and the integrator
  // exactly as the full error would, and keeps the loop filter adds short
  function signed [HELD_W-1:0] held;
    input signed [LE_W-1:0] value;
    begin
      if (value > HELD_MAX) held = $signed(HELD_MAX[HELD_W-1:0]);
      else if (value < HELD_MIN) held = $signed(HELD_MIN[HELD_W-1:0]);
      else held = $signed(value[HELD_W-1:0]);
    end
  endfunction

  reg signed [HELD_W-1:0] le_p_reg;
  reg signed [HELD_W-1:0] le_i_reg;
  reg signed [HELD_W-1:0] track_p_reg;
  reg signed [HELD_W-1:0] track_i_reg;
  reg                     le_valid_reg;
  reg                     le_acq_reg;
  reg        [       2:0] le_comp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      le_valid_reg <= 1'b0;
      le_p_reg    <= {HELD_W{1'b0}};
      le_i_reg    <= {HELD_W{1'b0}};
      track_p_reg <= {HELD_W{1'b0}};
      track_i_reg <= {HELD_W{1'b0}};
      le_acq_reg  <= 1'b0;
      le_comp_reg <= 3'd0;
    end else if (step) begin
      le_valid_reg <= cycle_valid;
      le_acq_reg   <= cycle_valid && cycle_acq;
      le_comp_reg  <= acq_comp;
      track_p_reg  <= held_wide(track_p_wide);
      track_i_reg  <= held_wide(track_i_wide);
      if (cycle_valid && cycle_acq) begin
        le_p_reg <= held(acq_p);
        le_i_reg <= held(acq_i);
      end else begin
        le_p_reg <= {HELD_W{1'b0}};
        le_i_reg <= {HELD_W{1'b0}};
      end
    end
  end

  // loop filter with latency compensation
  reg signed [P_W-1:0] p_reg;
  reg signed [P_W-1:0] history_reg[0:2];
  reg signed [HIST_W-1:0] history_shift_reg;
  reg signed [I_W-1:0] i_reg;

  wire signed [HIST_W-1:0] p_hist = $signed({{(HIST_W - P_W) {p_reg[P_W-1]}}, p_reg});
  wire signed [HIST_W-1:0] history0 = $signed(
      {{(HIST_W - P_W) {history_reg[0][P_W-1]}}, history_reg[0]}
  );
  wire signed [HIST_W-1:0] history1 = $signed(
      {{(HIST_W - P_W) {history_reg[1][P_W-1]}}, history_reg[1]}
  );
  wire signed [HIST_W-1:0] history2 = $signed(
      {{(HIST_W - P_W) {history_reg[2][P_W-1]}}, history_reg[2]}
  );
  wire signed [HIST_W-1:0] history_next = p_hist + history0 + history1 + history2;
  // shifted a step ahead with the compensation shift of the error's own cycle, which is on the cycle
  // inputs in that step. the next sector's commit can come between the cycle and its filter step
  wire signed [HIST_W-1:0] history_shift_next = history_next >>> acq_comp;

  wire signed [DIFF_W-1:0] p_wide = $signed({{(DIFF_W - P_W) {p_reg[P_W-1]}}, p_reg});
  wire signed [DIFF_W-1:0] comp_history = $signed(
      {{(DIFF_W - HIST_W) {history_shift_reg[HIST_W-1]}}, history_shift_reg}
  );
  // both errors are nonzero only in the acquisition cycles of a first read
  wire signed [DIFF_W-1:0] le_p_wide = $signed(
      {{(DIFF_W - HELD_W) {le_p_reg[HELD_W-1]}}, le_p_reg}
  ) + $signed(
      {{(DIFF_W - HELD_W) {track_p_reg[HELD_W-1]}}, track_p_reg}
  );
  wire signed [DIFF_W-1:0] comp_p = p_wide >>> le_comp_reg;
  wire signed [DIFF_W-1:0] comp_sum = comp_p + comp_history;
  localparam signed [DIFF_W-1:0] DIFF_ZERO = 0;
  wire signed [DIFF_W-1:0] comp = (le_acq_reg && le_comp_reg != 3'd0) ? comp_sum : DIFF_ZERO;
  wire signed [DIFF_W-1:0] p_raw = le_p_wide - comp;
  wire p_high = p_raw > P_MAX;
  wire p_low = p_raw < P_MIN;
  wire signed [HELD_W+1:0] i_wide = $signed({{(HELD_W + 2 - I_W) {i_reg[I_W-1]}}, i_reg});
  wire signed [HELD_W+1:0] le_i_wide = $signed(
      {{2{le_i_reg[HELD_W-1]}}, le_i_reg}
  ) + $signed(
      {{2{track_i_reg[HELD_W-1]}}, track_i_reg}
  );
  wire signed [HELD_W+1:0] i_raw = i_wide + le_i_wide;
  wire i_high = i_raw > I_MAX;
  wire i_low = i_raw < I_MIN;
  wire hold = !le_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p_reg             <= {P_W{1'b0}};
      history_reg[0]    <= {P_W{1'b0}};
      history_reg[1]    <= {P_W{1'b0}};
      history_reg[2]    <= {P_W{1'b0}};
      history_shift_reg <= {HIST_W{1'b0}};
      i_reg             <= {I_W{1'b0}};
      evt_freq_sat_reg  <= 1'b0;
      evt_phase_sat_reg <= 1'b0;
    end else begin
      evt_freq_sat_reg  <= 1'b0;
      evt_phase_sat_reg <= 1'b0;
      if (step) begin
        history_reg[0] <= p_reg;
        history_reg[1] <= history_reg[0];
        history_reg[2] <= history_reg[1];
        history_shift_reg <= history_shift_next;

        if (hold || clear) p_reg <= {P_W{1'b0}};
        else if (p_high) p_reg <= $signed(P_MAX[P_W-1:0]);
        else if (p_low) p_reg <= $signed(P_MIN[P_W-1:0]);
        else p_reg <= $signed(p_raw[P_W-1:0]);
        evt_phase_sat_reg <= !hold && !clear && (p_high || p_low);

        if (commit) i_reg <= commit_value;
        else if (preset) i_reg <= preset_value;
        else if (!hold) begin
          if (i_high) i_reg <= $signed(I_MAX[I_W-1:0]);
          else if (i_low) i_reg <= $signed(I_MIN[I_W-1:0]);
          else i_reg <= $signed(i_raw[I_W-1:0]);
          evt_freq_sat_reg <= i_high || i_low;
        end
      end
    end
  end

  assign correction = p_reg;
  assign integrator = i_reg;

endmodule
