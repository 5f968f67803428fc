module wrc_sova_survivor #(
    // exchange entries; the layout sets 12, which drops entries 12 to 47, copies of entries 6 to 11
    parameter SPAN = 48
) (
    input  wire         clk,
    input  wire [ 31:0] select,
    input  wire [447:0] delta,
    input  wire [  3:0] best_state,
    input  wire [ 11:0] llr_prior,
    output wire [  1:0] out_dec,
    output wire [ 11:0] out_llr
);

  localparam STATES = 16;
  localparam STATE_W = 4;
  localparam CANDIDATES = 4;
  localparam REL_W = 7;
  localparam FIXED = 4;
  localparam SLOTS = SPAN - FIXED;
  localparam PRIOR_W = 6;
  localparam LLR_W = 6;
  localparam EXT_W = 9;
  localparam [REL_W-1:0] REL_MAX = 7'd127;
  localparam [LLR_W-1:0] LLR_MAX = 6'd31;
  localparam PATTERNS = 8;

  integer                          s;
  integer                          j;
  integer                          k;

  // per state, the smallest difference for each pattern of disagreeing predecessors
  reg     [             REL_W-1:0] limit_reg    [0:STATES-1] [0:PATTERNS-1];
  reg     [             REL_W-1:0] limit_next   [0:STATES-1] [0:PATTERNS-1];
  reg     [                   1:0] select_reg   [0:STATES-1];
  reg     [           STATE_W-1:0] best_reg;
  reg     [        CANDIDATES-1:0] pattern_bits;
  reg     [             REL_W-1:0] loser_delta;

  // exchange registers hold entries FIXED to SPAN-1, the newer ones follow from the state
  reg     [      STATES*SLOTS-1:0] dec_reg;
  reg     [STATES*SLOTS*REL_W-1:0] rel_reg;
  wire    [      STATES*SLOTS-1:0] dec_next;
  wire    [STATES*SLOTS*REL_W-1:0] rel_next;
  wire    [                   1:0] oldest_dec   [0:STATES-1];
  wire    [           2*REL_W-1:0] oldest_rel   [0:STATES-1];

  reg     [                   1:0] pick_dec_reg;
  reg     [             REL_W-1:0] pick_rel_reg [       0:1];
  reg     [                   1:0] dec_out_reg;
  reg     [             LLR_W-1:0] llr_out_reg  [       0:1];
  reg     [             LLR_W-1:0] llr_out_next [       0:1];
  reg     [             EXT_W-1:0] app;
  reg     [             EXT_W-1:0] extrinsic;
  reg     [             EXT_W-1:0] magnitude;
  reg     [             EXT_W-1:0] halved;
  reg     [             LLR_W-1:0] limited;
  reg     [           PRIOR_W-1:0] prior;

  // one exchange entry from the same entry of the four predecessors
  function [REL_W:0] exchange;
    input [CANDIDATES-1:0] source_dec;
    input [CANDIDATES*REL_W-1:0] source_rel;
    input [1:0] winner;
    input [PATTERNS*REL_W-1:0] limits;
    reg winner_dec;
    reg [REL_W-1:0] winner_rel;
    reg [2:0] pattern;
    reg [REL_W-1:0] picked;
    integer index;
    begin
      winner_dec = source_dec[winner];
      winner_rel = REL_MAX;
      picked = REL_MAX;
      for (index = 0; index < CANDIDATES; index = index + 1) begin
        if (winner == index[1:0]) winner_rel = source_rel[index*REL_W+:REL_W];
      end

      // a pattern and its complement disagree in the same places
      pattern = source_dec[3:1] ^ {3{source_dec[0]}};
      for (index = 0; index < PATTERNS; index = index + 1) begin
        if (pattern == index[2:0]) picked = limits[index*REL_W+:REL_W];
      end
      exchange = {winner_dec, (picked < winner_rel) ? picked : winner_rel};
    end
  endfunction

  // minimum difference over the losers that disagree with the winner, for each pattern
  always @(*) begin
    for (s = 0; s < STATES; s = s + 1) begin
      for (k = 0; k < PATTERNS; k = k + 1) begin
        pattern_bits = {k[2:0], 1'b0};
        limit_next[s][k] = REL_MAX;
        for (j = 0; j < CANDIDATES; j = j + 1) begin
          loser_delta = delta[(CANDIDATES*s+j)*REL_W+:REL_W];
          if ((pattern_bits[j] != pattern_bits[select[2*s+:2]]) &&
              (loser_delta < limit_next[s][k])) begin
            limit_next[s][k] = loser_delta;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < STATES; s = s + 1) begin
      select_reg[s] <= select[2*s+:2];
      for (k = 0; k < PATTERNS; k = k + 1) begin
        limit_reg[s][k] <= limit_next[s][k];
      end
    end
    best_reg <= best_state;
  end

  // register exchange with the minimum over disagreeing losers
  genvar gs;
  genvar gn;
  genvar gj;
  generate
    for (gs = 0; gs < STATES; gs = gs + 1) begin : g_state
      wire [PATTERNS*REL_W-1:0] limits;

      // bit k in the last entry, bit k+1 in the one before
      assign oldest_dec[gs] = {dec_reg[gs*SLOTS+SLOTS-2], dec_reg[gs*SLOTS+SLOTS-1]};
      assign oldest_rel[gs] = {
        rel_reg[(gs*SLOTS+SLOTS-2)*REL_W+:REL_W], rel_reg[(gs*SLOTS+SLOTS-1)*REL_W+:REL_W]
      };

      for (gj = 0; gj < PATTERNS; gj = gj + 1) begin : g_limit
        assign limits[gj*REL_W+:REL_W] = limit_reg[gs][gj];
      end

      for (gn = FIXED; gn < SPAN; gn = gn + 1) begin : g_entry
        wire [      CANDIDATES-1:0] source_dec;
        wire [CANDIDATES*REL_W-1:0] source_rel;

        for (gj = 0; gj < CANDIDATES; gj = gj + 1) begin : g_source
          localparam integer PRED = 4 * gj + gs / 4;
          localparam [STATE_W-1:0] PRED_BITS = PRED[STATE_W-1:0];
          if (gn - 2 < FIXED) begin : g_implied
            assign source_dec[gj] = PRED_BITS[gn-2];
            assign source_rel[gj*REL_W+:REL_W] = REL_MAX;
          end else begin : g_stored
            assign source_dec[gj] = dec_reg[PRED*SLOTS+gn-2-FIXED];
            assign source_rel[gj*REL_W+:REL_W] = rel_reg[(PRED*SLOTS+gn-2-FIXED)*REL_W+:REL_W];
          end
        end

        assign {dec_next[gs*SLOTS+gn-FIXED], rel_next[(gs*SLOTS+gn-FIXED)*REL_W+:REL_W]} = exchange(
            source_dec, source_rel, select_reg[gs], limits
        );
      end
    end
  endgenerate

  always @(posedge clk) begin
    dec_reg <= dec_next;
    rel_reg <= rel_next;
  end

  // oldest pair of the best state, bit k in entry SPAN-1; best_reg and the
  // exchange registers hold the same update, because survivors need not have merged
  always @(posedge clk) begin
    pick_dec_reg    <= oldest_dec[best_reg];
    pick_rel_reg[0] <= oldest_rel[best_reg][REL_W-1:0];
    pick_rel_reg[1] <= oldest_rel[best_reg][2*REL_W-1:REL_W];
  end

  // extrinsic llr in half nats, rounded half away from zero
  always @(*) begin
    for (k = 0; k < 2; k = k + 1) begin
      prior = llr_prior[k*PRIOR_W+:PRIOR_W];
      if (pick_dec_reg[k]) begin
        app = -{{(EXT_W - REL_W) {1'b0}}, pick_rel_reg[k]};
      end else begin
        app = {{(EXT_W - REL_W) {1'b0}}, pick_rel_reg[k]};
      end
      extrinsic = app - {{(EXT_W - PRIOR_W - 1) {prior[PRIOR_W-1]}}, prior, 1'b0};
      magnitude = extrinsic[EXT_W-1] ? -extrinsic : extrinsic;
      halved = (magnitude + 1'b1) >> 1;
      limited = (halved > {{(EXT_W - LLR_W) {1'b0}}, LLR_MAX}) ? LLR_MAX : halved[LLR_W-1:0];
      llr_out_next[k] = extrinsic[EXT_W-1] ? -limited : limited;
    end
  end

  always @(posedge clk) begin
    dec_out_reg <= pick_dec_reg;
    llr_out_reg[0] <= llr_out_next[0];
    llr_out_reg[1] <= llr_out_next[1];
  end

  assign out_dec = dec_out_reg;
  assign out_llr = {llr_out_reg[1], llr_out_reg[0]};

endmodule
