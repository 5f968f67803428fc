module wrc_llr_out_replay #(
    parameter DEPTH = 16
) (
    input wire clk,
    input wire rst_n,

    // replay beats from the reassembler
    input  wire        s_beat_valid,
    output wire        s_beat_ready,
    input  wire [23:0] s_beat_llr,
    input  wire [ 3:0] s_beat_erase,
    input  wire [ 3:0] s_beat_keep,
    input  wire        s_beat_last,
    input  wire        s_beat_length_error,
    input  wire [ 7:0] s_beat_tag,

    // replay llr stream
    output wire        m_axis_rllr_tvalid,
    input  wire        m_axis_rllr_tready,
    output wire [31:0] m_axis_rllr_tdata,
    output wire [ 3:0] m_axis_rllr_tkeep,
    output wire        m_axis_rllr_tlast,
    output wire [15:0] m_axis_rllr_tuser,

    output wire evt_replay_done
);

  `include "wrc_defs.vh"

  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);

  // entry fields
  localparam ENTRY_LLR_LSB = 0;
  localparam ENTRY_ERASE_LSB = ENTRY_LLR_LSB + WRC_LANES * WRC_LLR_W;
  localparam ENTRY_KEEP_LSB = ENTRY_ERASE_LSB + WRC_LANES;
  localparam ENTRY_LAST = ENTRY_KEEP_LSB + WRC_LANES;
  localparam ENTRY_LENERR = ENTRY_LAST + 1;
  localparam ENTRY_TAG_LSB = ENTRY_LENERR + 1;
  localparam ENTRY_W = ENTRY_TAG_LSB + WRC_TAG_W;

  reg [ENTRY_W-1:0] mem[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;

  wire push = s_beat_valid & s_beat_ready;
  wire pop = m_axis_rllr_tvalid & m_axis_rllr_tready;

  assign s_beat_ready = (count_reg < DEPTH[COUNT_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_reg] <= {s_beat_tag, s_beat_length_error & s_beat_last, s_beat_last, s_beat_keep,
                          s_beat_erase, s_beat_llr};
    end
  end

  // head of the fifo drives the port
  wire [ENTRY_W-1:0] head = mem[rd_ptr_reg];

  genvar lane;
  generate
    for (lane = 0; lane < WRC_LANES; lane = lane + 1) begin : g_lane
      wire [WRC_LLR_W-1:0] llr = head[ENTRY_LLR_LSB+lane*WRC_LLR_W+:WRC_LLR_W];
      assign m_axis_rllr_tdata[lane*8+:8] = {{(8 - WRC_LLR_W) {llr[WRC_LLR_W-1]}}, llr};
    end
  endgenerate

  assign m_axis_rllr_tvalid = (count_reg != {COUNT_W{1'b0}}) & rst_n;
  assign m_axis_rllr_tkeep = head[ENTRY_KEEP_LSB+:WRC_LANES];
  assign m_axis_rllr_tlast = head[ENTRY_LAST];
  assign m_axis_rllr_tuser[WRC_TUSER_TAG_LSB+:WRC_TAG_W] = head[ENTRY_TAG_LSB+:WRC_TAG_W];
  assign m_axis_rllr_tuser[WRC_TUSER_ERASE_LSB+:WRC_LANES] = head[ENTRY_ERASE_LSB+:WRC_LANES];
  assign m_axis_rllr_tuser[WRC_TUSER_ABORT] = 1'b0;
  assign m_axis_rllr_tuser[WRC_TUSER_OVERFLOW] = 1'b0;
  assign m_axis_rllr_tuser[WRC_TUSER_LENERR] = head[ENTRY_LENERR];
  assign m_axis_rllr_tuser[WRC_TUSER_W-1] = 1'b0;

  assign evt_replay_done = pop & m_axis_rllr_tlast;

endmodule
