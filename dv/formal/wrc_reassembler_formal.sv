module wrc_reassembler_formal (
    input logic       clk,
    input logic [1:0] new_valid,
    input logic [1:0] new_engine,
    input logic [5:0] new_length,
    input logic [1:0] new_end,
    input logic [1:0] new_abort,
    input logic [1:0] pair_go,
    input logic [1:0] start_early,
    input logic       m_replay_ready
);

  localparam int ENGINES = 2;
  localparam int CONTEXTS = 2;
  localparam int QUEUE = 2;
  localparam int FINALS = 4;
  localparam int HOLD_MAX = 1;

  logic [1:0] boot = 2'd0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (boot != 2'd2) boot <= boot + 2'd1;
  end
  assign rst_n = (boot == 2'd2);

  // engine outputs
  logic [ENGINES-1:0] window_start;
  logic [ENGINES-1:0] pair_valid;
  logic [ENGINES-1:0] pair_context;
  logic [ENGINES*12-1:0] pair_llr;
  logic [ENGINES*2-1:0] pair_dec;
  logic [ENGINES*2-1:0] pair_erase;
  logic [ENGINES*2-1:0] pair_emit;
  logic [ENGINES-1:0] pair_window_end;
  logic [ENGINES-1:0] pair_codeword_end;
  logic [ENGINES-1:0] pair_abort;

  logic [1:0] drain_valid;
  logic [1:0] drain_engine;

  logic        m_line_valid;
  logic [23:0] m_line_llr;
  logic [ 3:0] m_line_erase;
  logic [ 3:0] m_line_keep;
  logic        m_line_first;
  logic        m_line_last;
  logic        m_line_abort;
  logic [ 7:0] m_line_tag;
  logic        m_dec_valid;
  logic [ 3:0] m_dec_bits;
  logic        m_replay_valid;
  logic [23:0] m_replay_llr;
  logic [ 3:0] m_replay_erase;
  logic [ 3:0] m_replay_keep;
  logic        m_replay_last;
  logic        m_replay_abort;
  logic [ 7:0] m_replay_tag;

  // window generator, one codeword stream per context
  logic [5:0] gen_pos[CONTEXTS];
  logic       gen_first[CONTEXTS];
  logic [7:0] gen_tag[CONTEXTS];
  logic [1:0] held[ENGINES][CONTEXTS];

  wire line_new = new_valid[0];
  wire replay_new = new_valid[1];

  wrc_reassembler #(
      .ENGINES     (ENGINES),
      .ENGINE_W    (1),
      .BUFFER_DEPTH(2),
      .ORDER_DEPTH (2)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_window_start       (window_start),
      .s_pair_valid         (pair_valid),
      .s_pair_context       (pair_context),
      .s_pair_llr           (pair_llr),
      .s_pair_dec           (pair_dec),
      .s_pair_erase         (pair_erase),
      .s_pair_emit          (pair_emit),
      .s_pair_window_end    (pair_window_end),
      .s_pair_codeword_end  (pair_codeword_end),
      .s_pair_abort         (pair_abort),
      .s_order_valid        (line_new),
      .s_order_context      (1'b0),
      .s_order_engine       (new_engine[0]),
      .s_order_first        (gen_first[0]),
      .s_order_tag          (gen_tag[0]),
      .s_order_take         (6'd0),
      .s_replay_order_valid (replay_new),
      .s_replay_order_engine(new_engine[1]),
      .s_replay_order_first (gen_first[1]),
      .s_replay_order_tag   (gen_tag[1]),
      .drain_valid          (drain_valid),
      .drain_engine         (drain_engine),
      .m_line_valid         (m_line_valid),
      .m_line_llr           (m_line_llr),
      .m_line_erase         (m_line_erase),
      .m_line_keep          (m_line_keep),
      .m_line_first         (m_line_first),
      .m_line_last          (m_line_last),
      .m_line_abort         (m_line_abort),
      .m_line_tag           (m_line_tag),
      .m_line_take          (),
      .m_dec_valid          (m_dec_valid),
      .m_dec_bits           (m_dec_bits),
      .m_dec_keep           (),
      .m_dec_first          (),
      .m_dec_last           (),
      .m_dec_tag            (),
      .m_replay_valid       (m_replay_valid),
      .m_replay_ready       (m_replay_ready),
      .m_replay_llr         (m_replay_llr),
      .m_replay_erase       (m_replay_erase),
      .m_replay_keep        (m_replay_keep),
      .m_replay_last        (m_replay_last),
      .m_replay_abort       (m_replay_abort),
      .m_replay_tag         (m_replay_tag)
  );

  // windows waiting in each engine, oldest first: context, first bit, length, codeword end, abort
  logic       queue_context[ENGINES][QUEUE];
  logic [5:0] queue_start  [ENGINES][QUEUE];
  logic [3:0] queue_length [ENGINES][QUEUE];
  logic       queue_end    [ENGINES][QUEUE];
  logic       queue_abort  [ENGINES][QUEUE];
  logic [2:0] queue_count  [ENGINES];
  logic [1:0] sent         [ENGINES];

  // a window is eight bits, the last of a codeword one to eight
  logic [3:0] length[CONTEXTS];
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      length[c] = new_end[c] ? 4'(new_length[3*c+:3]) + 4'd1 : 4'd8;
    end
  end

  // placement rules of the bank: reserved space, distinct engines, no input in reset
  always_comb begin
    if (!rst_n) assume (new_valid == 2'b00);
    if (new_valid == 2'b11) assume (new_engine[0] != new_engine[1]);
    for (int c = 0; c < CONTEXTS; c++) begin
      if (new_valid[c]) begin
        assume (held[new_engine[c]][c] < 2'(HOLD_MAX));
        assume (queue_count[new_engine[c]] < 3'(QUEUE));
      end
    end
  end

  // engine pair streams
  logic [5:0] bit0[ENGINES];
  logic [3:0] left[ENGINES];
  logic       busy[ENGINES];
  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      busy[e] = (queue_count[e] != 3'd0);
      bit0[e] = queue_start[e][0] + 6'(2 * sent[e]);
      left[e] = queue_length[e][0] - 4'(2 * sent[e]);
      pair_valid[e] = rst_n && busy[e] && pair_go[e];
      window_start[e] = rst_n && (sent[e] == 2'd0) && (pair_valid[e] || start_early[e]);
      pair_context[e] = queue_context[e][0];
      pair_emit[2*e+:2] = (left[e] >= 4'd2) ? 2'b11 : 2'b01;
      pair_window_end[e] = (left[e] <= 4'd2);
      pair_codeword_end[e] = queue_end[e][0];
      pair_abort[e] = queue_abort[e][0];
      pair_llr[12*e+:12] = {bit0[e] + 6'd1, bit0[e]};
      pair_erase[2*e+:2] = {2{queue_context[e][0]}};
      // decision bit marks the last bit of a codeword
      pair_dec[2*e] = queue_end[e][0] && (left[e] == 4'd1);
      pair_dec[2*e+1] = queue_end[e][0] && (left[e] == 4'd2);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        gen_pos[c] <= '0;
        gen_first[c] <= 1'b1;
        gen_tag[c] <= '0;
      end
      for (int e = 0; e < ENGINES; e++) begin
        queue_count[e] <= '0;
        sent[e] <= '0;
        for (int c = 0; c < CONTEXTS; c++) held[e][c] <= '0;
      end
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (new_valid[c]) begin
          gen_pos[c] <= new_end[c] ? 6'd0 : gen_pos[c] + 6'd8;
          gen_first[c] <= new_end[c];
          gen_tag[c] <= gen_tag[c] + 8'(new_end[c]);
        end
      end

      for (int e = 0; e < ENGINES; e++) begin
        logic pop;
        logic [2:0] count;
        pop = pair_valid[e] && pair_window_end[e];
        count = queue_count[e];
        if (pair_valid[e]) sent[e] <= pop ? 2'd0 : sent[e] + 2'd1;
        if (pop) begin
          for (int i = 0; i < QUEUE - 1; i++) begin
            queue_context[e][i] <= queue_context[e][i+1];
            queue_start[e][i] <= queue_start[e][i+1];
            queue_length[e][i] <= queue_length[e][i+1];
            queue_end[e][i] <= queue_end[e][i+1];
            queue_abort[e][i] <= queue_abort[e][i+1];
          end
          count = count - 3'd1;
        end
        for (int c = 0; c < CONTEXTS; c++) begin
          if (new_valid[c] && new_engine[c] == 1'(e)) begin
            queue_context[e][count] <= 1'(c);
            queue_start[e][count] <= gen_pos[c];
            queue_length[e][count] <= length[c];
            queue_end[e][count] <= new_end[c];
            queue_abort[e][count] <= new_end[c] && new_abort[c];
            count = count + 3'd1;
          end
        end
        for (int c = 0; c < CONTEXTS; c++) begin
          logic up;
          logic down;
          up = new_valid[c] && new_engine[c] == 1'(e);
          down = drain_valid[c] && drain_engine[c] == 1'(e);
          held[e][c] <= held[e][c] + 2'(up) - 2'(down);
        end
        queue_count[e] <= count;
      end
    end
  end

  // last bit and abort flag of each codeword in flight
  logic [5:0] final_bit  [CONTEXTS][FINALS];
  logic       final_abort[CONTEXTS][FINALS];
  logic [2:0] final_count[CONTEXTS];

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (new_valid[c] && !new_end[c]) assume (gen_pos[c] != 6'd16);
    end
  end

  // bit positions leaving each stream
  logic [5:0] out_pos[CONTEXTS];
  logic [7:0] out_tag[CONTEXTS];
  logic       out_abort[CONTEXTS];

  wire line_take = m_line_valid;
  wire replay_take = m_replay_valid && m_replay_ready;
  wire [CONTEXTS-1:0] take = {replay_take, line_take};
  wire [CONTEXTS-1:0] closes = {m_replay_last, m_line_last};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) final_count[c] <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        logic [2:0] count;
        count = final_count[c];
        if (take[c] && closes[c]) begin
          for (int i = 0; i < FINALS - 1; i++) begin
            final_bit[c][i] <= final_bit[c][i+1];
            final_abort[c][i] <= final_abort[c][i+1];
          end
          count = count - 3'd1;
        end
        if (new_valid[c] && new_end[c]) begin
          final_bit[c][count] <= gen_pos[c] + 6'(length[c]) - 6'd1;
          final_abort[c][count] <= new_abort[c];
          count = count + 3'd1;
        end
        final_count[c] <= count;
      end
    end
  end

  function automatic logic beat_ok(input logic [23:0] llr, input logic [3:0] erase,
                                   input logic [3:0] keep, input logic last, input logic [5:0] position,
                                   input logic stream, input logic known,
                                   input logic [5:0] last_bit);
    logic ok;
    logic [6:0] top;
    ok = keep inside {4'h1, 4'h3, 4'h7, 4'hf};
    if (!last && keep != 4'hf) ok = 1'b0;
    for (int lane = 0; lane < 4; lane++) begin
      if (keep[lane]) begin
        if (llr[6*lane+:6] != position + 6'(lane)) ok = 1'b0;
        if (erase[lane] != stream) ok = 1'b0;
      end
    end
    top = 7'(position) + 7'(keep[1]) + 7'(keep[2]) + 7'(keep[3]);
    if (last ? (!known || top != 7'(last_bit)) : (known && top >= 7'(last_bit))) ok = 1'b0;
    return ok;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        out_pos[c] <= '0;
        out_tag[c] <= '0;
      end
    end else begin
      if (line_take) begin
        out_pos[0] <= m_line_last ? 6'd0 : out_pos[0] + 6'd4;
        out_tag[0] <= out_tag[0] + 8'(m_line_last);
      end
      if (replay_take) begin
        out_pos[1] <= m_replay_last ? 6'd0 : out_pos[1] + 6'd4;
        out_tag[1] <= out_tag[1] + 8'(m_replay_last);
      end
    end
  end

  // a stalled replay beat holds
  logic        replay_stalled;
  logic [41:0] replay_beat;
  always_ff @(posedge clk) begin
    replay_stalled <= rst_n && m_replay_valid && !m_replay_ready;
    replay_beat <= {m_replay_llr, m_replay_erase, m_replay_keep, m_replay_last, m_replay_abort, m_replay_tag};
  end

  wire [3:0] line_final = {m_line_keep[3], m_line_keep[2] & ~m_line_keep[3],
                           m_line_keep[1] & ~m_line_keep[2], m_line_keep[0] & ~m_line_keep[1]};

  always_comb begin
    if (rst_n) begin
      a_line_order : assert (!line_take || beat_ok(m_line_llr, m_line_erase, m_line_keep, m_line_last,
                                                   out_pos[0], 1'b0, final_count[0] != 3'd0,
                                                   final_bit[0][0]));
            a_line_first : assert (!line_take || m_line_first == (out_pos[0] == 6'd0));
      a_line_tag : assert (!line_take || m_line_tag == out_tag[0]);
      a_line_abort : assert (!line_take || m_line_abort == (m_line_last && final_abort[0][0]));
      a_line_decisions : assert (!line_take || m_dec_valid && (m_dec_bits & m_line_keep) ==
                                 (m_line_last ? line_final : 4'h0));
      a_replay_order : assert (!replay_take || beat_ok(m_replay_llr, m_replay_erase, m_replay_keep,
                                                       m_replay_last, out_pos[1], 1'b1,
                                                       final_count[1] != 3'd0, final_bit[1][0]));
            a_replay_tag : assert (!replay_take || m_replay_tag == out_tag[1]);
      a_replay_abort : assert (!replay_take || m_replay_abort == (m_replay_last && final_abort[1][0]));
      a_replay_holds : assert (!replay_stalled || m_replay_valid && replay_beat ==
                               {m_replay_llr, m_replay_erase, m_replay_keep, m_replay_last,
                                m_replay_abort, m_replay_tag});
    end
  end

endmodule
