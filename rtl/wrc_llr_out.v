module wrc_llr_out #(
    parameter FIFO_DEPTH = 1024
) (
    input wire clk,
    input wire rst_n,

    // beats from the reassembler, never stalled
    input wire        s_beat_valid,
    input wire [23:0] s_beat_llr,
    input wire [ 3:0] s_beat_erase,
    input wire [ 3:0] s_beat_keep,
    input wire        s_beat_first,
    input wire        s_beat_last,
    input wire        s_beat_abort,
    input wire [ 7:0] s_beat_tag,
    input wire [ 5:0] s_beat_take,

    output wire        m_axis_llr_tvalid,
    input  wire        m_axis_llr_tready,
    output wire [31:0] m_axis_llr_tdata,
    output wire [ 3:0] m_axis_llr_tkeep,
    output wire        m_axis_llr_tlast,
    output wire [15:0] m_axis_llr_tuser,

    output wire       evt_llr_overflow,
    output wire [5:0] evt_llr_overflow_take,
    output wire       evt_llr_drop,
    output wire [7:0] evt_llr_drop_tag
);

  `include "wrc_defs.vh"

  localparam LLRS_W = WRC_LANES * WRC_LLR_W;
  localparam ENTRY_W = LLRS_W + 4 + WRC_TKEEP_W + 3 + WRC_TAG_W;
  localparam COUNT_W = $clog2(FIFO_DEPTH + 1);

  // entry fields
  localparam ENTRY_LLR_LSB = 0;
  localparam ENTRY_ERASE_LSB = ENTRY_LLR_LSB + LLRS_W;
  localparam ENTRY_KEEP_LSB = ENTRY_ERASE_LSB + 4;
  localparam ENTRY_LAST = ENTRY_KEEP_LSB + WRC_TKEEP_W;
  localparam ENTRY_ABORT = ENTRY_LAST + 1;
  localparam ENTRY_OVERFLOW = ENTRY_ABORT + 1;
  localparam ENTRY_TAG_LSB = ENTRY_OVERFLOW + 1;

  localparam [COUNT_W-1:0] FULL_LEVEL = FIFO_DEPTH;
  localparam [COUNT_W-1:0] DATA_FULL_LEVEL = FIFO_DEPTH - 1;

  reg                   truncate_reg;
  reg                   truncate_next;
  reg                   open_reg;
  reg                   open_next;
  reg                   overflow_event_reg;
  reg                   overflow_event_next;
  reg                   drop_event_reg;
  reg                   drop_event_next;
  reg  [ WRC_TAG_W-1:0] drop_tag_reg;
  reg  [ WRC_TAG_W-1:0] drop_tag_next;
  reg  [WRC_TAKE_W-1:0] overflow_take_reg;

  reg                   push;
  wire [   ENTRY_W-1:0] push_entry;
  reg  [   COUNT_W-1:0] count;
  wire                  transfer;
  wire                  head_valid;
  wire [   ENTRY_W-1:0] head_entry;
  wire                  room_data;
  wire                  room_close;

  // a data beat keeps one entry free for the closing beat
  assign room_data  = (count < DATA_FULL_LEVEL);
  assign room_close = (count < FULL_LEVEL);

  // admission, beats of a codeword that was not admitted are discarded
  always @(*) begin
    push = 1'b0;
    truncate_next = truncate_reg;
    open_next = open_reg;
    overflow_event_next = 1'b0;
    drop_event_next = 1'b0;
    drop_tag_next = drop_tag_reg;

    if (s_beat_valid) begin
      if (s_beat_first) begin
        truncate_next = 1'b0;
        if (s_beat_last ? room_close : room_data) begin
          push = 1'b1;
          open_next = !s_beat_last;
        end else begin
          open_next = 1'b0;
          overflow_event_next = 1'b1;
          drop_event_next = 1'b1;
          drop_tag_next = s_beat_tag;
        end
      end else if (!open_reg) begin
        push = 1'b0;
      end else if (s_beat_last) begin
        push = 1'b1;
        open_next = 1'b0;
        truncate_next = 1'b0;
      end else if (!truncate_reg && room_data) begin
        push = 1'b1;
      end else begin
        truncate_next = 1'b1;
        overflow_event_next = !truncate_reg;
      end
    end
  end

  assign push_entry[ENTRY_LLR_LSB+:LLRS_W] = s_beat_llr;
  assign push_entry[ENTRY_ERASE_LSB+:4] = s_beat_erase;
  assign push_entry[ENTRY_KEEP_LSB+:WRC_TKEEP_W] = s_beat_last ? s_beat_keep : {WRC_TKEEP_W{1'b1}};
  assign push_entry[ENTRY_LAST] = s_beat_last;
  assign push_entry[ENTRY_ABORT] = s_beat_last & s_beat_abort;
  assign push_entry[ENTRY_OVERFLOW] = s_beat_last & truncate_reg;
  assign push_entry[ENTRY_TAG_LSB+:WRC_TAG_W] = s_beat_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      truncate_reg <= 1'b0;
      open_reg <= 1'b0;
      overflow_event_reg <= 1'b0;
      drop_event_reg <= 1'b0;
      drop_tag_reg <= {WRC_TAG_W{1'b0}};
      overflow_take_reg <= {WRC_TAKE_W{1'b0}};
    end else begin
      if (overflow_event_next) begin
        overflow_take_reg <= s_beat_take;
      end
      truncate_reg <= truncate_next;
      open_reg <= open_next;
      overflow_event_reg <= overflow_event_next;
      drop_event_reg <= drop_event_next;
      drop_tag_reg <= drop_tag_next;
    end
  end

  wrc_llr_out_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_entry),
      .pop_ready(m_axis_llr_tready),
      .pop_valid(head_valid),
      .pop_data (head_entry)
  );

  // occupancy, beats written and not yet transferred
  assign transfer = m_axis_llr_tvalid & m_axis_llr_tready;

  always @(posedge clk) begin
    if (!rst_n) begin
      count <= {COUNT_W{1'b0}};
    end else begin
      count <= count + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, transfer};
    end
  end

  // stream beat
  genvar lane;
  generate
    for (lane = 0; lane < WRC_LANES; lane = lane + 1) begin : g_lane
      wire [WRC_LLR_W-1:0] llr = head_entry[ENTRY_LLR_LSB+lane*WRC_LLR_W+:WRC_LLR_W];
      assign m_axis_llr_tdata[lane*8+:8] = {{(8 - WRC_LLR_W) {llr[WRC_LLR_W-1]}}, llr};
    end
  endgenerate

  // no transfer while in reset
  assign m_axis_llr_tvalid = head_valid & rst_n;
  assign m_axis_llr_tkeep = head_entry[ENTRY_KEEP_LSB+:WRC_TKEEP_W];
  assign m_axis_llr_tlast = head_entry[ENTRY_LAST];
  assign m_axis_llr_tuser[WRC_TUSER_TAG_LSB+:WRC_TAG_W] = head_entry[ENTRY_TAG_LSB+:WRC_TAG_W];
  assign m_axis_llr_tuser[WRC_TUSER_ERASE_LSB+:4] = head_entry[ENTRY_ERASE_LSB+:4];
  assign m_axis_llr_tuser[WRC_TUSER_ABORT] = head_entry[ENTRY_ABORT];
  assign m_axis_llr_tuser[WRC_TUSER_OVERFLOW] = head_entry[ENTRY_OVERFLOW];
  assign m_axis_llr_tuser[WRC_TUSER_LENERR] = 1'b0;
  assign m_axis_llr_tuser[WRC_TUSER_W-1] = 1'b0;

  assign evt_llr_overflow = overflow_event_reg;
  assign evt_llr_overflow_take = overflow_take_reg;
  assign evt_llr_drop = drop_event_reg;
  assign evt_llr_drop_tag = drop_tag_reg;

endmodule
