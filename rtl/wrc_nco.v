module wrc_nco (
    input wire clk,
    input wire rst_n,

    input wire step,
    input wire cycle_valid,
    input wire sector_start,
    input wire load,
    input wire [24:0] load_phi,
    input wire [1:0] load_q,

    // loop filter; the integrator's four low bits are below the step resolution
    input wire signed [23:0] correction,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire signed [23:0] integrator,
    /* verilator lint_on UNUSEDSIGNAL */

    // instants of the cycle, registered
    output reg [ 2:0] inst_count_reg,
    output reg [14:0] inst_index_reg,
    output reg [39:0] inst_mu_reg,

    // instant numbering of the cycle, unregistered
    output wire [1:0] cycle_q,
    output wire [7:0] cycle_number,

    output wire [25:0] phase
);

  localparam LANES = 5;
  localparam FRAC_W = 24;
  localparam PHASE_W = 26;
  localparam STEP_W = 26;
  localparam MULT_W = 27;
  localparam POS_W = 28;
  localparam INDEX_W = 3;
  localparam MU_W = 8;
  localparam NUMBER_W = 8;
  localparam [NUMBER_W-1:0] NUMBER_MAX = 255;
  localparam [STEP_W-1:0] STEP_ONE = 26'd1 << FRAC_W;

  integer lane;

  // multiples of the step, one step ahead of their use
  reg [MULT_W-1:0] step1_reg;
  reg [MULT_W-1:0] step2_reg;
  reg [MULT_W-1:0] step3_reg;
  reg [MULT_W-1:0] step4_reg;
  reg [MULT_W-1:0] step5_reg;
  wire [STEP_W-1:0] step_next = STEP_ONE + {{6{integrator[23]}}, integrator[23:4]};
  wire [MULT_W-1:0] step_wide = {1'b0, step_next};

  always @(posedge clk) begin
    if (!rst_n) begin
      step1_reg <= {1'b0, STEP_ONE};
      step2_reg <= {1'b0, STEP_ONE} << 1;
      step3_reg <= {1'b0, STEP_ONE} * 3;
      step4_reg <= {1'b0, STEP_ONE} << 2;
      step5_reg <= {1'b0, STEP_ONE} * 5;
    end else if (step) begin
      step1_reg <= step_wide;
      step2_reg <= step_wide << 1;
      step3_reg <= step_wide + (step_wide << 1);
      step4_reg <= step_wide << 2;
      step5_reg <= step_wide + (step_wide << 2);
    end
  end

  // first instant: phase plus correction; a load replaces the phase of the next cycle, so the
  // count and phase loop carries no load multiplexer
  reg  [ PHASE_W-1:0] phase_reg;
  reg  [         1:0] q_reg;
  reg  [NUMBER_W-1:0] number_reg;

  // positions are two's complement bit vectors; only the adds below see them
  wire [   POS_W-1:0] base_a = {{(POS_W - PHASE_W) {1'b0}}, phase_reg};
  wire [   POS_W-1:0] base_b = {{(POS_W - 24) {correction[23]}}, $unsigned(correction)};

  // instants of the cycle, carry-save then one add each
  reg  [   POS_W-1:0] position                                                          [0:LANES];
  reg  [   POS_W-1:0] multiple;
  reg  [   POS_W-1:0] sum_bits;
  reg  [   POS_W-1:0] carry_bits;

  always @(*) begin
    for (lane = 0; lane <= LANES; lane = lane + 1) begin
      case (lane)
        1: multiple = {1'b0, step1_reg};
        2: multiple = {1'b0, step2_reg};
        3: multiple = {1'b0, step3_reg};
        4: multiple = {1'b0, step4_reg};
        5: multiple = {1'b0, step5_reg};
        default: multiple = {POS_W{1'b0}};
      endcase
      sum_bits = base_a ^ base_b ^ multiple;
      carry_bits = ((base_a & base_b) | (base_a & multiple) | (base_b & multiple)) << 1;
      position[lane] = sum_bits + carry_bits;
    end
  end

  // a position at or past four samples has bit 26 set
  wire has_fourth = !position[3][FRAC_W+2];
  wire has_fifth = !position[4][FRAC_W+2];
  wire [2:0] count = 3'd3 + {2'b00, has_fourth} + {2'b00, has_fifth};
  wire [PHASE_W-1:0] phase_next = has_fifth ? position[5][PHASE_W-1:0] :
                                  has_fourth ? position[4][PHASE_W-1:0] :
                                               position[3][PHASE_W-1:0];

  assign cycle_q = q_reg;
  assign cycle_number = sector_start ? {NUMBER_W{1'b0}} : number_reg;

  // counter sums for each count, formed beside the position adds
  wire [NUMBER_W:0] number_plus3 = {1'b0, cycle_number} + 9'd3;
  wire [NUMBER_W:0] number_plus4 = {1'b0, cycle_number} + 9'd4;
  wire [NUMBER_W:0] number_plus5 = {1'b0, cycle_number} + 9'd5;
  wire [NUMBER_W:0] number_sum = has_fifth ? number_plus5 : has_fourth ? number_plus4 : number_plus3;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg  <= {PHASE_W{1'b0}};
      q_reg      <= 2'd0;
      number_reg <= NUMBER_MAX;
    end else if (step && cycle_valid) begin
      phase_reg  <= load ? {{(PHASE_W - FRAC_W - 1) {1'b0}}, load_phi} : phase_next;
      q_reg      <= load ? load_q : cycle_q + count[1:0];
      number_reg <= number_sum[NUMBER_W] ? NUMBER_MAX : number_sum[NUMBER_W-1:0];
    end
  end

  // lane index and fractional phase
  always @(posedge clk) begin
    if (!rst_n) begin
      inst_count_reg <= 3'd0;
      inst_index_reg <= {(LANES * INDEX_W) {1'b0}};
      inst_mu_reg    <= {(LANES * MU_W) {1'b0}};
    end else if (step) begin
      inst_count_reg <= count;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (lane[2:0] < count) begin
          inst_index_reg[INDEX_W*lane+:INDEX_W] <= position[lane][FRAC_W+INDEX_W-1:FRAC_W];
          inst_mu_reg[MU_W*lane+:MU_W] <= position[lane][FRAC_W-1:FRAC_W-MU_W];
        end else begin
          inst_index_reg[INDEX_W*lane+:INDEX_W] <= {INDEX_W{1'b0}};
          inst_mu_reg[MU_W*lane+:MU_W] <= {MU_W{1'b0}};
        end
      end
    end
  end

  assign phase = phase_reg;

endmodule
