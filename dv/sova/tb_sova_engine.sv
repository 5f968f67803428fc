module tb_sova_engine;

  localparam int TAG_W = 8;
  localparam int TABLE_W = 1152;
  localparam int MAX_CYCLES = 8192;
  localparam int MIN_EXPECTED = 500;
  localparam int REPORT_LIMIT = 10;

  logic                clk = 1'b0;
  logic                rst_n;
  logic                in_valid;
  logic                in_first;
  logic                in_last;
  logic                in_known;
  logic  [        3:0] in_state;
  logic  [       15:0] in_history;
  logic  [       15:0] in_sample;
  logic  [       11:0] in_prior;
  logic  [        1:0] in_emit;
  logic  [  TAG_W-1:0] in_tag;
  logic  [TABLE_W-1:0] in_table;
  logic                out_valid;
  logic                out_first;
  logic                out_last;
  logic  [        1:0] out_emit;
  logic  [       11:0] out_llr;
  logic  [        1:0] out_dec;
  logic  [  TAG_W-1:0] out_tag;

  logic  [       71:0] stimulus       [MAX_CYCLES];
  logic  [       23:0] expected       [MAX_CYCLES];
  logic  [TABLE_W-1:0] tables         [         4];
  int                  cycles;
  int                  expected_count;
  int                  matched;
  int                  mismatched;
  int                  extra;
  string               dir;
  logic                running;

  always #1 clk = ~clk;

  wrc_sova_engine #(
      .TAG_W  (TAG_W),
      .TABLE_W(TABLE_W)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_first  (in_first),
      .in_last   (in_last),
      .in_known  (in_known),
      .in_state  (in_state),
      .in_history(in_history),
      .in_sample (in_sample),
      .in_prior  (in_prior),
      .in_emit   (in_emit),
      .in_tag    (in_tag),
      .in_table  (in_table),
      .out_valid (out_valid),
      .out_first (out_first),
      .out_last  (out_last),
      .out_emit  (out_emit),
      .out_llr   (out_llr),
      .out_dec   (out_dec),
      .out_tag   (out_tag)
  );

  task automatic drive(input logic [71:0] word);
    rst_n      = !word[56];
    in_valid   = word[0];
    in_first   = word[1];
    in_last    = word[2];
    in_known   = word[3];
    in_state   = word[7:4];
    in_history = word[23:8];
    in_sample  = word[39:24];
    in_prior   = word[51:40];
    in_emit    = word[53:52];
    in_tag     = word[71:64];
    in_table   = tables[word[55:54]];
  endtask

  // emitted pairs in order against the reference
  always @(posedge clk) begin
    if (running && rst_n && out_valid && out_emit != 2'b00) begin
      logic [23:0] seen;
      seen = {out_tag, out_emit, out_dec, out_llr};
      if (matched + mismatched >= expected_count) begin
        extra++;
        if (extra <= REPORT_LIMIT) $display("tb_sova_engine: unexpected pair, tag %0d", out_tag);
      end else if (seen == expected[matched+mismatched]) begin
        matched++;
      end else begin
        if (mismatched < REPORT_LIMIT) begin
          $display("tb_sova_engine: pair %0d: got tag %0d emit %b dec %b llr %0d %0d, want %h",
                   matched + mismatched, out_tag, out_emit, out_dec, $signed(out_llr[5:0]),
                   $signed(out_llr[11:6]), expected[matched+mismatched]);
        end
        mismatched++;
      end
    end
  end

  initial begin
    matched = 0;
    mismatched = 0;
    extra = 0;
    running = 1'b0;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "tb_sova_engine: +dir= missing");
    if (!$value$plusargs("cycles=%d", cycles)) $fatal(1, "tb_sova_engine: +cycles= missing");
    if (!$value$plusargs("expected=%d", expected_count)) begin
      $fatal(1, "tb_sova_engine: +expected= missing");
    end
    if (cycles > MAX_CYCLES || expected_count > MAX_CYCLES) begin
      $fatal(1, "tb_sova_engine: stimulus too long");
    end
    for (int i = 0; i < MAX_CYCLES; i++) begin
      stimulus[i] = 'x;
      expected[i] = 'x;
    end
    $readmemh({dir, "/engine_stimulus.hex"}, stimulus, 0, cycles - 1);
    $readmemh({dir, "/engine_expected.hex"}, expected, 0, expected_count - 1);
    $readmemh({dir, "/engine_tables.hex"}, tables, 0, 2);
    if ($isunknown(stimulus[cycles-1]) || $isunknown(expected[expected_count-1])) begin
      $fatal(1, "tb_sova_engine: input files shorter than stated");
    end

    drive(72'd0);
    rst_n   = 1'b0;
    running = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      drive(stimulus[i]);
    end
    @(negedge clk);
    running = 1'b0;

    $display("tb_sova_engine: %0d cycles, %0d emitted pairs expected", cycles, expected_count);
    $display("tb_sova_engine: %0d matched, %0d mismatched, %0d unexpected", matched, mismatched,
             extra);
    if (mismatched == 0 && extra == 0 && matched == expected_count &&
        expected_count >= MIN_EXPECTED) begin
      $display("PASS tb_sova_engine");
    end else begin
      $display("FAIL tb_sova_engine");
    end
    $finish;
  end

endmodule
