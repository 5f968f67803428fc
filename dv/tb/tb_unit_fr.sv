module tb_unit_fr;

  import "DPI-C" function int sp_fr_begin(input int seed);
  import "DPI-C" function int sp_fr_end();
  import "DPI-C" function void sp_fr_cfg(
    output int primary_mark,
    output int alternate_mark,
    output int primary_threshold,
    output int alternate_threshold,
    output int search_window,
    output int codeword_length
  );
  import "DPI-C" function void sp_fr_cycle(
    input int fr_valid,
    input int fr_data,
    input int fr_sb,
    input longint fr_desc,
    input int res_valid,
    input int res_seq,
    input int res_code,
    input int evt_sync_miss,
    input int evt_abort,
    input int evt_abort_early,
    input int evt_alternate,
    output int rst_n,
    output int al_valid,
    output int al_data,
    output int al_dec,
    output int al_sb,
    output longint al_desc
  );

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        al_valid;
  logic [31:0] al_data;
  logic [ 3:0] al_dec;
  logic [21:0] al_sb;
  logic [35:0] al_desc;
  logic        fr_valid;
  logic [31:0] fr_data;
  logic [21:0] fr_sb;
  logic [35:0] fr_desc;
  logic [31:0] cfg_primary_mark;
  logic [31:0] cfg_alternate_mark;
  logic [ 5:0] cfg_primary_threshold;
  logic [ 5:0] cfg_alternate_threshold;
  logic [11:0] cfg_search_window;
  logic [15:0] cfg_codeword_length;
  logic        res_valid;
  logic [ 2:0] res_seq;
  logic [ 1:0] res_code;
  logic        evt_sync_miss;
  logic        evt_abort;
  logic        evt_abort_early;
  logic        evt_alternate;

  wrc_framer dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .al_valid               (al_valid),
      .al_data                (al_data),
      .al_dec                 (al_dec),
      .al_sb                  (al_sb),
      .al_desc                (al_desc),
      .fr_valid               (fr_valid),
      .fr_data                (fr_data),
      .fr_sb                  (fr_sb),
      .fr_desc                (fr_desc),
      .cfg_primary_mark       (cfg_primary_mark),
      .cfg_alternate_mark     (cfg_alternate_mark),
      .cfg_primary_threshold  (cfg_primary_threshold),
      .cfg_alternate_threshold(cfg_alternate_threshold),
      .cfg_search_window      (cfg_search_window),
      .cfg_codeword_length    (cfg_codeword_length),
      .res_valid              (res_valid),
      .res_seq                (res_seq),
      .res_code               (res_code),
      .evt_sync_miss          (evt_sync_miss),
      .evt_abort              (evt_abort),
      .evt_abort_early        (evt_abort_early),
      .evt_alternate          (evt_alternate)
  );

  int cycles;
  int seed;
  int count = 0;

  initial forever #1 clk = ~clk;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (sp_fr_begin(seed) != 0) $fatal(1, "framer model did not start");
  end

  always @(posedge clk) begin
    int r, v, d, dec, s, pm, am, pt, at, sw, cl;
    longint desc;
    sp_fr_cycle(int'(fr_valid), int'(fr_data), int'(fr_sb), longint'(fr_desc), int'(res_valid),
                 int'(res_seq), int'(res_code), int'(evt_sync_miss), int'(evt_abort),
                 int'(evt_abort_early), int'(evt_alternate), r, v, d, dec, s, desc);
    sp_fr_cfg(pm, am, pt, at, sw, cl);
    rst_n                   <= r[0];
    al_valid                <= v[0];
    al_data                 <= d;
    al_dec                  <= dec[3:0];
    al_sb                   <= s[21:0];
    al_desc                 <= desc[35:0];
    cfg_primary_mark        <= pm;
    cfg_alternate_mark      <= am;
    cfg_primary_threshold   <= pt[5:0];
    cfg_alternate_threshold <= at[5:0];
    cfg_search_window       <= sw[11:0];
    cfg_codeword_length     <= cl[15:0];
    count++;
    if (count == cycles) begin
      if (sp_fr_end() != 0) begin
        $display("FAIL unit_framer");
        $fatal(1, "framer does not match its model");
      end
      $display("PASS unit_framer");
      $finish;
    end
  end

endmodule
