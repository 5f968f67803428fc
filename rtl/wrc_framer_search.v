module wrc_framer_search (
    input wire clk,
    input wire rst_n,

    input wire        s_valid,
    input wire [31:0] s_data,
    input wire [ 3:0] s_dec,
    input wire [21:0] s_sb,
    input wire [15:0] s_target,

    input wire [31:0] primary_mark,
    input wire [31:0] alternate_mark,
    input wire [ 5:0] primary_threshold,
    input wire [ 5:0] alternate_threshold,
    input wire [11:0] search_window,
    input wire [15:0] codeword_length,

    output wire        m_valid,
    output wire [31:0] m_data,
    output wire [21:0] m_sb,
    output wire [15:0] m_target,
    output wire [13:0] m_word,
    output wire [11:0] m_window,
    output wire [15:0] m_length,
    output wire [ 3:0] m_state,
    output wire [ 3:0] m_primary_hit,
    output wire [ 3:0] m_alternate_hit
);

  `include "wrc_defs.vh"

  localparam HISTORY_W = WRC_MARK_W - 1;
  localparam VECTOR_W = HISTORY_W + WRC_LANES;
  localparam GROUPS = 4;
  localparam GROUP_BITS = WRC_MARK_W / GROUPS;
  localparam GROUP_COUNT_W = 4;
  localparam DISTANCE_W = 6;
  localparam WORD_W = 14;
  localparam WINDOW_W = 12;
  localparam TARGET_PAIR_W = 2 * WRC_TARGET_W;
  localparam CANDIDATES = 2 * WRC_LANES;
  localparam COUNTS_W = CANDIDATES * GROUPS * GROUP_COUNT_W;

  // settings of the sector, taken with its SOS word
  reg  [   WRC_MARK_W-1:0] primary_reg;
  reg  [   WRC_MARK_W-1:0] alternate_reg;
  reg  [   DISTANCE_W-1:0] primary_threshold_reg;
  reg  [   DISTANCE_W-1:0] alternate_threshold_reg;
  reg  [     WINDOW_W-1:0] window_reg;
  reg  [ WRC_CW_LEN_W-1:0] length_reg;
  wire [   WRC_MARK_W-1:0] primary;
  wire [   WRC_MARK_W-1:0] alternate;
  wire [   DISTANCE_W-1:0] primary_threshold_in_use;
  wire [   DISTANCE_W-1:0] alternate_threshold_in_use;
  wire [     WINDOW_W-1:0] window;
  wire [ WRC_CW_LEN_W-1:0] length;

  // decisions of earlier words, bit 0 the latest
  reg  [    HISTORY_W-1:0] history_reg;
  wire [     VECTOR_W-1:0] vector;

  // partial distances
  reg                      count_valid_reg;
  reg  [  WRC_LANES*8-1:0] count_data_reg;
  reg  [     WRC_SB_W-1:0] count_sb_reg;
  reg  [TARGET_PAIR_W-1:0] count_target_reg;
  reg  [       WORD_W-1:0] count_word_reg;
  reg  [       WORD_W-1:0] count_word_next;
  reg  [     WINDOW_W-1:0] count_window_reg;
  reg  [ WRC_CW_LEN_W-1:0] count_length_reg;
  reg  [  WRC_STATE_W-1:0] count_state_reg;
  reg  [   DISTANCE_W-1:0] count_primary_threshold_reg;
  reg  [   DISTANCE_W-1:0] count_alternate_threshold_reg;
  reg  [     COUNTS_W-1:0] count_reg;
  reg  [     COUNTS_W-1:0] count_next;

  // hits
  reg                      hit_valid_reg;
  reg  [  WRC_LANES*8-1:0] hit_data_reg;
  reg  [     WRC_SB_W-1:0] hit_sb_reg;
  reg  [TARGET_PAIR_W-1:0] hit_target_reg;
  reg  [       WORD_W-1:0] hit_word_reg;
  reg  [     WINDOW_W-1:0] hit_window_reg;
  reg  [ WRC_CW_LEN_W-1:0] hit_length_reg;
  reg  [  WRC_STATE_W-1:0] hit_state_reg;
  reg  [    WRC_LANES-1:0] primary_hit_reg;
  reg  [    WRC_LANES-1:0] alternate_hit_reg;
  reg  [    WRC_LANES-1:0] primary_hit_next;
  reg  [    WRC_LANES-1:0] alternate_hit_next;

  reg  [   WRC_MARK_W-1:0] difference;
  reg  [GROUP_COUNT_W-1:0] group_count;
  reg  [   DISTANCE_W-1:0] distance;

  assign primary = s_sb[WRC_SB_SOS] ? primary_mark : primary_reg;
  assign alternate = s_sb[WRC_SB_SOS] ? alternate_mark : alternate_reg;
  assign primary_threshold_in_use = s_sb[WRC_SB_SOS] ? primary_threshold : primary_threshold_reg;
  assign alternate_threshold_in_use = s_sb[WRC_SB_SOS] ? alternate_threshold : alternate_threshold_reg;
  assign window = s_sb[WRC_SB_SOS] ? search_window : window_reg;
  assign length = s_sb[WRC_SB_SOS] ? codeword_length : length_reg;

  // lane 3 is the latest decision of the word
  assign vector = {history_reg, s_dec[0], s_dec[1], s_dec[2], s_dec[3]};

  // candidate 2i+m is the mark ending at lane i, m = 0 primary, m = 1 alternate
  always @* begin : p_count
    integer candidate;
    integer group;
    integer bit_index;

    count_next = {COUNTS_W{1'b0}};
    for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin
      difference = vector[(WRC_LANES-1-candidate/2)+:WRC_MARK_W] ^
          ((candidate % 2 == 1) ? alternate : primary);
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_count = {GROUP_COUNT_W{1'b0}};
        for (bit_index = 0; bit_index < GROUP_BITS; bit_index = bit_index + 1) begin
          group_count = group_count + {{(GROUP_COUNT_W - 1) {1'b0}}, difference[group*GROUP_BITS+bit_index]};
        end
        count_next[(candidate*GROUPS+group)*GROUP_COUNT_W+:GROUP_COUNT_W] = group_count;
      end
    end
  end

  always @* begin
    if (s_sb[WRC_SB_SOS]) begin
      count_word_next = {WORD_W{1'b0}};
    end else if (&count_word_reg) begin
      count_word_next = count_word_reg;
    end else begin
      count_word_next = count_word_reg + 1'b1;
    end
  end

  always @* begin : p_hits
    integer candidate;
    integer group;

    for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin
      distance = {DISTANCE_W{1'b0}};
      for (group = 0; group < GROUPS; group = group + 1) begin
        distance = distance + {{(DISTANCE_W - GROUP_COUNT_W) {1'b0}},
            count_reg[(candidate*GROUPS+group)*GROUP_COUNT_W+:GROUP_COUNT_W]};
      end
      if (candidate % 2 == 1) begin
        alternate_hit_next[candidate/2] = distance <= count_alternate_threshold_reg;
      end else begin
        primary_hit_next[candidate/2] = distance <= count_primary_threshold_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_valid_reg         <= 1'b0;
      count_word_reg          <= {WORD_W{1'b1}};
      hit_valid_reg           <= 1'b0;
      primary_reg             <= {WRC_MARK_W{1'b0}};
      alternate_reg           <= {WRC_MARK_W{1'b0}};
      primary_threshold_reg   <= {DISTANCE_W{1'b0}};
      alternate_threshold_reg <= {DISTANCE_W{1'b0}};
      window_reg              <= {WINDOW_W{1'b0}};
      length_reg              <= {WRC_CW_LEN_W{1'b0}};
    end else begin
      count_valid_reg <= s_valid;
      if (s_valid) begin
        count_word_reg          <= count_word_next;
        primary_reg             <= primary;
        alternate_reg           <= alternate;
        primary_threshold_reg   <= primary_threshold_in_use;
        alternate_threshold_reg <= alternate_threshold_in_use;
        window_reg              <= window;
        length_reg              <= length;
      end
      hit_valid_reg <= count_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      history_reg                   <= vector[HISTORY_W-1:0];
      count_data_reg                <= s_data;
      count_sb_reg                  <= s_sb;
      count_target_reg              <= s_target;
      count_reg                     <= count_next;
      count_window_reg              <= window;
      count_length_reg              <= length;
      count_state_reg               <= alternate[WRC_STATE_W-1:0];
      count_primary_threshold_reg   <= primary_threshold_in_use;
      count_alternate_threshold_reg <= alternate_threshold_in_use;
    end
    if (count_valid_reg) begin
      hit_data_reg      <= count_data_reg;
      hit_sb_reg        <= count_sb_reg;
      hit_target_reg    <= count_target_reg;
      hit_word_reg      <= count_word_reg;
      hit_window_reg    <= count_window_reg;
      hit_length_reg    <= count_length_reg;
      hit_state_reg     <= count_state_reg;
      primary_hit_reg   <= primary_hit_next;
      alternate_hit_reg <= alternate_hit_next;
    end
  end

  assign m_valid         = hit_valid_reg;
  assign m_data          = hit_data_reg;
  assign m_sb            = hit_sb_reg;
  assign m_target        = hit_target_reg;
  assign m_word          = hit_word_reg;
  assign m_window        = hit_window_reg;
  assign m_length        = hit_length_reg;
  assign m_state         = hit_state_reg;
  assign m_primary_hit   = primary_hit_reg;
  assign m_alternate_hit = alternate_hit_reg;

endmodule
