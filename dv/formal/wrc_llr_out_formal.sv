module wrc_llr_out_formal (
    input logic        clk,
    input logic        s_beat_valid,
    input logic [23:0] s_beat_llr,
    input logic [ 3:0] s_beat_erase,
    input logic [ 3:0] s_beat_keep,
    input logic        s_beat_first,
    input logic        s_beat_last,
    input logic        s_beat_abort,
    input logic [ 7:0] s_beat_tag,
    input logic [ 5:0] s_beat_take,
    input logic        m_axis_llr_tready,
    input logic        track_pick
);

  localparam int DEPTH = 4;
  localparam int COUNT_W = 3;
  localparam int BEAT_W = 32 + 4 + 1 + 16;

  logic [1:0] boot = 2'd0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (boot != 2'd2) boot <= boot + 2'd1;
  end
  assign rst_n = (boot == 2'd2);

  logic        tvalid;
  logic [31:0] tdata;
  logic [ 3:0] tkeep;
  logic        tlast;
  logic [15:0] tuser;
  logic        overflow_event;
  logic        drop_event;
  logic [ 5:0] overflow_take;
  logic [ 7:0] drop_tag;

  wrc_llr_out #(
      .FIFO_DEPTH(DEPTH)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_beat_valid        (s_beat_valid),
      .s_beat_llr          (s_beat_llr),
      .s_beat_erase        (s_beat_erase),
      .s_beat_keep         (s_beat_keep),
      .s_beat_first        (s_beat_first),
      .s_beat_last         (s_beat_last),
      .s_beat_abort        (s_beat_abort),
      .s_beat_tag          (s_beat_tag),
      .s_beat_take         (s_beat_take),
      .m_axis_llr_tvalid   (tvalid),
      .m_axis_llr_tready   (m_axis_llr_tready),
      .m_axis_llr_tdata    (tdata),
      .m_axis_llr_tkeep    (tkeep),
      .m_axis_llr_tlast    (tlast),
      .m_axis_llr_tuser    (tuser),
      .evt_llr_overflow    (overflow_event),
      .evt_llr_overflow_take(overflow_take),
      .evt_llr_drop        (drop_event),
      .evt_llr_drop_tag    (drop_tag)
  );

  wire push = dut.push;
  wire transfer = tvalid && m_axis_llr_tready;

  // beats written and not yet sent
  logic [COUNT_W-1:0] inflight;
  always_ff @(posedge clk) begin
    if (!rst_n) inflight <= '0;
    else inflight <= inflight + COUNT_W'(push) - COUNT_W'(transfer);
  end

  // codeword bookkeeping at the input: admitted, lost a beat
  logic open;
  logic lost;
  logic input_open;
  logic event_due;
  logic drop_due;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      lost <= 1'b0;
      input_open <= 1'b0;
      event_due <= 1'b0;
      drop_due <= 1'b0;
    end else begin
      event_due <= 1'b0;
      drop_due <= 1'b0;
      if (s_beat_valid) begin
        input_open <= !s_beat_last;
        if (s_beat_first) begin
          open <= push && !s_beat_last;
          lost <= 1'b0;
          event_due <= !push;
          drop_due <= !push;
        end else if (open) begin
          if (s_beat_last) open <= 1'b0;
          if (!push) begin
            lost <= 1'b1;
            event_due <= !lost;
          end
        end
      end
    end
  end

  // input stream, one codeword after another: packed keep on the closing beat, no input during reset
  always_comb begin
    assume (!s_beat_valid || !s_beat_last || s_beat_keep inside {4'h1, 4'h3, 4'h7, 4'hf});
    if (!rst_n) assume (!s_beat_valid);
    assume (!s_beat_valid || s_beat_first == !input_open);
  end

  // expected output beat of the written input beat
  logic [BEAT_W-1:0] expected;
  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      expected[8*lane+:8] = {{2{s_beat_llr[6*lane+5]}}, s_beat_llr[6*lane+:6]};
    end
    expected[32+:4] = s_beat_last ? s_beat_keep : 4'hf;
    expected[36] = s_beat_last;
    expected[37+:8] = s_beat_tag;
    expected[45+:4] = s_beat_erase;
    expected[49] = s_beat_last && s_beat_abort;
    expected[50] = s_beat_last && !s_beat_first && lost;
    expected[51+:2] = 2'b00;
  end

  wire [BEAT_W-1:0] seen = {tuser, tlast, tkeep, tdata};

  // one written beat, picked freely, must leave after exactly the beats ahead of it
  logic               tracking;
  logic               tracked_out;
  logic [COUNT_W-1:0] ahead;
  logic [ BEAT_W-1:0] tracked;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      tracked_out <= 1'b0;
      ahead <= '0;
      tracked <= '0;
    end else if (tracking) begin
      if (transfer) begin
        ahead <= ahead - COUNT_W'(1);
        if (ahead == '0) begin
          tracking <= 1'b0;
          tracked_out <= 1'b1;
        end
      end
    end else if (push && track_pick && !tracked_out) begin
      tracking <= 1'b1;
      ahead <= inflight - COUNT_W'(transfer);
      tracked <= expected;
    end
  end

  // transfers with the sink ready and a beat written
  logic [1:0] waited;
  always_ff @(posedge clk) begin
    if (!rst_n || transfer || !m_axis_llr_tready || inflight == '0) waited <= '0;
    else if (waited != 2'd3) waited <= waited + 2'd1;
  end

  always_comb begin
    if (rst_n) begin
      a_no_extra_beat : assert (!tvalid || inflight != '0);
      a_inflight_range : assert (inflight <= COUNT_W'(DEPTH));
      a_tracked_beat : assert (!(tracking && transfer && ahead == '0) || seen == tracked);
      a_tracked_ahead : assert (!tracking || ahead < inflight);
      a_beat_moves : assert (waited < 2'd3);
      a_overflow_flagged : assert (overflow_event == event_due);
      a_drop_flagged : assert (drop_event == drop_due);
      a_close_written : assert (!(s_beat_valid && open && !s_beat_first && s_beat_last) || push);
      a_data_room : assert (!(s_beat_valid && !s_beat_last && !push && (s_beat_first || open)) ||
                            lost || inflight >= COUNT_W'(DEPTH - 1));
      a_first_room : assert (!(s_beat_valid && s_beat_first && s_beat_last && !push) ||
                             inflight == COUNT_W'(DEPTH));
    end
  end

endmodule
