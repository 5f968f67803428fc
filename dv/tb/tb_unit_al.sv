module tb_unit_al;

  import "DPI-C" function int sp_al_begin(input int seed);
  import "DPI-C" function int sp_al_end();
  import "DPI-C" function void sp_al_cycle(
    input int al_valid,
    input int al_data,
    input int al_erase,
    input int al_sb,
    input int evt_overflow,
    output int rst_n,
    output int tr_valid,
    output int tr_count,
    output longint tr_data,
    output int tr_erase,
    output int tr_sb,
    output int skip
  );

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        tr_valid;
  logic [ 2:0] tr_count;
  logic [39:0] tr_data;
  logic [ 4:0] tr_erase;
  logic [21:0] tr_sb;
  logic        al_valid;
  logic [31:0] al_data;
  logic [ 3:0] al_erase;
  logic [21:0] al_sb;
  logic [ 7:0] cfg_al_skip;
  logic        evt_overflow;

  wrc_aligner dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .tr_valid    (tr_valid),
      .tr_count    (tr_count),
      .tr_data     (tr_data),
      .tr_erase    (tr_erase),
      .tr_sb       (tr_sb),
      .al_valid    (al_valid),
      .al_data     (al_data),
      .al_erase    (al_erase),
      .al_sb       (al_sb),
      .cfg_al_skip (cfg_al_skip),
      .evt_overflow(evt_overflow)
  );

  int cycles;
  int seed;
  int count = 0;

  initial forever #1 clk = ~clk;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (sp_al_begin(seed) != 0) $fatal(1, "aligner model did not start");
  end

  always @(posedge clk) begin
    int r, v, n, e, s, k;
    longint d;
    sp_al_cycle(int'(al_valid), int'(al_data), int'(al_erase), int'(al_sb), int'(evt_overflow), r,
                 v, n, d, e, s, k);
    rst_n       <= r[0];
    tr_valid    <= v[0];
    tr_count    <= n[2:0];
    tr_data     <= d[39:0];
    tr_erase    <= e[4:0];
    tr_sb       <= s[21:0];
    cfg_al_skip <= k[7:0];
    count++;
    if (count == cycles) begin
      if (sp_al_end() != 0) begin
        $display("FAIL unit_aligner");
        $fatal(1, "aligner does not match its model");
      end
      $display("PASS unit_aligner");
      $finish;
    end
  end

endmodule
