module wrc_llr_out_replay_formal (
    input logic        clk,
    input logic        s_beat_valid,
    input logic [23:0] s_beat_llr,
    input logic [ 3:0] s_beat_erase,
    input logic [ 3:0] s_beat_keep,
    input logic        s_beat_last,
    input logic        s_beat_length_error,
    input logic [ 7:0] s_beat_tag,
    input logic        m_axis_rllr_tready,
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

  logic        s_beat_ready;
  logic        tvalid;
  logic [31:0] tdata;
  logic [ 3:0] tkeep;
  logic        tlast;
  logic [15:0] tuser;
  logic        replay_done;

  wrc_llr_out_replay #(
      .DEPTH(DEPTH)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_beat_valid       (s_beat_valid),
      .s_beat_ready       (s_beat_ready),
      .s_beat_llr         (s_beat_llr),
      .s_beat_erase       (s_beat_erase),
      .s_beat_keep        (s_beat_keep),
      .s_beat_last        (s_beat_last),
      .s_beat_length_error(s_beat_length_error),
      .s_beat_tag         (s_beat_tag),
      .m_axis_rllr_tvalid (tvalid),
      .m_axis_rllr_tready (m_axis_rllr_tready),
      .m_axis_rllr_tdata  (tdata),
      .m_axis_rllr_tkeep  (tkeep),
      .m_axis_rllr_tlast  (tlast),
      .m_axis_rllr_tuser  (tuser),
      .evt_replay_done    (replay_done)
  );

  // the reassembler holds a stalled beat
  logic        held;
  logic [43:0] held_beat;
  always_ff @(posedge clk) begin
    held <= rst_n && s_beat_valid && !s_beat_ready;
    held_beat <= {s_beat_llr, s_beat_erase, s_beat_keep, s_beat_last, s_beat_length_error, s_beat_tag};
  end

  always_comb begin
    if (!rst_n) assume (!s_beat_valid);
    if (held) begin
      assume (s_beat_valid);
      assume ({s_beat_llr, s_beat_erase, s_beat_keep, s_beat_last, s_beat_length_error, s_beat_tag} ==
              held_beat);
    end
  end

  wire push = s_beat_valid && s_beat_ready;
  wire transfer = tvalid && m_axis_rllr_tready;

  logic [COUNT_W-1:0] inflight;
  always_ff @(posedge clk) begin
    if (!rst_n) inflight <= '0;
    else inflight <= inflight + COUNT_W'(push) - COUNT_W'(transfer);
  end

  logic [BEAT_W-1:0] expected;
  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      expected[8*lane+:8] = {{2{s_beat_llr[6*lane+5]}}, s_beat_llr[6*lane+:6]};
    end
    expected[32+:4] = s_beat_keep;
    expected[36] = s_beat_last;
    expected[37+:8] = s_beat_tag;
    expected[45+:4] = s_beat_erase;
    expected[49] = 1'b0;
    expected[50] = 1'b0;
    expected[51] = s_beat_last && s_beat_length_error;
    expected[52] = 1'b0;
  end

  wire [BEAT_W-1:0] seen = {tuser, tlast, tkeep, tdata};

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

  always_comb begin
    if (rst_n) begin
      a_no_extra_beat : assert (tvalid == (inflight != '0));
      a_inflight_range : assert (inflight <= COUNT_W'(DEPTH));
      a_ready_with_room : assert (s_beat_ready == (inflight < COUNT_W'(DEPTH)));
      a_tracked_beat : assert (!(tracking && transfer && ahead == '0) || seen == tracked);
      a_tracked_ahead : assert (!tracking || ahead < inflight);
      a_done_on_last : assert (replay_done == (transfer && tlast));
    end
  end

endmodule
