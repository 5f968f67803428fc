module tb_llr_out;

  localparam int Seed = 5;
  localparam int Depth = 1024;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        s_valid = 1'b0;
  logic [23:0] s_llr = '0;
  logic [ 3:0] s_erase = '0;
  logic [ 3:0] s_keep = '0;
  logic        s_first = 1'b0;
  logic        s_last = 1'b0;
  logic        s_abort = 1'b0;
  logic [ 7:0] s_tag = '0;
  logic [ 5:0] s_take = '0;
  logic        tvalid;
  logic        tready = 1'b0;
  logic [31:0] tdata;
  logic [ 3:0] tkeep;
  logic        tlast;
  logic [15:0] tuser;
  logic        evt_overflow;
  logic [ 5:0] evt_overflow_take;
  logic        evt_drop;
  logic [ 7:0] evt_drop_tag;

  always #1 clk = ~clk;

  wrc_llr_out dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_beat_valid     (s_valid),
      .s_beat_llr       (s_llr),
      .s_beat_erase     (s_erase),
      .s_beat_keep      (s_keep),
      .s_beat_first     (s_first),
      .s_beat_last      (s_last),
      .s_beat_abort     (s_abort),
      .s_beat_tag       (s_tag),
      .s_beat_take      (s_take),
      .m_axis_llr_tvalid(tvalid),
      .m_axis_llr_tready(tready),
      .m_axis_llr_tdata (tdata),
      .m_axis_llr_tkeep (tkeep),
      .m_axis_llr_tlast (tlast),
      .m_axis_llr_tuser (tuser),
      .evt_llr_overflow (evt_overflow),
      .evt_llr_overflow_take(evt_overflow_take),
      .evt_llr_drop     (evt_drop),
      .evt_llr_drop_tag (evt_drop_tag)
  );

  typedef struct {
    logic [31:0] data;
    logic [3:0]  keep;
    logic        last;
    logic [15:0] user;
  } beat_t;

  beat_t expected[$];
  int    occupancy = 0;
  bit    truncating = 1'b0;
  bit    admitted = 1'b0;
  int    errors = 0;
  int    transfers = 0;
  int    expected_overflows = 0;
  int    seen_overflows = 0;
  int    expected_drops[$];
  int    expected_takes[$];
  int    seen_drops = 0;
  int    truncated = 0;
  int    stalled_cycles = 0;

  function automatic logic [31:0] extend(logic [23:0] llr);
    logic [31:0] data;
    for (int i = 0; i < 4; i++) data[8*i+:8] = {{2{llr[6*i+5]}}, llr[6*i+:6]};
    return data;
  endfunction

  // reference admission, from the occupancy at the start of the cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      occupancy  = 0;
      truncating = 1'b0;
      admitted   = 1'b0;
    end else begin
      if (s_valid) begin
        automatic bit accept = 1'b0;
        automatic bit overflow_flag = 1'b0;
        if (s_first) begin
          truncating = 1'b0;
          if (occupancy < (s_last ? Depth : Depth - 1)) begin
            accept   = 1'b1;
            admitted = !s_last;
          end else begin
            admitted = 1'b0;
            expected_overflows++;
            expected_takes.push_back(int'(s_take));
            expected_drops.push_back(int'(s_tag));
          end
        end else if (!admitted) begin
          accept = 1'b0;
        end else if (s_last) begin
          accept = 1'b1;
          overflow_flag = truncating;
          if (truncating) truncated++;
          truncating = 1'b0;
          admitted   = 1'b0;
        end else if (!truncating && occupancy < Depth - 1) begin
          accept = 1'b1;
        end else begin
          if (!truncating) begin
            expected_overflows++;
            expected_takes.push_back(int'(s_take));
          end
          truncating = 1'b1;
        end
        if (accept) begin
          automatic beat_t beat;
          beat.data = extend(s_llr);
          beat.keep = s_last ? s_keep : 4'hf;
          beat.last = s_last;
          beat.user = {2'b00, overflow_flag, s_last & s_abort, s_erase, s_tag};
          expected.push_back(beat);
        end
        occupancy += accept;
      end
      if (tvalid && tready) occupancy--;
    end
  end

  // beats on the port
  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      if (expected.size() == 0) begin
        $display("ERROR: transfer with no beat expected");
        errors++;
      end else begin
        automatic beat_t beat = expected[0];
        if (tdata != beat.data || tkeep != beat.keep || tlast != beat.last ||
            tuser != beat.user) begin
          $display("ERROR: beat %0d: data %h keep %h last %0b user %h, expected %h %h %0b %h",
                   transfers, tdata, tkeep, tlast, tuser, beat.data, beat.keep, beat.last,
                   beat.user);
          errors++;
        end
        void'(expected.pop_front());
      end
      transfers++;
    end
    if (rst_n && tvalid && !tready) stalled_cycles++;
    // the event names the take of the packet that lost beats
    if (rst_n && evt_overflow) begin
      seen_overflows++;
      if (expected_takes.size() == 0 || int'(evt_overflow_take) != expected_takes[0]) begin
        $display("ERROR: overflow event for take %0d, expected %0d", evt_overflow_take,
                 (expected_takes.size() == 0) ? -1 : expected_takes[0]);
        errors++;
      end
      if (expected_takes.size() != 0) void'(expected_takes.pop_front());
    end
    if (rst_n && evt_drop) begin
      seen_drops++;
      if (expected_drops.size() == 0 || int'(evt_drop_tag) != expected_drops[0]) begin
        $display("ERROR: drop event for tag %0d", evt_drop_tag);
        errors++;
      end else begin
        void'(expected_drops.pop_front());
      end
    end
  end

  // sink pattern
  int ready_percent = 100;
  always @(posedge clk) tready <= ($urandom_range(0, 99) < ready_percent);

  task automatic send_codeword(input int tag, input int beats, input int gap_percent);
    logic [5:0] take = 6'($urandom);
    for (int k = 0; k < beats; k++) begin
      while ($urandom_range(
          0, 99
      ) < gap_percent) begin
        s_valid <= 1'b0;
        @(posedge clk);
      end
      s_valid <= 1'b1;
      s_first <= (k == 0);
      s_last  <= (k == beats - 1);
      s_tag   <= 8'(tag);
      s_take  <= take;
      s_abort <= ($urandom_range(0, 3) == 0);
      s_erase <= ($urandom_range(0, 7) == 0) ? 4'($urandom_range(1, 15)) : 4'h0;
      s_keep  <= (k == beats - 1) ? 4'((1 << $urandom_range(1, 4)) - 1) : 4'hf;
      for (int i = 0; i < 4; i++) s_llr[6*i+:6] <= 6'($urandom_range(0, 62) - 31);
      @(posedge clk);
    end
  endtask

  task automatic drain();
    s_valid <= 1'b0;
    ready_percent = 100;
    while (expected.size() > 0 || tvalid) @(posedge clk);
  endtask

  initial begin
    void'($urandom(Seed));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // first beat in the first cycle after reset
    send_codeword(1, 1, 0);
    send_codeword(2, 40, 0);

    // backpressure without overflow
    ready_percent = 70;
    for (int n = 0; n < 30; n++) send_codeword(10 + n, $urandom_range(1, 60), 30);
    drain();

    $display("phase 1: %0d transfers", transfers);

    // sink slower than the input: codewords truncated with tlast and the flag
    ready_percent = 40;
    for (int n = 0; n < 12; n++) send_codeword(50 + n, $urandom_range(300, 700), 0);
    drain();

    $display("phase 2: %0d transfers", transfers);

    // sink stalled longer than a codeword: whole codewords dropped
    ready_percent = 0;
    for (int n = 0; n < 6; n++) send_codeword(80 + n, $urandom_range(200, 500), 0);
    send_codeword(90, 1, 0);
    s_valid <= 1'b0;
    repeat (50) @(posedge clk);
    send_codeword(91, 1, 0);
    s_valid <= 1'b0;
    repeat (50) @(posedge clk);
    drain();

    // reset in the middle of traffic, then traffic at once
    ready_percent = 50;
    fork
      send_codeword(100, 900, 0);
      begin
        repeat (400) @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
      end
    join
    s_valid <= 1'b0;
    @(posedge clk);
    if (tvalid) begin
      $display("ERROR: beat left after reset");
      errors++;
    end
    send_codeword(110, 20, 0);
    drain();

    $display("transfers %0d, stalled cycles %0d, truncated codewords %0d, dropped %0d", transfers,
             stalled_cycles, truncated, seen_drops);
    if (seen_overflows != expected_overflows) begin
      $display("ERROR: %0d overflow events, expected %0d", seen_overflows, expected_overflows);
      errors++;
    end
    if (expected_drops.size() != 0) begin
      $display("ERROR: %0d drop events missing", expected_drops.size());
      errors++;
    end
    if (truncated == 0 || seen_drops == 0 || stalled_cycles == 0) begin
      $display("ERROR: overflow cases not reached");
      errors++;
    end
    if (errors == 0) $display("PASS tb_llr_out");
    else $display("FAIL tb_llr_out: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL tb_llr_out: timeout");
    $finish;
  end

endmodule
