module tb_sova_tables;

  localparam int TABLE_W = 1152;
  localparam int CONFIG_W = 232;
  localparam int SETS = 9;
  localparam int DONE_DELAY = 37;
  localparam int TIMEOUT = 200;

  logic                 clk = 1'b0;
  logic                 rst_n;
  logic                 start;
  logic                 busy;
  logic                 done;
  logic  [CONFIG_W-1:0] config_word;
  logic  [ TABLE_W-1:0] table_set;

  logic  [CONFIG_W-1:0] configs     [SETS];
  logic  [ TABLE_W-1:0] expected    [SETS];
  string                dir;
  int                   errors;
  int                   checked;

  always #1 clk = ~clk;

  wrc_sova_tables #(
      .TABLE_W(TABLE_W)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .busy     (busy),
      .done     (done),
      .np_p1    (config_word[79:0]),
      .np_p2    (config_word[159:80]),
      .np_var   (config_word[215:160]),
      .target_g1(config_word[223:216]),
      .target_g2(config_word[231:224]),
      .table_set(table_set)
  );

  // start in the next cycle, scramble the inputs once taken, and count to done
  task automatic derive(input int index, input bit restart_while_busy, output int latency);
    @(negedge clk);
    config_word = configs[index];
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    config_word = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    latency = 1;
    while (!done && latency < TIMEOUT) begin
      if (restart_while_busy && latency == 5) start = 1'b1;
      if (restart_while_busy && latency == 6) start = 1'b0;
      @(negedge clk);
      latency++;
    end
  endtask

  task automatic compare(input int index, input int latency, input string label);
    checked++;
    if (latency != DONE_DELAY) begin
      $display("tb_sova_tables: set %0d (%s): done after %0d cycles, want %0d", index, label,
               latency, DONE_DELAY);
      errors++;
    end
    if (table_set !== expected[index]) begin
      $display("tb_sova_tables: set %0d (%s): table differs", index, label);
      for (int q = 0; q < 32; q++) begin
        if (table_set[384+24*q+:24] !== expected[index][384+24*q+:24]) begin
          $display("  level %0d: got %0d want %0d", q, $signed(table_set[384+24*q+:24]),
                   $signed(expected[index][384+24*q+:24]));
        end
      end
      for (int c = 0; c < 8; c++) begin
        if (table_set[48*c+:48] !== expected[index][48*c+:48]) begin
          $display("  pattern %0d: got %h want %h", c, table_set[48*c+:48],
                   expected[index][48*c+:48]);
        end
      end
      errors++;
    end
  endtask

  initial begin
    int latency;
    errors = 0;
    checked = 0;
    start = 1'b0;
    config_word = '0;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "tb_sova_tables: +dir= missing");
    for (int i = 0; i < SETS; i++) begin
      configs[i]  = 'x;
      expected[i] = 'x;
    end
    $readmemh({dir, "/tables_config.hex"}, configs);
    $readmemh({dir, "/tables_expected.hex"}, expected);
    if ($isunknown(configs[SETS-1]) || $isunknown(expected[SETS-1])) begin
      $fatal(1, "tb_sova_tables: input files shorter than %0d sets", SETS);
    end

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int i = 0; i < SETS; i++) begin
      derive(i, i == 2, latency);
      compare(i, latency, i == 2 ? "start while busy" : "plain");
    end

    // reset in mid-derivation, then a start in the first cycle after it
    @(negedge clk);
    config_word = configs[4];
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    repeat (10) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    if (busy !== 1'b0 || done !== 1'b0) begin
      $display("tb_sova_tables: busy or done set after reset");
      errors++;
    end
    rst_n = 1'b1;
    config_word = configs[5];
    start = 1'b1;
    @(negedge clk);
    start   = 1'b0;
    latency = 1;
    while (!done && latency < TIMEOUT) begin
      @(negedge clk);
      latency++;
    end
    compare(5, latency, "after reset");

    $display("tb_sova_tables: %0d derivations checked, %0d errors", checked, errors);
    if (errors == 0 && checked == SETS + 1) $display("PASS tb_sova_tables");
    else $display("FAIL tb_sova_tables");
    $finish;
  end

endmodule
