module tb_unit_eq;

  import "DPI-C" function int sp_eq_begin(input int seed);
  import "DPI-C" function int sp_eq_end();
  import "DPI-C" function int sp_eq_zone_tap(
    input int zone,
    input int tap
  );
  import "DPI-C" function int sp_eq_zone_g1(input int zone);
  import "DPI-C" function int sp_eq_zone_g2(input int zone);
  import "DPI-C" function int sp_eq_zone_tap_shift(input int zone);
  import "DPI-C" function int sp_eq_zone_target_shift(input int zone);
  import "DPI-C" function void sp_eq_wb_tap(
    input int tap,
    input int value
  );
  import "DPI-C" function void sp_eq_cycle(
    input  int     eq_valid,
    input  int     eq_count,
    input  longint eq_data,
    input  int     eq_dec,
    input  int     eq_sb,
    input  longint eq_desc,
    input  int     te_valid,
    input  int     te_seq,
    input  int     te_error,
    input  int     te_count,
    input  int     dd_valid,
    input  int     dd_seq,
    input  int     dd_dc_error,
    input  int     dd_agc_error,
    input  int     wb_valid,
    input  int     wb_seq,
    input  int     wb_g1,
    input  int     wb_g2,
    input  int     evt_saturation,
    input  int     evt_adapt_limit,
    output int     rst_n,
    output int     tr_valid,
    output int     tr_count,
    output longint tr_data,
    output int     tr_erase,
    output int     tr_track,
    output int     tr_sb,
    output int     adapt_taps,
    output int     adapt_target,
    output int     freeze,
    output int     zone_changed
  );

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         tr_valid;
  logic [  2:0] tr_count;
  logic [ 39:0] tr_data;
  logic [  4:0] tr_erase;
  logic [  4:0] tr_track;
  logic [ 21:0] tr_sb;
  logic         eq_valid;
  logic [  2:0] eq_count;
  logic [ 39:0] eq_data;
  logic [  4:0] eq_dec;
  logic [ 21:0] eq_sb;
  logic [ 35:0] eq_desc;
  logic         te_valid;
  logic [  2:0] te_seq;
  logic [ 23:0] te_error;
  logic [  2:0] te_count;
  logic         dd_valid;
  logic [  2:0] dd_seq;
  logic [ 12:0] dd_dc_error;
  logic [ 12:0] dd_agc_error;
  logic [767:0] zone_taps;
  logic [ 31:0] zone_g1;
  logic [ 31:0] zone_g2;
  logic [ 19:0] zone_eq_tap_shift;
  logic [ 19:0] zone_eq_target_shift;
  logic         cfg_eq_adapt_taps;
  logic         cfg_eq_adapt_target;
  logic         cfg_eq_freeze;
  logic         wb_valid;
  logic [  2:0] wb_seq;
  logic [191:0] wb_taps;
  logic [  7:0] wb_g1;
  logic [  7:0] wb_g2;
  logic         evt_saturation;
  logic         evt_adapt_limit;

  wrc_equalizer dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tr_valid            (tr_valid),
      .tr_count            (tr_count),
      .tr_data             (tr_data),
      .tr_erase            (tr_erase),
      .tr_track            (tr_track),
      .tr_sb               (tr_sb),
      .eq_valid            (eq_valid),
      .eq_count            (eq_count),
      .eq_data             (eq_data),
      .eq_dec              (eq_dec),
      .eq_sb               (eq_sb),
      .eq_desc             (eq_desc),
      .te_valid            (te_valid),
      .te_seq              (te_seq),
      .te_error            (te_error),
      .te_count            (te_count),
      .dd_valid            (dd_valid),
      .dd_seq              (dd_seq),
      .dd_dc_error         (dd_dc_error),
      .dd_agc_error        (dd_agc_error),
      .zone_taps           (zone_taps),
      .zone_g1             (zone_g1),
      .zone_g2             (zone_g2),
      .zone_eq_tap_shift   (zone_eq_tap_shift),
      .zone_eq_target_shift(zone_eq_target_shift),
      .cfg_eq_adapt_taps   (cfg_eq_adapt_taps),
      .cfg_eq_adapt_target (cfg_eq_adapt_target),
      .cfg_eq_freeze       (cfg_eq_freeze),
      .wb_valid            (wb_valid),
      .wb_seq              (wb_seq),
      .wb_taps             (wb_taps),
      .wb_g1               (wb_g1),
      .wb_g2               (wb_g2),
      .evt_saturation      (evt_saturation),
      .evt_adapt_limit     (evt_adapt_limit)
  );

  int cycles;
  int seed;
  int count = 0;

  task automatic load_zones();
    for (int z = 0; z < 4; z++) begin
      for (int j = 0; j < 16; j++) zone_taps[12*(16*z+j)+:12] <= 12'(sp_eq_zone_tap(z, j));
      zone_g1[8*z+:8] <= 8'(sp_eq_zone_g1(z));
      zone_g2[8*z+:8] <= 8'(sp_eq_zone_g2(z));
      zone_eq_tap_shift[5*z+:5] <= 5'(sp_eq_zone_tap_shift(z));
      zone_eq_target_shift[5*z+:5] <= 5'(sp_eq_zone_target_shift(z));
    end
  endtask

  initial forever #1 clk = ~clk;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (sp_eq_begin(seed) != 0) $fatal(1, "equalizer model did not start");
  end

  always @(posedge clk) begin
    int r, v, n, e, k, s, at, ag, f, changed;
    longint d;
    for (int j = 0; j < 16; j++) sp_eq_wb_tap(j, int'(wb_taps[12*j+:12]));
    sp_eq_cycle(int'(eq_valid), int'(eq_count), longint'(eq_data), int'(eq_dec), int'(eq_sb),
                longint'(eq_desc), int'(te_valid), int'(te_seq), int'(te_error), int'(te_count),
                int'(dd_valid), int'(dd_seq), int'(dd_dc_error), int'(dd_agc_error), int'(wb_valid),
                int'(wb_seq), int'(wb_g1), int'(wb_g2), int'(evt_saturation), int'(evt_adapt_limit), r,
                v, n, d, e, k, s, at, ag, f, changed);
    rst_n               <= r[0];
    tr_valid            <= v[0];
    tr_count            <= n[2:0];
    tr_data             <= d[39:0];
    tr_erase            <= e[4:0];
    tr_track            <= k[4:0];
    tr_sb               <= s[21:0];
    cfg_eq_adapt_taps   <= at[0];
    cfg_eq_adapt_target <= ag[0];
    cfg_eq_freeze       <= f[0];
    if (changed != 0 || count == 0) load_zones();
    count++;
    if (count == cycles) begin
      if (sp_eq_end() != 0) begin
        $display("FAIL unit_equalizer");
        $fatal(1, "equalizer does not match its model");
      end
      $display("PASS unit_equalizer");
      $finish;
    end
  end

endmodule
