module wrc_tentative_slicer (
    input wire clk,
    input wire rst_n,

    input wire        s_valid,
    input wire [31:0] s_data,
    input wire [ 3:0] s_erase,
    input wire [ 3:0] s_saturated,
    input wire [21:0] s_sb,
    input wire [15:0] s_target,
    input wire        freeze,

    output wire        m_valid,
    output wire [31:0] m_data,
    output wire [ 3:0] m_dec,
    output wire [43:0] m_error,
    output wire [21:0] m_sb,
    output wire [35:0] m_desc,

    output wire evt_saturation
);

  `include "wrc_defs.vh"

  localparam ERROR_W = 11;
  localparam HISTORIES = 4;
  localparam TARGET_PAIR_W = 2 * WRC_TARGET_W;
  localparam signed [ERROR_W-1:0] LEVEL = 64;

  reg                                  valid_reg;
  reg         [          WRC_SB_W-1:0] sb_reg;
  reg         [     TARGET_PAIR_W-1:0] target_reg;
  reg         [WRC_LANES*WRC_EQ_W-1:0] data_reg;
  reg         [         WRC_LANES-1:0] dec_reg;
  reg         [         WRC_LANES-1:0] dec_next;
  reg         [ WRC_LANES*ERROR_W-1:0] error_reg;
  reg         [ WRC_LANES*ERROR_W-1:0] error_next;
  reg                                  saturation_reg;

  // the two latest decisions, bit 1 the latest
  reg         [                   1:0] history_reg;
  reg         [                   1:0] history_next;

  reg signed  [           ERROR_W-1:0] isi            [0:HISTORIES-1];
  reg signed  [           ERROR_W-1:0] metric         [0:WRC_LANES-1] [0:HISTORIES-1];
  reg         [          WRC_EQ_W-1:0] sample;
  reg signed  [           ERROR_W-1:0] chosen;
  reg         [                   1:0] history;

  wire signed [           ERROR_W-1:0] g1;
  wire signed [           ERROR_W-1:0] g2;

  assign g1 = $signed(
      {{(ERROR_W - WRC_TARGET_W) {s_target[WRC_TARGET_W-1]}}, s_target[0+:WRC_TARGET_W]}
  );
  assign g2 = $signed(
      {{(ERROR_W - WRC_TARGET_W) {s_target[TARGET_PAIR_W-1]}}, s_target[WRC_TARGET_W+:WRC_TARGET_W]}
  );

  // post-cursor term per history, state bit 1 the latest decision
  always @* begin : p_post_cursor
    integer state;

    for (state = 0; state < HISTORIES; state = state + 1) begin
      isi[state] = (state[1] ? g1 : -g1) + (state[0] ? g2 : -g2);
    end
  end

  always @* begin : p_metrics
    integer lane;
    integer state;

    for (lane = 0; lane < WRC_LANES; lane = lane + 1) begin
      sample = s_data[lane*WRC_EQ_W+:WRC_EQ_W];
      for (state = 0; state < HISTORIES; state = state + 1) begin
        metric[lane][state] =
            $signed({{(ERROR_W - WRC_EQ_W - 1) {sample[WRC_EQ_W-1]}}, sample, 1'b0}) - isi[state];
      end
    end
  end

  // decision chain across the four lanes
  always @* begin : p_decide
    integer lane;

    history    = history_reg;
    dec_next   = {WRC_LANES{1'b0}};
    error_next = {(WRC_LANES * ERROR_W) {1'b0}};
    for (lane = 0; lane < WRC_LANES; lane = lane + 1) begin
      chosen = metric[lane][history];
      dec_next[lane] = !s_erase[lane] && !chosen[ERROR_W-1];
      if (!s_erase[lane] && !freeze) begin
        error_next[lane*ERROR_W+:ERROR_W] =
            $unsigned(dec_next[lane] ? chosen - LEVEL : chosen + LEVEL);
      end
      history = {dec_next[lane], history[1]};
    end
    history_next = s_valid ? history : history_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= 1'b0;
      history_reg    <= 2'b00;
      saturation_reg <= 1'b0;
    end else begin
      valid_reg      <= s_valid;
      history_reg    <= history_next;
      saturation_reg <= s_valid && (|s_saturated);
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      sb_reg     <= s_sb;
      target_reg <= s_target;
      data_reg   <= s_data;
      dec_reg    <= dec_next;
      error_reg  <= error_next;
    end
  end

  assign m_valid        = valid_reg;
  assign m_data         = data_reg;
  assign m_dec          = dec_reg;
  assign m_error        = error_reg;
  assign m_sb           = sb_reg;
  assign m_desc         = {{(WRC_DESC_W - TARGET_PAIR_W) {1'b0}}, target_reg};
  assign evt_saturation = saturation_reg;

endmodule
