module wrc_reassembler_checker #(
    parameter int ENGINES       = 4,
    parameter int ORDER_DEPTH   = 8,
    parameter int ORDER_COUNT_W = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [      ENGINES-1:0] s_pair_valid,
    input logic [      ENGINES-1:0] s_pair_context,
    input logic [   ENGINES*12-1:0] s_pair_llr,
    input logic [    2*ENGINES-1:0] s_pair_dec,
    input logic [    2*ENGINES-1:0] s_pair_erase,
    input logic [      ENGINES-1:0] s_pair_codeword_end,
    input logic [      ENGINES-1:0] s_pair_abort,
    input logic [              1:0] s_order_engine,
    input logic                     s_replay_order_valid,
    input logic [              1:0] s_replay_order_engine,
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
    input logic [             23:0] m_line_llr,
    input logic [              3:0] m_line_erase,
    input logic                     m_line_abort,
    input logic [              3:0] m_dec_bits,
    input logic [              3:0] m_replay_keep,
    input logic [              3:0] m_replay_erase,
    input logic                     m_replay_abort,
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

  // reference stitching: the emitted lanes of every engine and context, taken in window order
  typedef struct packed {
    logic [5:0] llr;
    logic       dec;
    logic       erase;
    logic       window_end;
    logic       codeword_end;
    logic       aborted;
  } lane_t;

  lane_t lanes[2][ENGINES][$];
  logic [1:0] order[2][$];
  logic  line_ok;
  logic  replay_ok;

  function automatic logic take_beat(input logic ctx, input logic [23:0] llr, input logic [3:0] erase,
                                     input logic [3:0] dec, input logic check_dec,
                                     input logic [3:0] keep, input logic last, input logic abort);
    logic [1:0] engine;
    int taken;
    lane_t lane;
    logic ok;
    ok = 1'b1;
    taken = 0;
    lane = '0;
    if (order[ctx].size() == 0) return 1'b0;
    engine = order[ctx][0];
    for (int k = 0; k < 4; k++) begin
      if (lanes[ctx][engine].size() == 0) break;
      lane = lanes[ctx][engine].pop_front();
      taken++;
      if (!keep[k] || llr[6*k+:6] != lane.llr || erase[k] != lane.erase) ok = 1'b0;
      if (check_dec && dec[k] != lane.dec) ok = 1'b0;
      if (lane.window_end) break;
    end
    if (taken != $countones(keep)) ok = 1'b0;
    if (lane.window_end) begin
      void'(order[ctx].pop_front());
      if (last != lane.codeword_end || abort != (lane.codeword_end && lane.aborted)) ok = 1'b0;
    end else if (last) begin
      ok = 1'b0;
    end
    return ok;
  endfunction

  always_ff @(posedge clk) begin
    line_ok   <= 1'b1;
    replay_ok <= 1'b1;
    if (!rst_n) begin
      for (int ctx = 0; ctx < 2; ctx++) begin
        order[ctx].delete();
        for (int engine = 0; engine < ENGINES; engine++) lanes[ctx][engine].delete();
      end
    end else begin
      if (s_order_valid) order[s_order_context].push_back(s_order_engine);
      if (s_replay_order_valid) order[1].push_back(s_replay_order_engine);
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (s_pair_valid[engine]) begin
          for (int k = 0; k < 2; k++) begin
            if (s_pair_emit[2*engine+k]) begin
              lanes[s_pair_context[engine]][engine].push_back('{
                  llr: s_pair_llr[12*engine+6*k+:6],
                  dec: s_pair_dec[2*engine+k],
                  erase: s_pair_erase[2*engine+k],
                  window_end: s_pair_window_end[engine] &&
                      (k == 1 || !s_pair_emit[2*engine+1]),
                  codeword_end: s_pair_codeword_end[engine],
                  aborted: s_pair_abort[engine]});
            end
          end
        end
      end
      if (m_line_valid) begin
        line_ok <= take_beat(1'b0, m_line_llr, m_line_erase, m_dec_bits, 1'b1, m_line_keep, m_line_last,
                             m_line_abort);
      end
      if (m_replay_valid && m_replay_ready) begin
        replay_ok <= take_beat(1'b1, m_replay_llr, m_replay_erase, 4'd0, 1'b0, m_replay_keep,
                               m_replay_last, m_replay_abort);
      end
    end
  end

  // every emitted bit leaves once, in window order, also proved in the reassembler formal wrapper
  a_line_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) line_ok)
  else $error("wrc_reassembler: line beat differs from the engines' bits in window order");

  a_replay_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) replay_ok)
  else $error("wrc_reassembler: replay beat differs from the engines' bits in window order");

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
    .s_pair_context    (s_pair_context),
    .s_pair_llr        (s_pair_llr),
    .s_pair_dec        (s_pair_dec),
    .s_pair_erase      (s_pair_erase),
    .s_pair_codeword_end(s_pair_codeword_end),
    .s_pair_abort      (s_pair_abort),
    .s_order_engine    (s_order_engine),
    .s_replay_order_valid(s_replay_order_valid),
    .s_replay_order_engine(s_replay_order_engine),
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
    .m_line_llr        (m_line_llr),
    .m_line_erase      (m_line_erase),
    .m_line_abort      (m_line_abort),
    .m_dec_bits        (m_dec_bits),
    .m_replay_keep     (m_replay_keep),
    .m_replay_erase    (m_replay_erase),
    .m_replay_abort    (m_replay_abort),
    .m_replay_valid    (m_replay_valid),
    .m_replay_ready    (m_replay_ready),
    .m_replay_llr      (m_replay_llr),
    .m_replay_last     (m_replay_last)
);
