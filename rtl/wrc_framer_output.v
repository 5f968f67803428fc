module wrc_framer_output (
    input wire clk,
    input wire rst_n,

    input wire        s_valid,
    input wire [31:0] s_data,

    input wire        rec_create,
    input wire [ 1:0] rec_phase,
    input wire [15:0] rec_length,
    input wire [21:0] rec_sb,
    input wire [35:0] rec_desc,
    input wire        rec_end,
    input wire [15:0] rec_end_bit,
    input wire        rec_abort,

    output wire        fr_valid,
    output wire [31:0] fr_data,
    output wire [21:0] fr_sb,
    output wire [35:0] fr_desc
);

  `include "wrc_defs.vh"

  localparam BUFFER_WORDS = 9;
  localparam INDEX_W = 6;
  localparam POS_W = 16;
  localparam BIT_W = POS_W + 2;
  localparam WORD_W = WRC_LANES * WRC_EQ_W;
  localparam HEAD_WORDS = WRC_HEAD_BITS / WRC_LANES;

  localparam [INDEX_W-1:0] HEAD_DISTANCE = HEAD_WORDS;
  localparam signed [BIT_W-1:0] FIRST_BIT = -WRC_HEAD_BITS;
  localparam signed [BIT_W-1:0] WORD_BITS = WRC_LANES;

  // delay line, entry 0 the latest eq word
  reg         [           WORD_W-1:0] buffer_reg           [0:BUFFER_WORDS-1];
  reg         [          INDEX_W-1:0] newest_reg;
  wire        [          INDEX_W-1:0] newest_next;

  // sector being sent
  reg                                 current_valid_reg;
  reg         [          INDEX_W-1:0] current_head_reg;
  reg         [                  1:0] current_phase_reg;
  reg         [            POS_W-1:0] current_length_reg;
  reg         [         WRC_SB_W-1:0] current_sb_reg;
  reg         [       WRC_DESC_W-1:0] current_desc_reg;
  reg                                 current_end_reg;
  reg         [            POS_W-1:0] current_end_bit_reg;
  reg                                 current_abort_reg;


  // reader, first bit of the next word and buffer entry of its lower half
  reg signed  [            BIT_W-1:0] bit_reg;
  reg signed  [          INDEX_W-1:0] depth_reg;

  reg                                 fr_valid_reg;
  reg         [           WORD_W-1:0] fr_data_reg;
  reg         [         WRC_SB_W-1:0] fr_sb_reg;
  reg         [       WRC_DESC_W-1:0] fr_desc_reg;

  // next state
  reg                                 current_valid_next;
  reg         [          INDEX_W-1:0] current_head_next;
  reg         [                  1:0] current_phase_next;
  reg         [            POS_W-1:0] current_length_next;
  reg         [         WRC_SB_W-1:0] current_sb_next;
  reg         [       WRC_DESC_W-1:0] current_desc_next;
  reg                                 current_end_next;
  reg         [            POS_W-1:0] current_end_bit_next;
  reg                                 current_abort_next;
  reg signed  [            BIT_W-1:0] bit_next;
  reg signed  [          INDEX_W-1:0] depth_next;
  reg         [         WRC_SB_W-1:0] word_sb;
  reg         [           WORD_W-1:0] word_data;

  wire        [          INDEX_W-1:0] create_head;
  wire signed [            BIT_W-1:0] end_bit;
  wire signed [            BIT_W-1:0] last_codeword_bit;
  wire signed [            BIT_W-1:0] word_last_bit;
  wire                                final_word;
  wire        [                  1:0] top_lane;
  wire                                need_upper;
  wire                                ready;
  wire                                emit;
  wire                                early_cwe;
  wire                                normal_cwe;
  wire        [                  3:0] lower_entry;
  wire        [                  3:0] upper_entry;
  wire        [2*WORD_W-WRC_EQ_W-1:0] pair;
  wire        [           WORD_W-1:0] aligned;

  assign newest_next = s_valid ? newest_reg + 1'b1 : newest_reg;

  // the record is created with the word of bit 0, eight words after its head
  assign create_head = newest_next - HEAD_DISTANCE;

  // readiness of the next word
  assign end_bit = $signed({2'b00, current_end_bit_reg});
  assign last_codeword_bit = $signed({2'b00, current_length_reg}) - 1;
  assign word_last_bit = bit_reg + WORD_BITS - 1;
  assign final_word = current_end_reg && end_bit <= word_last_bit;
  assign top_lane = final_word ? end_bit[1:0] : 2'd3;
  assign need_upper = current_phase_reg != 2'd0 && ({1'b0, top_lane} + {1'b0, current_phase_reg}) >= 3'd4;
  assign ready = current_valid_reg && (need_upper ? depth_reg >= 1 : depth_reg >= 0);
  assign emit = ready;

  // realign across two buffered words, entries past the buffer only while idle
  assign lower_entry = (depth_reg > 0) ? depth_reg[3:0] : 4'd0;
  assign upper_entry = (depth_reg > 1) ? depth_reg[3:0] - 1'b1 : 4'd0;
  assign pair = {buffer_reg[upper_entry][WORD_W-WRC_EQ_W-1:0], buffer_reg[lower_entry]};
  assign aligned = (current_phase_reg == 2'd0) ? pair[0+:WORD_W] :
      (current_phase_reg == 2'd1) ? pair[WRC_EQ_W+:WORD_W] :
      (current_phase_reg == 2'd2) ? pair[2*WRC_EQ_W+:WORD_W] : pair[3*WRC_EQ_W+:WORD_W];

  assign early_cwe = final_word && current_abort_reg && end_bit < last_codeword_bit;
  assign normal_cwe = last_codeword_bit >= bit_reg && last_codeword_bit <= word_last_bit;

  always @* begin : p_mask
    integer lane;

    for (lane = 0; lane < WRC_LANES; lane = lane + 1) begin
      if (final_word && lane[1:0] > top_lane) begin
        word_data[lane*WRC_EQ_W+:WRC_EQ_W] = WRC_ERASED;
      end else begin
        word_data[lane*WRC_EQ_W+:WRC_EQ_W] = aligned[lane*WRC_EQ_W+:WRC_EQ_W];
      end
    end
  end

  always @* begin
    word_sb = current_sb_reg;
    word_sb[WRC_SB_SOS] = bit_reg == FIRST_BIT;
    word_sb[WRC_SB_HEAD] = bit_reg < 0;
    word_sb[WRC_SB_CWS] = bit_reg == 0;
    word_sb[WRC_SB_CWE] = early_cwe || normal_cwe;
    word_sb[WRC_SB_TAIL] = bit_reg > last_codeword_bit;
    word_sb[WRC_SB_ABORT] = final_word && current_abort_reg;
    word_sb[WRC_SB_EOS] = final_word;
    if (early_cwe) begin
      word_sb[WRC_SB_LAST_LSB+:2] = end_bit[1:0];
    end else if (normal_cwe) begin
      word_sb[WRC_SB_LAST_LSB+:2] = last_codeword_bit[1:0];
    end else begin
      word_sb[WRC_SB_LAST_LSB+:2] = 2'd0;
    end
  end

  // sector record
  always @* begin
    current_valid_next   = current_valid_reg;
    current_head_next    = current_head_reg;
    current_phase_next   = current_phase_reg;
    current_length_next  = current_length_reg;
    current_sb_next      = current_sb_reg;
    current_desc_next    = current_desc_reg;
    current_end_next     = current_end_reg;
    current_end_bit_next = current_end_bit_reg;
    current_abort_next   = current_abort_reg;
    bit_next             = emit ? bit_reg + WORD_BITS : bit_reg;
    depth_next           = depth_reg + (s_valid ? 1 : 0) - (emit ? 1 : 0);

    if (emit && final_word) begin
      current_valid_next = 1'b0;
    end

    // the previous sector sends its last word no later than the cycle of the next record
    if (rec_create) begin
      current_valid_next   = 1'b1;
      current_head_next    = create_head;
      current_phase_next   = rec_phase;
      current_length_next  = rec_length;
      current_sb_next      = rec_sb;
      current_desc_next    = rec_desc;
      current_end_next     = rec_end;
      current_end_bit_next = rec_end_bit;
      current_abort_next   = rec_abort;
      bit_next             = FIRST_BIT;
      depth_next           = $signed(newest_next - create_head);
    end else if (rec_end) begin
      current_end_next     = 1'b1;
      current_end_bit_next = rec_end_bit;
      current_abort_next   = rec_abort;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      newest_reg          <= {INDEX_W{1'b0}};
      current_valid_reg   <= 1'b0;
      current_head_reg    <= {INDEX_W{1'b0}};
      current_phase_reg   <= 2'd0;
      current_length_reg  <= {POS_W{1'b0}};
      current_sb_reg      <= {WRC_SB_W{1'b0}};
      current_desc_reg    <= {WRC_DESC_W{1'b0}};
      current_end_reg     <= 1'b0;
      current_end_bit_reg <= {POS_W{1'b0}};
      current_abort_reg   <= 1'b0;
      bit_reg             <= FIRST_BIT;
      depth_reg           <= {INDEX_W{1'b0}};
      fr_valid_reg        <= 1'b0;
    end else begin
      newest_reg          <= newest_next;
      current_valid_reg   <= current_valid_next;
      current_head_reg    <= current_head_next;
      current_phase_reg   <= current_phase_next;
      current_length_reg  <= current_length_next;
      current_sb_reg      <= current_sb_next;
      current_desc_reg    <= current_desc_next;
      current_end_reg     <= current_end_next;
      current_end_bit_reg <= current_end_bit_next;
      current_abort_reg   <= current_abort_next;
      bit_reg             <= bit_next;
      depth_reg           <= depth_next;
      fr_valid_reg        <= emit;
    end
  end

  always @(posedge clk) begin : p_data
    integer entry;

    if (s_valid) begin
      buffer_reg[0] <= s_data;
      for (entry = 1; entry < BUFFER_WORDS; entry = entry + 1) begin
        buffer_reg[entry] <= buffer_reg[entry-1];
      end
    end
    if (emit) begin
      fr_data_reg <= word_data;
      fr_sb_reg   <= word_sb;
      fr_desc_reg <= current_desc_reg;
    end
  end

  assign fr_valid = fr_valid_reg;
  assign fr_data  = fr_data_reg;
  assign fr_sb    = fr_sb_reg;
  assign fr_desc  = fr_desc_reg;

endmodule
