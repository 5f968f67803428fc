module wrc_reassembler #(
    parameter ENGINES      = 4,
    parameter ENGINE_W     = 2,
    parameter BUFFER_DEPTH = 256,
    parameter ORDER_DEPTH  = 8
) (
    input wire clk,
    input wire rst_n,

    // decided pairs from the engines, emitted bits only
    input wire [   ENGINES-1:0] s_window_start,
    input wire [   ENGINES-1:0] s_pair_valid,
    input wire [   ENGINES-1:0] s_pair_context,
    input wire [ENGINES*12-1:0] s_pair_llr,
    input wire [ ENGINES*2-1:0] s_pair_dec,
    input wire [ ENGINES*2-1:0] s_pair_erase,
    input wire [ ENGINES*2-1:0] s_pair_emit,
    input wire [   ENGINES-1:0] s_pair_window_end,
    input wire [   ENGINES-1:0] s_pair_codeword_end,
    input wire [   ENGINES-1:0] s_pair_abort,

    // window order, one entry per committed window
    input wire                s_order_valid,
    input wire                s_order_context,
    input wire [ENGINE_W-1:0] s_order_engine,
    input wire                s_order_first,
    input wire [         7:0] s_order_tag,
    input wire [         5:0] s_order_take,

    // replay window order, one entry per dispatched replay window
    input wire                s_replay_order_valid,
    input wire [ENGINE_W-1:0] s_replay_order_engine,
    input wire                s_replay_order_first,
    input wire [         7:0] s_replay_order_tag,

    // window drained, returns its reservation
    output wire [           1:0] drain_valid,
    output wire [2*ENGINE_W-1:0] drain_engine,

    // line beats drained, one bit per engine
    output wire [ENGINES-1:0] line_pop,

    // line context beats
    output wire        m_line_valid,
    output wire [23:0] m_line_llr,
    output wire [ 3:0] m_line_erase,
    output wire [ 3:0] m_line_keep,
    output wire        m_line_first,
    output wire        m_line_last,
    output wire        m_line_abort,
    output wire [ 7:0] m_line_tag,
    output wire [ 5:0] m_line_take,

    // line decisions for the noise statistics
    output wire       m_dec_valid,
    output wire [3:0] m_dec_bits,
    output wire [3:0] m_dec_keep,
    output wire       m_dec_first,
    output wire       m_dec_last,
    output wire [7:0] m_dec_tag,

    // replay context beats
    output wire        m_replay_valid,
    input  wire        m_replay_ready,
    output wire [23:0] m_replay_llr,
    output wire [ 3:0] m_replay_erase,
    output wire [ 3:0] m_replay_keep,
    output wire        m_replay_last,
    output wire        m_replay_abort,
    output wire [ 7:0] m_replay_tag
);

  `include "wrc_defs.vh"

  localparam CONTEXTS = 2;
  localparam CONTEXT_LINE = 0;
  localparam CONTEXT_REPLAY = 1;
  localparam PAIR_LLR_W = 2 * WRC_LLR_W;
  localparam BEAT_LLR_W = WRC_LANES * WRC_LLR_W;

  // buffer entry fields
  localparam ENTRY_LLR_LSB = 0;
  localparam ENTRY_DEC_LSB = ENTRY_LLR_LSB + BEAT_LLR_W;
  localparam ENTRY_ERASE_LSB = ENTRY_DEC_LSB + WRC_LANES;
  localparam ENTRY_KEEP_LSB = ENTRY_ERASE_LSB + WRC_LANES;
  localparam ENTRY_WINDOW_END = ENTRY_KEEP_LSB + WRC_LANES;
  localparam ENTRY_CODEWORD_END = ENTRY_WINDOW_END + 1;
  localparam ENTRY_ABORT = ENTRY_CODEWORD_END + 1;
  localparam ENTRY_W = ENTRY_ABORT + 1;

  // order queue fields
  localparam ORDER_ENGINE_LSB = 0;
  localparam ORDER_FIRST = ORDER_ENGINE_LSB + ENGINE_W;
  localparam ORDER_TAG_LSB = ORDER_FIRST + 1;
  localparam ORDER_TAKE_LSB = ORDER_TAG_LSB + WRC_TAG_W;
  localparam ORDER_W = ORDER_TAKE_LSB + WRC_TAKE_W;
  localparam ORDER_PTR_W = $clog2(ORDER_DEPTH);
  localparam ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);


  // buffer push side, one buffer per context and engine
  wire [CONTEXTS*ENGINES-1:0] buffer_push;
  wire [CONTEXTS*ENGINES*ENTRY_W-1:0] buffer_push_data;
  wire [CONTEXTS*ENGINES-1:0] buffer_pop;
  wire [CONTEXTS*ENGINES-1:0] buffer_valid;
  wire [CONTEXTS*ENGINES*ENTRY_W-1:0] buffer_data;

  // pair packing per engine
  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_pack
      reg                   half_valid_reg;
      reg                   half_valid_next;
      reg  [PAIR_LLR_W-1:0] half_llr_reg;
      reg  [           1:0] half_dec_reg;
      reg  [           1:0] half_erase_reg;
      reg  [           1:0] half_emit_reg;

      wire                  pair_valid = s_pair_valid[engine];
      wire                  window_end = s_pair_window_end[engine];
      wire [           1:0] pair_emit = s_pair_emit[engine*2+:2];
      wire [PAIR_LLR_W-1:0] pair_llr;
      wire [           1:0] pair_dec = s_pair_dec[engine*2+:2] & pair_emit;
      wire [           1:0] pair_erase = s_pair_erase[engine*2+:2] & pair_emit;
      wire                  half_held = half_valid_reg & !s_window_start[engine];
      wire                  push_beat = pair_valid & (half_held | window_end);
      wire [   ENTRY_W-1:0] entry;

      assign pair_llr[0+:WRC_LLR_W] = pair_emit[0] ? s_pair_llr[engine*12+:WRC_LLR_W] :
          {WRC_LLR_W{1'b0}};
      assign pair_llr[WRC_LLR_W+:WRC_LLR_W] = pair_emit[1] ?
          s_pair_llr[engine*12+WRC_LLR_W+:WRC_LLR_W] : {WRC_LLR_W{1'b0}};

      // a window that ends on lanes 0 and 1 closes with a half beat
      assign entry[ENTRY_LLR_LSB+:BEAT_LLR_W] = half_held ? {pair_llr, half_llr_reg} :
          {{PAIR_LLR_W{1'b0}}, pair_llr};
      assign entry[ENTRY_DEC_LSB+:WRC_LANES] = half_held ? {pair_dec, half_dec_reg} :
          {2'b00, pair_dec};
      assign entry[ENTRY_ERASE_LSB+:WRC_LANES] = half_held ? {pair_erase, half_erase_reg} :
          {2'b00, pair_erase};
      assign entry[ENTRY_KEEP_LSB+:WRC_LANES] = half_held ? {pair_emit, half_emit_reg} :
          {2'b00, pair_emit};
      assign entry[ENTRY_WINDOW_END] = window_end;
      assign entry[ENTRY_CODEWORD_END] = window_end & s_pair_codeword_end[engine];
      assign entry[ENTRY_ABORT] = window_end & s_pair_abort[engine];

      // a new window never starts with half a beat
      always @(*) begin
        half_valid_next = half_valid_reg & !s_window_start[engine];
        if (pair_valid) begin
          half_valid_next = !half_valid_next & !window_end;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          half_valid_reg <= 1'b0;
        end else begin
          half_valid_reg <= half_valid_next;
        end
      end

      always @(posedge clk) begin
        if (pair_valid & !half_held) begin
          half_llr_reg   <= pair_llr;
          half_dec_reg   <= pair_dec;
          half_erase_reg <= pair_erase;
          half_emit_reg  <= pair_emit;
        end
      end

      assign buffer_push[CONTEXT_LINE*ENGINES+engine] = push_beat & !s_pair_context[engine];
      assign buffer_push[CONTEXT_REPLAY*ENGINES+engine] = push_beat & s_pair_context[engine];
      assign buffer_push_data[(CONTEXT_LINE*ENGINES+engine)*ENTRY_W+:ENTRY_W] = entry;
      assign buffer_push_data[(CONTEXT_REPLAY*ENGINES+engine)*ENTRY_W+:ENTRY_W] = entry;
    end
  endgenerate

  // beat buffers
  genvar buffer;
  generate
    for (buffer = 0; buffer < CONTEXTS * ENGINES; buffer = buffer + 1) begin : g_buffer
      wrc_llr_out_fifo #(
          .DEPTH(BUFFER_DEPTH),
          .WIDTH(ENTRY_W)
      ) u_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (buffer_push[buffer]),
          .push_data(buffer_push_data[buffer*ENTRY_W+:ENTRY_W]),
          .pop_ready(buffer_pop[buffer]),
          .pop_valid(buffer_valid[buffer]),
          .pop_data (buffer_data[buffer*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // in-order drain per context
  wire [CONTEXTS-1:0] out_valid;
  wire [CONTEXTS-1:0] out_ready;
  wire [CONTEXTS*ENTRY_W-1:0] out_entry;
  wire [CONTEXTS-1:0] out_first;
  wire [CONTEXTS*WRC_TAG_W-1:0] out_tag;
  wire [CONTEXTS*WRC_TAKE_W-1:0] out_take;
  wire [CONTEXTS-1:0] window_done;
  wire [CONTEXTS*ENGINE_W-1:0] window_done_engine;

  genvar ctx;
  generate
    for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin : g_context
      reg [ORDER_W-1:0] order_mem[0:ORDER_DEPTH-1];
      reg [ORDER_PTR_W-1:0] order_wr_ptr_reg;
      reg [ORDER_PTR_W-1:0] order_rd_ptr_reg;
      reg [ORDER_COUNT_W-1:0] order_count_reg;
      reg started_reg;
      reg started_next;
      reg beat_valid_reg;
      reg beat_valid_next;
      reg [ENTRY_W-1:0] beat_entry_reg;
      reg beat_first_reg;
      reg [WRC_TAG_W-1:0] beat_tag_reg;
      reg [WRC_TAKE_W-1:0] beat_take_reg;

      wire order_push = (ctx == CONTEXT_REPLAY) ?
          (s_replay_order_valid | (s_order_valid & s_order_context)) :
          (s_order_valid & !s_order_context);
      wire [ORDER_W-1:0] order_entry = ((ctx == CONTEXT_REPLAY) & s_replay_order_valid) ?
          {{WRC_TAKE_W{1'b0}}, s_replay_order_tag, s_replay_order_first, s_replay_order_engine} :
          {s_order_take, s_order_tag, s_order_first, s_order_engine};
      wire order_nonempty = (order_count_reg != {ORDER_COUNT_W{1'b0}});
      wire [ORDER_W-1:0] order_head = order_mem[order_rd_ptr_reg];
      wire [ENGINE_W-1:0] head_engine = order_head[ORDER_ENGINE_LSB+:ENGINE_W];
      wire [ENGINES-1:0] context_valid = buffer_valid[ctx*ENGINES+:ENGINES];
      wire [ENGINES*ENTRY_W-1:0] context_data = buffer_data[ctx*ENGINES*ENTRY_W+:ENGINES*ENTRY_W];
      wire head_valid = order_nonempty & context_valid[head_engine];
      reg [ENTRY_W-1:0] head_entry;

      integer choice;
      always @(*) begin
        head_entry = context_data[0+:ENTRY_W];
        for (choice = 1; choice < ENGINES; choice = choice + 1) begin
          if (head_engine == choice[ENGINE_W-1:0]) begin
            head_entry = context_data[choice*ENTRY_W+:ENTRY_W];
          end
        end
      end
      wire advance = !beat_valid_reg | out_ready[ctx];
      wire take = head_valid & advance;
      wire order_pop = take & head_entry[ENTRY_WINDOW_END];

      genvar select;
      for (select = 0; select < ENGINES; select = select + 1) begin : g_pop
        assign buffer_pop[ctx*ENGINES+select] = take & (head_engine == select[ENGINE_W-1:0]);
      end

      always @(*) begin
        started_next = started_reg;
        beat_valid_next = beat_valid_reg & !out_ready[ctx];
        if (take) begin
          started_next = !head_entry[ENTRY_WINDOW_END];
          beat_valid_next = 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          order_wr_ptr_reg <= {ORDER_PTR_W{1'b0}};
          order_rd_ptr_reg <= {ORDER_PTR_W{1'b0}};
          order_count_reg <= {ORDER_COUNT_W{1'b0}};
          started_reg <= 1'b0;
          beat_valid_reg <= 1'b0;
          beat_entry_reg <= {ENTRY_W{1'b0}};
          beat_first_reg <= 1'b0;
          beat_tag_reg <= {WRC_TAG_W{1'b0}};
          beat_take_reg <= {WRC_TAKE_W{1'b0}};
        end else begin
          if (order_push) begin
            order_wr_ptr_reg <= order_wr_ptr_reg + 1'b1;
          end
          if (order_pop) begin
            order_rd_ptr_reg <= order_rd_ptr_reg + 1'b1;
          end
          order_count_reg <= order_count_reg + {{(ORDER_COUNT_W - 1) {1'b0}}, order_push} -
              {{(ORDER_COUNT_W - 1) {1'b0}}, order_pop};
          started_reg <= started_next;
          beat_valid_reg <= beat_valid_next;
          if (take) begin
            beat_entry_reg <= head_entry;
            beat_first_reg <= order_head[ORDER_FIRST] & !started_reg;
            beat_tag_reg   <= order_head[ORDER_TAG_LSB+:WRC_TAG_W];
            beat_take_reg  <= order_head[ORDER_TAKE_LSB+:WRC_TAKE_W];
          end
        end
      end

      always @(posedge clk) begin
        if (order_push) begin
          order_mem[order_wr_ptr_reg] <= order_entry;
        end
      end

      assign out_valid[ctx] = beat_valid_reg;
      assign out_entry[ctx*ENTRY_W+:ENTRY_W] = beat_entry_reg;
      assign out_first[ctx] = beat_first_reg;
      assign out_tag[ctx*WRC_TAG_W+:WRC_TAG_W] = beat_tag_reg;
      assign out_take[ctx*WRC_TAKE_W+:WRC_TAKE_W] = beat_take_reg;
      assign window_done[ctx] = order_pop;
      assign window_done_engine[ctx*ENGINE_W+:ENGINE_W] = head_engine;
    end
  endgenerate

  // the line context is never stalled, the line fifo drops instead
  assign out_ready[CONTEXT_LINE]   = 1'b1;
  assign out_ready[CONTEXT_REPLAY] = m_replay_ready;

  // drained windows return their reservation
  reg [CONTEXTS-1:0] drain_valid_reg;
  reg [CONTEXTS*ENGINE_W-1:0] drain_engine_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_valid_reg  <= {CONTEXTS{1'b0}};
      drain_engine_reg <= {(CONTEXTS * ENGINE_W) {1'b0}};
    end else begin
      drain_valid_reg  <= window_done;
      drain_engine_reg <= window_done_engine;
    end
  end

  assign drain_valid  = drain_valid_reg;
  assign drain_engine = drain_engine_reg;
  assign line_pop     = buffer_pop[CONTEXT_LINE*ENGINES+:ENGINES];

  // line outputs
  wire [ENTRY_W-1:0] line_entry = out_entry[CONTEXT_LINE*ENTRY_W+:ENTRY_W];
  wire               line_last = line_entry[ENTRY_CODEWORD_END];

  assign m_line_valid = out_valid[CONTEXT_LINE];
  assign m_line_llr = line_entry[ENTRY_LLR_LSB+:BEAT_LLR_W];
  assign m_line_erase = line_entry[ENTRY_ERASE_LSB+:WRC_LANES];
  assign m_line_keep = line_last ? line_entry[ENTRY_KEEP_LSB+:WRC_LANES] : {WRC_LANES{1'b1}};
  assign m_line_first = out_first[CONTEXT_LINE];
  assign m_line_last = line_last;
  assign m_line_abort = line_entry[ENTRY_ABORT];
  assign m_line_tag = out_tag[CONTEXT_LINE*WRC_TAG_W+:WRC_TAG_W];
  assign m_line_take = out_take[CONTEXT_LINE*WRC_TAKE_W+:WRC_TAKE_W];

  assign m_dec_valid = out_valid[CONTEXT_LINE];
  assign m_dec_bits = line_entry[ENTRY_DEC_LSB+:WRC_LANES];
  assign m_dec_keep = m_line_keep;
  assign m_dec_first = m_line_first;
  assign m_dec_last = line_last;
  assign m_dec_tag = m_line_tag;

  // replay outputs
  wire [ENTRY_W-1:0] replay_entry = out_entry[CONTEXT_REPLAY*ENTRY_W+:ENTRY_W];
  wire               replay_last = replay_entry[ENTRY_CODEWORD_END];

  assign m_replay_valid = out_valid[CONTEXT_REPLAY];
  assign m_replay_llr   = replay_entry[ENTRY_LLR_LSB+:BEAT_LLR_W];
  assign m_replay_erase = replay_entry[ENTRY_ERASE_LSB+:WRC_LANES];
  assign m_replay_keep  = replay_last ? replay_entry[ENTRY_KEEP_LSB+:WRC_LANES] : {WRC_LANES{1'b1}};
  assign m_replay_last  = replay_last;
  assign m_replay_abort = replay_entry[ENTRY_ABORT];
  assign m_replay_tag   = out_tag[CONTEXT_REPLAY*WRC_TAG_W+:WRC_TAG_W];

  // replay windows carry no take
  wire unused_ok;
  assign unused_ok = &{1'b0, out_take[CONTEXT_REPLAY*WRC_TAKE_W+:WRC_TAKE_W]};

endmodule
