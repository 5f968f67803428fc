module tb_unit_al;

  import "DPI-C" function int sp_al_begin(input int seed);
  import "DPI-C" function int sp_al_end();
  import "DPI-C" function void sp_al_cycle(
    input  int     al_valid,
    input  int     al_data,
    input  int     al_dec,
    input  int     al_sb,
    input  longint al_desc,
    input  int     evt_overflow,
    output int     rst_n,
    output int     eq_valid,
    output int     eq_count,
    output longint eq_data,
    output int     eq_dec,
    output int     eq_sb,
    output longint eq_desc,
    output int     skip
  );

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        eq_valid;
  logic [ 2:0] eq_count;
  logic [39:0] eq_data;
  logic [ 4:0] eq_dec;
  logic [21:0] eq_sb;
  logic [35:0] eq_desc;
  logic        al_valid;
  logic [31:0] al_data;
  logic [ 3:0] al_dec;
  logic [21:0] al_sb;
  logic [35:0] al_desc;
  logic [ 7:0] cfg_al_skip;
  logic        evt_overflow;

  wrc_aligner dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .eq_valid    (eq_valid),
      .eq_count    (eq_count),
      .eq_data     (eq_data),
      .eq_dec      (eq_dec),
      .eq_sb       (eq_sb),
      .eq_desc     (eq_desc),
      .al_valid    (al_valid),
      .al_data     (al_data),
      .al_dec      (al_dec),
      .al_sb       (al_sb),
      .al_desc     (al_desc),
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
    longint d, c;
    sp_al_cycle(int'(al_valid), int'(al_data), int'(al_dec), int'(al_sb), longint'(al_desc),
                int'(evt_overflow), r, v, n, d, e, s, c, k);
    rst_n       <= r[0];
    eq_valid    <= v[0];
    eq_count    <= n[2:0];
    eq_data     <= d[39:0];
    eq_dec      <= e[4:0];
    eq_sb       <= s[21:0];
    eq_desc     <= c[35:0];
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
