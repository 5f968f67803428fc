module wrc_reassembler_checker #(
    parameter int ENGINES       = 4,
    parameter int ORDER_DEPTH   = 8,
    parameter int ORDER_COUNT_W = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [      ENGINES-1:0] s_pair_valid,
    input logic [      ENGINES-1:0] s_pair_window_end,
    input logic [    2*ENGINES-1:0] s_pair_emit,
    input logic [ORDER_COUNT_W-1:0] line_order_count,
    input logic [ORDER_COUNT_W-1:0] replay_order_count,
    input logic                     s_order_valid,
    input logic                     s_order_context,
    input logic                     m_line_valid,
    input logic [              3:0] m_line_keep,
    input logic                     m_line_first,
    input logic                     m_line_last,
    input logic [              7:0] m_line_tag,
    input logic                     m_replay_valid,
    input logic                     m_replay_ready,
    input logic [             23:0] m_replay_llr,
    input logic                     m_replay_last
);

  localparam logic [ORDER_COUNT_W-1:0] OrderFull = ORDER_COUNT_W'(unsigned'(ORDER_DEPTH));

  wire        line_order_full = (line_order_count == OrderFull);
  wire        replay_order_full = (replay_order_count == OrderFull);

  logic       line_open;
  logic [7:0] line_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_open <= 1'b0;
      line_tag  <= '0;
    end else if (m_line_valid) begin
      line_open <= !m_line_last;
      line_tag  <= m_line_tag;
    end
  end

  // window order queues
  a_line_order_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_order_valid && !s_order_context |-> !line_order_full)
  else $error("wrc_reassembler: line order queue overflow");

  a_replay_order_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_order_valid && s_order_context |-> !replay_order_full)
  else $error("wrc_reassembler: replay order queue overflow");

  // emitted bits of a pair are packed from lane 0
  generate
    for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
      a_emit_packed :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_pair_valid[engine] |-> s_pair_emit[2*engine+:2] inside {2'b01, 2'b11})
      else $error("wrc_reassembler: engine %0d emits bit k+1 without bit k", engine);

      a_partial_ends :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_pair_valid[engine] && s_pair_emit[2*engine+:2] == 2'b01 |-> s_pair_window_end[engine])
      else $error("wrc_reassembler: engine %0d half pair inside a window", engine);
    end
  endgenerate

  // every codeword is one run of beats from bit 0
  a_line_first :
  assert property (@(posedge clk) disable iff (!rst_n) m_line_valid |-> m_line_first == !line_open)
  else
    $error(
        "wrc_reassembler: line beat first flag %0b with a packet open %0b", m_line_first, line_open
    );

  a_line_tag :
  assert property (@(posedge clk) disable iff (!rst_n) m_line_valid && line_open |->
      m_line_tag == line_tag)
  else $error("wrc_reassembler: tag changed inside a codeword");

  a_line_keep :
  assert property (@(posedge clk) disable iff (!rst_n) m_line_valid |->
      m_line_keep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111})
  else $error("wrc_reassembler: keep %b not packed from lane 0", m_line_keep);

  a_replay_holds :
  assert property (@(posedge clk) disable iff (!rst_n) m_replay_valid && !m_replay_ready |=>
      m_replay_valid && $stable(
      m_replay_llr
  ) && $stable(
      m_replay_last
  ))
  else $error("wrc_reassembler: replay beat changed while stalled");

endmodule

bind wrc_reassembler wrc_reassembler_checker #(
    .ENGINES      (ENGINES),
    .ORDER_DEPTH  (ORDER_DEPTH),
    .ORDER_COUNT_W(ORDER_COUNT_W)
) u_wrc_reassembler_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_pair_valid      (s_pair_valid),
    .s_pair_window_end (s_pair_window_end),
    .s_pair_emit       (s_pair_emit),
    .line_order_count  (g_context[0].order_count_reg),
    .replay_order_count(g_context[1].order_count_reg),
    .s_order_valid     (s_order_valid),
    .s_order_context   (s_order_context),
    .m_line_valid      (m_line_valid),
    .m_line_keep       (m_line_keep),
    .m_line_first      (m_line_first),
    .m_line_last       (m_line_last),
    .m_line_tag        (m_line_tag),
    .m_replay_valid    (m_replay_valid),
    .m_replay_ready    (m_replay_ready),
    .m_replay_llr      (m_replay_llr),
    .m_replay_last     (m_replay_last)
);
