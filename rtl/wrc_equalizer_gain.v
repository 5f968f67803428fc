module wrc_equalizer_gain (
    input wire clk,
    input wire rst_n,

    // commit at the end of this cycle
    input wire commit,

    // codes of the working set held in this cycle
    input wire [191:0] codes,

    // constraint of the sector
    output wire        constrained,
    output wire [ 3:0] dependent,
    output wire [15:0] sign_nonzero,
    output wire [15:0] sign_negative,

    // dependent tap code, formed from the codes of three cycles earlier
    output wire        dependent_valid,
    output wire [11:0] dependent_code,
    output wire        dependent_clamped,
    output wire [11:0] dependent_code_next
);

  localparam TAPS = 16;
  localparam TAP_W = 12;
  localparam INDEX_W = 4;
  localparam HELD_FIRST = 7;
  localparam HELD_LAST = 9;
  localparam CANDIDATES = 7;
  localparam GROUPS = 4;
  localparam MAGNITUDE_W = TAP_W;
  localparam PARTIAL_W = 15;
  localparam SUM_W = 17;
  localparam BRACKET_W = 18;
  localparam SETTLE_W = 3;
  localparam [SETTLE_W-1:0] SETTLE_CYCLES = 3'd5;

  localparam signed [BRACKET_W-1:0] CODE_MAX = (1 <<< (TAP_W - 1)) - 1;
  localparam signed [BRACKET_W-1:0] CODE_MIN = -(1 <<< (TAP_W - 1));

  // adapted taps in index order, and the partial-sum group of each
  function automatic [INDEX_W-1:0] adapted_tap(input integer position);
    adapted_tap = (position < HELD_FIRST) ? position[INDEX_W-1:0] :
        position[INDEX_W-1:0] + 4'd3;
  endfunction

  function automatic integer group_of(input integer position);
    group_of = (position < 4) ? 0 : (position < 8) ? 1 : (position < 11) ? 2 : 3;
  endfunction

  wire signed [TAP_W-1:0] code[0:TAPS-1];

  genvar tap_index;
  generate
    for (tap_index = 0; tap_index < TAPS; tap_index = tap_index + 1) begin : g_code
      assign code[tap_index] = $signed(codes[tap_index*TAP_W+:TAP_W]);
    end
  endgenerate

  // selection, first stage: from the committed codes one cycle after the commit
  reg select_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      select_first_reg <= 1'b0;
    end else begin
      select_first_reg <= commit;
    end
  end

  reg [MAGNITUDE_W-1:0] magnitude       [0:TAPS-1];
  reg [MAGNITUDE_W-1:0] candidate_next  [0:CANDIDATES-1];
  reg [    INDEX_W-1:0] candidate_index [0:CANDIDATES-1];
  reg [  PARTIAL_W-1:0] magnitude_sum   [0:GROUPS-1];

  always @* begin : p_select_first
    integer position;
    integer pair;
    integer group;
    reg [INDEX_W-1:0] left;
    reg [INDEX_W-1:0] right;

    for (position = 0; position < TAPS; position = position + 1) begin
      magnitude[position] = $unsigned(code[position][TAP_W-1] ? -code[position] : code[position]);
    end

    for (pair = 0; pair < CANDIDATES; pair = pair + 1) begin
      left = adapted_tap(2 * pair);
      if (2 * pair + 1 < TAPS - 3) begin
        right = adapted_tap(2 * pair + 1);
        if (magnitude[right] > magnitude[left]) begin
          candidate_next[pair]  = magnitude[right];
          candidate_index[pair] = right;
        end else begin
          candidate_next[pair]  = magnitude[left];
          candidate_index[pair] = left;
        end
      end else begin
        candidate_next[pair]  = magnitude[left];
        candidate_index[pair] = left;
      end
    end

    for (group = 0; group < GROUPS; group = group + 1) begin
      magnitude_sum[group] = {PARTIAL_W{1'b0}};
    end
    for (position = 0; position < TAPS - 3; position = position + 1) begin
      magnitude_sum[group_of(position)] = magnitude_sum[group_of(position)] +
          {{(PARTIAL_W - MAGNITUDE_W) {1'b0}}, magnitude[adapted_tap(position)]};
    end
  end

  reg [MAGNITUDE_W-1:0] candidate_reg       [0:CANDIDATES-1];
  reg [    INDEX_W-1:0] candidate_index_reg [0:CANDIDATES-1];
  reg [  PARTIAL_W-1:0] magnitude_sum_reg   [0:GROUPS-1];
  reg [       TAPS-1:0] nonzero_first_reg;
  reg [       TAPS-1:0] negative_first_reg;

  always @(posedge clk) begin : p_select_first_reg
    integer index;

    if (select_first_reg) begin
      for (index = 0; index < CANDIDATES; index = index + 1) begin
        candidate_reg[index]       <= candidate_next[index];
        candidate_index_reg[index] <= candidate_index[index];
      end
      for (index = 0; index < GROUPS; index = index + 1) begin
        magnitude_sum_reg[index] <= magnitude_sum[index];
      end
      for (index = 0; index < TAPS; index = index + 1) begin
        nonzero_first_reg[index]  <= (index < HELD_FIRST || index > HELD_LAST) && |code[index];
        negative_first_reg[index] <= code[index][TAP_W-1];
      end
    end
  end

  // selection, second stage: the dependent tap and the constraint sum
  reg select_second_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      select_second_reg <= 1'b0;
    end else begin
      select_second_reg <= select_first_reg;
    end
  end

  // lower positions win ties
  function automatic [MAGNITUDE_W+INDEX_W-1:0] larger(input [MAGNITUDE_W+INDEX_W-1:0] left,
                                                    input [MAGNITUDE_W+INDEX_W-1:0] right);
    larger = (right[INDEX_W+:MAGNITUDE_W] > left[INDEX_W+:MAGNITUDE_W]) ? right : left;
  endfunction

  reg [MAGNITUDE_W+INDEX_W-1:0] level_one  [0:3];
  reg [MAGNITUDE_W+INDEX_W-1:0] level_two  [0:1];
  reg [            INDEX_W-1:0] winner;
  reg [          PARTIAL_W-1:0] sum_next;

  always @* begin : p_select_second
    integer index;

    level_one[0] = larger({candidate_reg[0], candidate_index_reg[0]},
                          {candidate_reg[1], candidate_index_reg[1]});
    level_one[1] = larger({candidate_reg[2], candidate_index_reg[2]},
                          {candidate_reg[3], candidate_index_reg[3]});
    level_one[2] = larger({candidate_reg[4], candidate_index_reg[4]},
                          {candidate_reg[5], candidate_index_reg[5]});
    level_one[3] = {candidate_reg[6], candidate_index_reg[6]};
    level_two[0] = larger(level_one[0], level_one[1]);
    level_two[1] = larger(level_one[2], level_one[3]);
    winner = (level_two[1][INDEX_W+:MAGNITUDE_W] > level_two[0][INDEX_W+:MAGNITUDE_W]) ?
        level_two[1][INDEX_W-1:0] : level_two[0][INDEX_W-1:0];

    sum_next = {PARTIAL_W{1'b0}};
    for (index = 0; index < GROUPS; index = index + 1) begin
      sum_next = sum_next + magnitude_sum_reg[index];
    end
  end

  reg                 constrained_reg;
  reg [  INDEX_W-1:0] dependent_reg;
  reg [PARTIAL_W-1:0] sum_reg;
  reg [     TAPS-1:0] nonzero_reg;
  reg [     TAPS-1:0] negative_reg;
  reg [ SETTLE_W-1:0] settle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      constrained_reg <= 1'b0;
      dependent_reg   <= {INDEX_W{1'b0}};
      sum_reg         <= {PARTIAL_W{1'b0}};
      nonzero_reg     <= {TAPS{1'b0}};
      negative_reg    <= {TAPS{1'b0}};
      settle_reg      <= {SETTLE_W{1'b0}};
    end else begin
      if (select_second_reg) begin
        constrained_reg <= |sum_next;
        dependent_reg   <= winner;
        sum_reg         <= sum_next;
        nonzero_reg     <= nonzero_first_reg;
        negative_reg    <= negative_first_reg;
      end
      if (commit) begin
        settle_reg <= SETTLE_CYCLES;
      end else if (settle_reg != {SETTLE_W{1'b0}}) begin
        settle_reg <= settle_reg - 1'b1;
      end
    end
  end

  // signed sum of the other adapted codes, first stage
  reg signed [PARTIAL_W-1:0] term_sum[0:GROUPS-1];

  always @* begin : p_term
    integer position;
    integer group;
    reg [INDEX_W-1:0] tap;
    reg signed [PARTIAL_W-1:0] term;

    for (group = 0; group < GROUPS; group = group + 1) begin
      term_sum[group] = {PARTIAL_W{1'b0}};
    end
    for (position = 0; position < TAPS - 3; position = position + 1) begin
      tap  = adapted_tap(position);
      term = $signed({{(PARTIAL_W - TAP_W) {code[tap][TAP_W-1]}}, code[tap]});
      if (!nonzero_reg[tap] || tap == dependent_reg) begin
        term = {PARTIAL_W{1'b0}};
      end else if (negative_reg[tap]) begin
        term = -term;
      end
      term_sum[group_of(position)] = term_sum[group_of(position)] + term;
    end
  end

  reg signed [PARTIAL_W-1:0] term_sum_reg[0:GROUPS-1];

  always @(posedge clk) begin : p_term_reg
    integer group;

    for (group = 0; group < GROUPS; group = group + 1) begin
      term_sum_reg[group] <= term_sum[group];
    end
  end

  // second stage
  reg signed [SUM_W-1:0] total_next;

  always @* begin : p_total
    integer group;

    total_next = {SUM_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      total_next = total_next +
          $signed({{(SUM_W - PARTIAL_W) {term_sum_reg[group][PARTIAL_W-1]}}, term_sum_reg[group]});
    end
  end

  reg signed [SUM_W-1:0] total_reg;

  always @(posedge clk) begin
    total_reg <= total_next;
  end

  // dependent code
  reg signed [BRACKET_W-1:0] bracket;
  reg signed [    TAP_W-1:0] code_next;
  reg                        clamped_next;

  always @* begin
    bracket = $signed({{(BRACKET_W - PARTIAL_W) {1'b0}}, sum_reg}) -
        $signed({{(BRACKET_W - SUM_W) {total_reg[SUM_W-1]}}, total_reg});
    if (negative_reg[dependent_reg]) begin
      bracket = -bracket;
    end
    if (bracket > CODE_MAX) begin
      code_next    = $signed(CODE_MAX[TAP_W-1:0]);
      clamped_next = 1'b1;
    end else if (bracket < CODE_MIN) begin
      code_next    = $signed(CODE_MIN[TAP_W-1:0]);
      clamped_next = 1'b1;
    end else begin
      code_next    = $signed(bracket[TAP_W-1:0]);
      clamped_next = 1'b0;
    end
  end

  reg [TAP_W-1:0] code_reg;
  reg             clamped_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      code_reg    <= {TAP_W{1'b0}};
      clamped_reg <= 1'b0;
    end else begin
      code_reg    <= $unsigned(code_next);
      clamped_reg <= clamped_next;
    end
  end

  assign constrained         = constrained_reg;
  assign dependent           = dependent_reg;
  assign sign_nonzero        = nonzero_reg;
  assign sign_negative       = negative_reg;
  assign dependent_valid     = constrained_reg && settle_reg == {SETTLE_W{1'b0}};
  assign dependent_code      = code_reg;
  assign dependent_clamped   = clamped_reg;
  assign dependent_code_next = $unsigned(code_next);

endmodule
