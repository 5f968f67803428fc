module wrc_timing_zps_load (
    input wire clk,
    input wire rst_n,
    input wire step,

    // frequency and split of the load, with the fit
    input wire               start,
    input wire signed [23:0] freq,
    input wire        [ 4:0] split,
    input wire               window_ok,

    // angles of the window sums, final in the step after start
    input wire [15:0] centre_angle,
    input wire [15:0] first_angle,
    input wire [15:0] span,

    // load values in the nco step before the load cycle
    output wire        load_ready,
    output wire [24:0] load_phi,
    output wire [ 1:0] load_q
);

  localparam BLOCK_W = 5;
  localparam ANGLE_W = 16;
  localparam SHARE_W = 12;
  localparam SHARE_FRAC_W = 12;
  localparam SPAN_W = ANGLE_W + SHARE_W;
  localparam I_W = 24;
  localparam FRAC_W = 14;
  localparam STEP_FRAC_W = 20;
  localparam FW_W = FRAC_W + STEP_FRAC_W + 1;
  localparam PHI_W = 25;

  // weight of the second segment in the mean of the two phases, 4096 * (22 - m) / 22 rounded
  function [SHARE_W-1:0] second_share;
    input [BLOCK_W-1:0] marked;
    begin
      case (marked)
        5'd1: second_share = 12'd3910;
        5'd2: second_share = 12'd3724;
        5'd3: second_share = 12'd3537;
        5'd4: second_share = 12'd3351;
        5'd5: second_share = 12'd3165;
        5'd6: second_share = 12'd2979;
        5'd7: second_share = 12'd2793;
        5'd8: second_share = 12'd2607;
        5'd9: second_share = 12'd2420;
        5'd10: second_share = 12'd2234;
        5'd11: second_share = 12'd2048;
        5'd12: second_share = 12'd1862;
        5'd13: second_share = 12'd1676;
        5'd14: second_share = 12'd1489;
        5'd15: second_share = 12'd1303;
        5'd16: second_share = 12'd1117;
        5'd17: second_share = 12'd931;
        5'd18: second_share = 12'd745;
        5'd19: second_share = 12'd559;
        5'd20: second_share = 12'd372;
        5'd21: second_share = 12'd186;
        default: second_share = {SHARE_W{1'b0}};
      endcase
    end
  endfunction

  reg signed [I_W-1:0] load_freq_reg;
  reg load_split_reg;
  reg [SHARE_W-1:0] load_share_reg;
  reg freq_ready_reg;

  wire split_taken = split != {BLOCK_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      load_freq_reg  <= {I_W{1'b0}};
      load_split_reg <= 1'b0;
      load_share_reg <= {SHARE_W{1'b0}};
      freq_ready_reg <= 1'b0;
    end else if (step) begin
      freq_ready_reg <= start;
      if (start) begin
        load_freq_reg  <= freq;
        load_split_reg <= split_taken;
        load_share_reg <= second_share(split);
      end
    end
  end

  // phase at the window centre, for a split window the mean of the segment phases with one weight
  // per block, in the step after the last iteration of the arctangents
  reg adv_ready_reg;
  reg [ANGLE_W-1:0] centre_phase_reg;
  reg [ANGLE_W-1:0] adv_reg;

  localparam [SHARE_FRAC_W-1:0] SHARE_HALF = 1 << (SHARE_FRAC_W - 1);

  wire signed [SPAN_W-1:0] span_wide = $signed({{(SPAN_W - ANGLE_W) {span[ANGLE_W-1]}}, span});
  wire signed [SPAN_W-1:0] share_wide = $signed({{(SPAN_W - SHARE_W) {1'b0}}, load_share_reg});
  // Za and the rounding enter the multiplier as one addend, so that no second adder follows it
  wire signed [SPAN_W-1:0] first_wide = $signed({first_angle, SHARE_HALF});
  // the fraction of the rounded mean goes unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SPAN_W-1:0] mean_wide = first_wide + span_wide * share_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ANGLE_W-1:0] segment_mean = mean_wide[SHARE_FRAC_W+:ANGLE_W];

  // advance by 3.5 words to the load cycle, seven times -Fl
  wire signed [I_W+3:0] freq_wide = $signed({{4{load_freq_reg[I_W-1]}}, load_freq_reg});
  wire signed [I_W+3:0] advance_wide = freq_wide - (freq_wide <<< 3);
  // the advance is taken modulo one turn
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [I_W+3:0] advance_shifted = advance_wide >>> 13;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      adv_ready_reg    <= 1'b0;
      centre_phase_reg <= {ANGLE_W{1'b0}};
      adv_reg          <= {ANGLE_W{1'b0}};
    end else if (step) begin
      adv_ready_reg <= freq_ready_reg;
      if (freq_ready_reg) begin
        centre_phase_reg <= load_split_reg ? segment_mean : centre_angle;
        adv_reg          <= advance_shifted[ANGLE_W-1:0];
      end
    end
  end

  // first bit instant after lane 0 of the load word: f = (-Zr - 8192) mod 2^14
  wire [ANGLE_W-1:0] angle_load = centre_phase_reg + adv_reg;
  wire [ANGLE_W-1:0] peak = -angle_load;
  wire [ FRAC_W-1:0] first_fraction = {~peak[13], peak[12:0]};
  wire [        1:0] first_q = peak[13] ? -peak[15:14] : -(peak[15:14] - 2'd1);

  reg                frac_ready_reg;
  reg  [ FRAC_W-1:0] frac_reg;
  reg  [        1:0] q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frac_ready_reg <= 1'b0;
      frac_reg       <= {FRAC_W{1'b0}};
      q_reg          <= 2'd0;
    end else if (step) begin
      frac_ready_reg <= adv_ready_reg;
      if (adv_ready_reg) begin
        frac_reg <= first_fraction;
        q_reg    <= first_q;
      end
    end
  end

  // distance in bits times the step in samples, in two steps
  reg fw_ready_reg;
  reg signed [FW_W-1:0] fw_reg;
  reg [FRAC_W-1:0] fw_frac_reg;
  reg [1:0] fw_q_reg;

  wire signed [FW_W-1:0] frac_signed = $signed({{(FW_W - FRAC_W) {1'b0}}, frac_reg});
  wire signed [FW_W-1:0] step_fraction = $signed(
      {{(FW_W - STEP_FRAC_W) {load_freq_reg[I_W-1]}}, load_freq_reg[I_W-1:4]}
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      fw_ready_reg <= 1'b0;
      fw_reg       <= {FW_W{1'b0}};
      fw_frac_reg  <= {FRAC_W{1'b0}};
      fw_q_reg     <= 2'd0;
    end else if (step) begin
      fw_ready_reg <= frac_ready_reg;
      if (frac_ready_reg) begin
        fw_reg      <= frac_signed * step_fraction;
        fw_frac_reg <= frac_reg;
        fw_q_reg    <= q_reg;
      end
    end
  end

  // the phase is positive and below the step, so 25 bits hold it
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [FW_W-1:0] fw_shifted = fw_reg >>> FRAC_W;
  wire signed [PHI_W:0] phi_sum = $signed(
      {2'b00, fw_frac_reg, 10'd0}
  ) + $signed(
      fw_shifted[PHI_W:0]
  );
  /* verilator lint_on UNUSEDSIGNAL */

  reg load_ready_reg;
  reg [PHI_W-1:0] load_phi_reg;
  reg [1:0] load_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_ready_reg <= 1'b0;
      load_phi_reg   <= {PHI_W{1'b0}};
      load_q_reg     <= 2'd0;
    end else if (step) begin
      // high only in the nco step before the load cycle
      load_ready_reg <= fw_ready_reg && window_ok;
      if (fw_ready_reg) begin
        load_phi_reg <= phi_sum[PHI_W-1:0];
        load_q_reg   <= fw_q_reg;
      end
    end
  end

  assign load_ready = load_ready_reg;
  assign load_phi   = load_phi_reg;
  assign load_q     = load_q_reg;

endmodule
