module wrc_sova_engine #(
    parameter TAG_W   = 8,
    parameter TABLE_W = 1152
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    input  wire               in_first,
    input  wire               in_last,
    input  wire               in_known,
    input  wire [        3:0] in_state,
    input  wire [       15:0] in_history,
    input  wire [       15:0] in_sample,
    input  wire [       11:0] in_prior,
    input  wire [        1:0] in_emit,
    input  wire [  TAG_W-1:0] in_tag,
    input  wire [TABLE_W-1:0] in_table,
    output wire               out_valid,
    output wire               out_first,
    output wire               out_last,
    output wire [        1:0] out_emit,
    output wire [       11:0] out_llr,
    output wire [        1:0] out_dec,
    output wire [  TAG_W-1:0] out_tag
);

  localparam SAMPLE_W = 8;
  localparam PRIOR_W = 6;
  localparam STATE_W = 4;
  localparam LATENCY = 37;
  localparam FLAG_W = 4;
  localparam DATA_W = TAG_W + 2 * PRIOR_W;
  localparam [SAMPLE_W-1:0] ERASED = 8'h80;

  integer                  stage;

  // input register
  reg                      first_reg;
  reg                      known_reg;
  reg     [   STATE_W-1:0] state_reg;
  reg     [2*SAMPLE_W-1:0] sample_reg;
  reg     [2*SAMPLE_W-1:0] history_reg;
  reg     [ 2*PRIOR_W-1:0] prior_reg;
  reg     [   TABLE_W-1:0] table_reg;

  // side information delayed to the output, flags are {first, last, emit}
  reg     [   LATENCY-1:0] valid_pipe_reg;
  reg     [    FLAG_W-1:0] flag_pipe_reg  [0:LATENCY-1];
  reg     [    DATA_W-1:0] data_pipe_reg  [0:LATENCY-1];

  wire                     branch_first;
  wire                     branch_known;
  wire    [   STATE_W-1:0] branch_state;
  wire    [         255:0] branch_early;
  wire    [         255:0] branch_late;
  wire    [          31:0] select;
  wire    [         447:0] delta;
  wire    [   STATE_W-1:0] best_state;
  wire    [ 2*PRIOR_W-1:0] llr_prior;

  // pairs outside a window run as erased samples with no prior
  always @(posedge clk) begin
    if (in_valid) begin
      sample_reg <= in_sample;
      prior_reg  <= in_prior;
    end else begin
      sample_reg <= {ERASED, ERASED};
      prior_reg  <= {(2 * PRIOR_W) {1'b0}};
    end
    if (in_valid & in_first) begin
      history_reg <= in_history;
      table_reg   <= in_table;
    end else begin
      history_reg <= sample_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      first_reg <= 1'b0;
      known_reg <= 1'b0;
      state_reg <= {STATE_W{1'b0}};
    end else begin
      first_reg <= in_valid & in_first;
      known_reg <= in_known;
      state_reg <= in_state;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
      for (stage = 0; stage < LATENCY; stage = stage + 1) begin
        flag_pipe_reg[stage] <= {FLAG_W{1'b0}};
      end
    end else begin
      valid_pipe_reg   <= {valid_pipe_reg[LATENCY-2:0], in_valid};
      flag_pipe_reg[0] <= {in_first, in_last, in_emit} & {FLAG_W{in_valid}};
      for (stage = 1; stage < LATENCY; stage = stage + 1) begin
        flag_pipe_reg[stage] <= flag_pipe_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    data_pipe_reg[0] <= {in_tag, in_valid ? in_prior : {(2 * PRIOR_W) {1'b0}}};
    for (stage = 1; stage < LATENCY; stage = stage + 1) begin
      data_pipe_reg[stage] <= data_pipe_reg[stage-1];
    end
  end

  wrc_sova_bm #(
      .TABLE_W(TABLE_W)
  ) u_bm (
      .clk         (clk),
      .rst_n       (rst_n),
      .pair_first  (first_reg),
      .pair_known  (known_reg),
      .pair_state  (state_reg),
      .pair_sample (sample_reg),
      .pair_history(history_reg),
      .pair_prior  (prior_reg),
      .table_set   (table_reg),
      .branch_first(branch_first),
      .branch_known(branch_known),
      .branch_state(branch_state),
      .branch_early(branch_early),
      .branch_late (branch_late)
  );

  wrc_sova_acs u_acs (
      .clk         (clk),
      .rst_n       (rst_n),
      .branch_first(branch_first),
      .branch_known(branch_known),
      .branch_state(branch_state),
      .branch_early(branch_early),
      .branch_late (branch_late),
      .select      (select),
      .delta       (delta),
      .best_state  (best_state)
  );

  // the survivor forms the llr one cycle before the output
  assign llr_prior = data_pipe_reg[LATENCY-2][2*PRIOR_W-1:0];

  wrc_sova_survivor u_survivor (
      .clk       (clk),
      .select    (select),
      .delta     (delta),
      .best_state(best_state),
      .llr_prior (llr_prior),
      .out_dec   (out_dec),
      .out_llr   (out_llr)
  );

  assign out_valid = valid_pipe_reg[LATENCY-1];
  assign {out_first, out_last, out_emit} = flag_pipe_reg[LATENCY-1];
  assign out_tag = data_pipe_reg[LATENCY-1][DATA_W-1:2*PRIOR_W];

endmodule
