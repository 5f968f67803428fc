module wrc_framer_track (
    input wire clk,
    input wire rst_n,

    input wire        s_valid,
    input wire [21:0] s_sb,
    input wire [15:0] s_target,
    input wire [13:0] s_word,
    input wire [ 3:0] s_primary_hit,
    input wire [ 3:0] s_alternate_hit,

    input wire [ 3:0] s_state,
    input wire [11:0] s_window,
    input wire [15:0] s_length,

    // sector records for the output stage
    output wire        rec_create,
    output wire [ 1:0] rec_phase,
    output wire [15:0] rec_length,
    output wire [21:0] rec_sb,
    output wire [35:0] rec_desc,
    output wire        rec_end,
    output wire [15:0] rec_end_bit,
    output wire        rec_abort,

    output wire       res_valid,
    output wire [2:0] res_seq,
    output wire [1:0] res_code,

    output wire evt_sync_miss,
    output wire evt_abort,
    output wire evt_abort_early,
    output wire evt_alternate
);

  `include "wrc_defs.vh"

  localparam POS_W = 16;
  localparam WINDOW_W = 12;

  localparam [POS_W-1:0] FIRST_END = WRC_MARK_W - 1;
  localparam [POS_W-1:0] PRIMARY_OFFSET = WRC_MARK_W + 1;
  localparam [POS_W-1:0] ALTERNATE_OFFSET = 1;
  localparam [POS_W-1:0] TAIL_LAST = WRC_TAIL_BITS - 1;
  localparam [WRC_CW_LEN_W-1:0] LENGTH_MIN = WRC_CW_MIN;
  localparam [WRC_CW_LEN_W-1:0] LENGTH_MAX = WRC_CW_MAX;
  localparam [WINDOW_W-1:0] WINDOW_MIN = WRC_MARK_W;

  // sector states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SEARCH = 3'd1;
  localparam [2:0] ST_FOUND = 3'd2;
  localparam [2:0] ST_DATA = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  // result codes
  localparam [1:0] RES_HIT = 2'd0;
  localparam [1:0] RES_MISS = 2'd1;
  localparam [1:0] RES_ABORT = 2'd2;
  localparam [1:0] RES_ABORT_EARLY = 2'd3;

  localparam [WRC_SB_W-1:0] SB_SECTOR_MASK = (22'h7 << WRC_SB_SEQ_LSB) |
      (22'h3 << WRC_SB_ZONE_LSB) | (22'hff << WRC_SB_TAG_LSB);

  reg  [             2:0] state_reg;
  reg  [             2:0] state_next;
  reg  [       POS_W-1:0] start_reg;
  reg  [       POS_W-1:0] start_next;
  reg  [       POS_W-1:0] tail_end_reg;
  reg  [WRC_CW_LEN_W-1:0] length_reg;
  reg  [WRC_CW_LEN_W-1:0] length_next;
  reg  [  WRC_DESC_W-1:0] desc_reg;
  reg  [  WRC_DESC_W-1:0] desc_next;
  reg                     res_valid_reg;
  reg                     res_valid_next;
  reg  [             1:0] res_code_reg;
  reg  [             1:0] res_code_next;
  reg  [   WRC_SEQ_W-1:0] res_seq_reg;
  reg                     alternate_event_reg;
  reg                     alternate_event_next;

  reg                     create;
  reg  [             1:0] phase;
  reg                     end_now;
  reg  [       POS_W-1:0] end_bit;
  reg                     abort;

  wire                    sos;
  wire                    eos;
  wire [       POS_W-1:0] word_first;
  wire [       POS_W-1:0] word_last;
  wire [    WINDOW_W-1:0] window;
  wire [       POS_W-1:0] window_last;
  wire                    window_closes;
  wire [WRC_CW_LEN_W-1:0] length_in_use;
  wire [       POS_W-1:0] hit_start;
  wire                    hit_start_here;
  reg                     tail_ready_reg;
  wire                    found_start_here;
  wire [       POS_W-1:0] found_last_bit;

  reg  [       POS_W-1:0] lane_position        [0:WRC_LANES-1];
  reg  [   WRC_LANES-1:0] candidate;
  reg                     hit;
  reg                     hit_primary;
  reg  [             1:0] hit_lane;

  assign sos = s_sb[WRC_SB_SOS];
  assign eos = s_sb[WRC_SB_EOS];
  assign word_first = {s_word, 2'b00};
  assign word_last = {s_word, 2'b11};
  assign window = (s_window < WINDOW_MIN) ? WINDOW_MIN : s_window;
  assign window_last = {{(POS_W - WINDOW_W) {1'b0}}, window} - 1'b1;
  assign window_closes = word_last >= window_last;
  assign length_in_use = (s_length < LENGTH_MIN) ? LENGTH_MIN : (s_length > LENGTH_MAX) ? LENGTH_MAX : s_length;

  // earliest hit of the word, primary first at one position
  always @* begin : p_earliest_hit
    integer lane;

    hit         = 1'b0;
    hit_primary = 1'b0;
    hit_lane    = 2'd0;
    for (lane = WRC_LANES - 1; lane >= 0; lane = lane - 1) begin
      lane_position[lane] = word_first + lane[POS_W-1:0];
      candidate[lane] = lane_position[lane] >= FIRST_END && lane_position[lane] <= window_last;
      if (candidate[lane] && (s_primary_hit[lane] || s_alternate_hit[lane])) begin
        hit         = 1'b1;
        hit_primary = s_primary_hit[lane];
        hit_lane    = lane[1:0];
      end
    end
  end

  // an alternate hit in lanes 0 to 2 puts bit 0 in the same word
  assign hit_start = word_first + {{(POS_W - 2) {1'b0}}, hit_lane} + (hit_primary ? PRIMARY_OFFSET : ALTERNATE_OFFSET);
  assign hit_start_here = !hit_primary && hit_lane != 2'd3;
  assign found_start_here = start_reg <= word_last;
  assign found_last_bit = word_last - start_reg;

  always @* begin
    state_next           = state_reg;
    start_next           = start_reg;
    length_next          = length_reg;
    desc_next            = desc_reg;
    create               = 1'b0;
    phase                = start_reg[1:0];
    end_now              = 1'b0;
    end_bit              = length_reg + TAIL_LAST;
    abort                = 1'b0;
    res_valid_next       = 1'b0;
    res_code_next        = res_code_reg;
    alternate_event_next = 1'b0;

    if (s_valid) begin
      case (sos ? ST_SEARCH : state_reg)
        ST_SEARCH: begin
          if (sos) begin
            length_next = length_in_use;
            desc_next   = {s_state, length_in_use, s_target};
          end
          if (hit) begin
            start_next = hit_start;
            alternate_event_next = !hit_primary;
            if (hit_start_here) begin
              create = 1'b1;
              phase  = hit_start[1:0];
              if (eos) begin
                end_now = 1'b1;
                end_bit = {{(POS_W - 2) {1'b0}}, 2'd2 - hit_lane};
                abort = 1'b1;
                res_valid_next = 1'b1;
                res_code_next = RES_ABORT;
                state_next = ST_IDLE;
              end else begin
                state_next = ST_DATA;
              end
            end else if (eos) begin
              res_valid_next = 1'b1;
              res_code_next = RES_ABORT_EARLY;
              state_next = ST_IDLE;
            end else begin
              state_next = ST_FOUND;
            end
          end else if (window_closes) begin
            res_valid_next = 1'b1;
            res_code_next = RES_MISS;
            state_next = eos ? ST_IDLE : ST_DONE;
          end else if (eos) begin
            res_valid_next = 1'b1;
            res_code_next = RES_ABORT_EARLY;
            state_next = ST_IDLE;
          end else begin
            state_next = ST_SEARCH;
          end
        end

        ST_FOUND: begin
          if (found_start_here) begin
            create = 1'b1;
            if (eos) begin
              end_now = 1'b1;
              end_bit = found_last_bit;
              abort = 1'b1;
              res_valid_next = 1'b1;
              res_code_next = RES_ABORT;
              state_next = ST_IDLE;
            end else begin
              state_next = ST_DATA;
            end
          end else if (eos) begin
            res_valid_next = 1'b1;
            res_code_next = RES_ABORT_EARLY;
            state_next = ST_IDLE;
          end
        end

        ST_DATA: begin
          if (tail_ready_reg && tail_end_reg <= word_last) begin
            end_now = 1'b1;
            res_valid_next = 1'b1;
            res_code_next = RES_HIT;
            state_next = eos ? ST_IDLE : ST_DONE;
          end else if (eos) begin
            end_now = 1'b1;
            end_bit = found_last_bit;
            abort = 1'b1;
            res_valid_next = 1'b1;
            res_code_next = RES_ABORT;
            state_next = ST_IDLE;
          end
        end

        ST_DONE: begin
          if (eos) begin
            state_next = ST_IDLE;
          end
        end

        default: begin
          state_next = ST_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg           <= ST_IDLE;
      start_reg           <= {POS_W{1'b0}};
      tail_end_reg        <= {POS_W{1'b0}};
      tail_ready_reg      <= 1'b0;
      length_reg          <= LENGTH_MAX;
      desc_reg            <= {WRC_DESC_W{1'b0}};
      res_valid_reg       <= 1'b0;
      res_code_reg        <= RES_HIT;
      res_seq_reg         <= {WRC_SEQ_W{1'b0}};
      alternate_event_reg <= 1'b0;
    end else begin
      state_reg           <= state_next;
      start_reg           <= start_next;
      length_reg          <= length_next;
      desc_reg            <= desc_next;
      res_valid_reg       <= res_valid_next;
      res_code_reg        <= res_code_next;
      alternate_event_reg <= alternate_event_next;
      if (s_valid) begin
        res_seq_reg <= s_sb[WRC_SB_SEQ_LSB+:WRC_SEQ_W];
      end

      // the tail end trails a new start by one cycle, and no codeword is that short
      tail_end_reg   <= start_reg + length_reg + TAIL_LAST;
      tail_ready_reg <= start_next == start_reg;
    end
  end

  assign rec_create      = create;
  assign rec_phase       = phase;
  assign rec_length      = length_reg;
  assign rec_sb          = s_sb & SB_SECTOR_MASK;
  assign rec_desc        = desc_reg;
  assign rec_end         = end_now;
  assign rec_end_bit     = end_bit;
  assign rec_abort       = abort;

  assign res_valid       = res_valid_reg;
  assign res_seq         = res_seq_reg;
  assign res_code        = res_code_reg;
  assign evt_sync_miss   = res_valid_reg && res_code_reg == RES_MISS;
  assign evt_abort       = res_valid_reg && res_code_reg == RES_ABORT;
  assign evt_abort_early = res_valid_reg && res_code_reg == RES_ABORT_EARLY;
  assign evt_alternate   = alternate_event_reg;

endmodule
