module wrc_tentative_slicer #(
    parameter SIDE_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire              s_valid,
    input wire [       2:0] s_count,
    input wire [      39:0] s_data,
    input wire [       4:0] s_saturated,
    input wire [      15:0] s_target,
    input wire [SIDE_W-1:0] s_side,

    output wire              m_valid,
    output wire [       2:0] m_count,
    output wire [      39:0] m_data,
    output wire [       4:0] m_dec,
    output wire [      49:0] m_level,
    output wire [SIDE_W-1:0] m_side,

    output wire evt_saturation
);

  `include "wrc_defs.vh"

  localparam LANES = WRC_TR_LANES;
  localparam METRIC_W = 11;
  localparam LEVEL_W = 10;
  localparam signed [LEVEL_W-1:0] LEVEL_ONE = 64;
  localparam HISTORIES = 4;
  localparam TARGET_PAIR_W = 2 * WRC_TARGET_W;

  reg                            valid_reg;
  reg        [WRC_COUNT_W-1:0] count_reg;
  reg        [LANES*WRC_EQ_W-1:0] data_reg;
  reg        [        LANES-1:0] dec_reg;
  reg        [LANES*LEVEL_W-1:0] level_reg;
  reg        [       SIDE_W-1:0] side_reg;
  reg                            saturation_reg;

  // the two latest decisions, bit 1 the latest
  reg        [              1:0] history_reg;
  reg        [              1:0] history_next;

  reg        [        LANES-1:0] in_word;
  reg        [        LANES-1:0] erased;
  reg        [        LANES-1:0] candidate  [0:HISTORIES-1];
  reg        [        LANES-1:0] dec_next;
  reg        [LANES*WRC_EQ_W-1:0] data_next;
  reg        [LANES*LEVEL_W-1:0] level_next;
  reg signed [      LEVEL_W-1:0] level;
  reg signed [     METRIC_W-1:0] isi        [0:HISTORIES-1];
  reg signed [     METRIC_W-1:0] metric;
  reg        [     WRC_EQ_W-1:0] sample;
  reg        [              1:0] history;

  wire signed [METRIC_W-1:0] g1;
  wire signed [METRIC_W-1:0] g2;

  assign g1 = $signed(
      {{(METRIC_W - WRC_TARGET_W) {s_target[WRC_TARGET_W-1]}}, s_target[0+:WRC_TARGET_W]}
  );
  assign g2 = $signed(
      {{(METRIC_W - WRC_TARGET_W) {s_target[TARGET_PAIR_W-1]}}, s_target[WRC_TARGET_W+:WRC_TARGET_W]}
  );

  // post-cursor term per history, state bit 1 the latest decision
  always @* begin : p_post_cursor
    integer state;

    for (state = 0; state < HISTORIES; state = state + 1) begin
      isi[state] = (state[1] ? g1 : -g1) + (state[0] ? g2 : -g2);
    end
  end

  // decision of every lane for every history
  always @* begin : p_candidates
    integer lane;
    integer state;

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      sample = s_data[lane*WRC_EQ_W+:WRC_EQ_W];
      in_word[lane] = lane[WRC_COUNT_W-1:0] < s_count;
      erased[lane] = sample == WRC_ERASED;
      for (state = 0; state < HISTORIES; state = state + 1) begin
        metric = $signed({{(METRIC_W - WRC_EQ_W - 1) {sample[WRC_EQ_W-1]}}, sample, 1'b0}) - isi[state];
        candidate[state][lane] = !erased[lane] && !metric[METRIC_W-1];
      end
    end
  end

  // decision chain across the lanes of the word
  always @* begin : p_decide
    integer lane;

    // the ideal level of each lane, twice the target scale, from its decision
    // and the two before it
    history  = history_reg;
    dec_next = {LANES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      dec_next[lane] = candidate[history][lane];
      level = $signed(isi[history][LEVEL_W-1:0]) + (dec_next[lane] ? LEVEL_ONE : -LEVEL_ONE);
      level_next[lane*LEVEL_W+:LEVEL_W] = $unsigned(level);
      history = {dec_next[lane], history[1]};
    end

    case (s_count)
      3'd3: history_next = {dec_next[2], dec_next[1]};
      3'd5: history_next = {dec_next[4], dec_next[3]};
      default: history_next = {dec_next[3], dec_next[2]};
    endcase

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      data_next[lane*WRC_EQ_W+:WRC_EQ_W] = in_word[lane] ? s_data[lane*WRC_EQ_W+:WRC_EQ_W] :
          {WRC_EQ_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= 1'b0;
      history_reg    <= 2'b00;
      saturation_reg <= 1'b0;
    end else begin
      valid_reg      <= s_valid;
      saturation_reg <= s_valid && |(s_saturated & in_word);
      if (s_valid) begin
        history_reg <= history_next;
      end
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      count_reg  <= s_count;
      data_reg   <= data_next;
      dec_reg    <= dec_next & in_word;
      level_reg  <= level_next;
      side_reg   <= s_side;
    end
  end

  assign m_valid        = valid_reg;
  assign m_count        = count_reg;
  assign m_data         = data_reg;
  assign m_dec          = dec_reg;
  assign m_level        = level_reg;
  assign m_side         = side_reg;
  assign evt_saturation = saturation_reg;

endmodule
