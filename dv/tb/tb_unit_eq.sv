module tb_unit_eq;

  import "DPI-C" function int sp_eq_begin(input int seed);
  import "DPI-C" function int sp_eq_end();
  import "DPI-C" function int sp_eq_zone_tap(
    input int zone,
    input int tap
  );
  import "DPI-C" function int sp_eq_zone_g1(input int zone);
  import "DPI-C" function int sp_eq_zone_g2(input int zone);
  import "DPI-C" function void sp_eq_wb_tap(
    input int tap,
    input int value
  );
  import "DPI-C" function void sp_eq_cycle(
    input int eq_valid,
    input int eq_data,
    input int eq_dec,
    input longint eq_error,
    input int eq_sb,
    input longint eq_desc,
    input int wb_valid,
    input int wb_seq,
    input int wb_g1,
    input int wb_g2,
    input int evt_saturation,
    output int rst_n,
    output int al_valid,
    output int al_data,
    output int al_erase,
    output int al_sb,
    output int freeze,
    output int zone_changed
  );

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         al_valid;
  logic [ 31:0] al_data;
  logic [  3:0] al_erase;
  logic [ 21:0] al_sb;
  logic         eq_valid;
  logic [ 31:0] eq_data;
  logic [  3:0] eq_dec;
  logic [ 43:0] eq_error;
  logic [ 21:0] eq_sb;
  logic [ 35:0] eq_desc;
  logic [767:0] zone_taps;
  logic [ 31:0] zone_g1;
  logic [ 31:0] zone_g2;
  logic         freeze;
  logic         wb_valid;
  logic [  2:0] wb_seq;
  logic [191:0] wb_taps;
  logic [  7:0] wb_g1;
  logic [  7:0] wb_g2;
  logic         evt_saturation;

  wrc_equalizer dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .al_valid      (al_valid),
      .al_data       (al_data),
      .al_erase      (al_erase),
      .al_sb         (al_sb),
      .eq_valid      (eq_valid),
      .eq_data       (eq_data),
      .eq_dec        (eq_dec),
      .eq_error      (eq_error),
      .eq_sb         (eq_sb),
      .eq_desc       (eq_desc),
      .zone_taps     (zone_taps),
      .zone_g1       (zone_g1),
      .zone_g2       (zone_g2),
      .freeze        (freeze),
      .wb_valid      (wb_valid),
      .wb_seq        (wb_seq),
      .wb_taps       (wb_taps),
      .wb_g1         (wb_g1),
      .wb_g2         (wb_g2),
      .evt_saturation(evt_saturation)
  );

  int cycles;
  int seed;
  int count = 0;

  task automatic load_zones();
    for (int z = 0; z < 4; z++) begin
      for (int j = 0; j < 16; j++) zone_taps[12*(16*z+j)+:12] <= 12'(sp_eq_zone_tap(z, j));
      zone_g1[8*z+:8] <= 8'(sp_eq_zone_g1(z));
      zone_g2[8*z+:8] <= 8'(sp_eq_zone_g2(z));
    end
  endtask

  initial forever #1 clk = ~clk;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (sp_eq_begin(seed) != 0) $fatal(1, "equalizer model did not start");
  end

  always @(posedge clk) begin
    int r, v, d, e, s, f, changed;
    for (int j = 0; j < 16; j++) sp_eq_wb_tap(j, int'(wb_taps[12*j+:12]));
    sp_eq_cycle(int'(eq_valid), int'(eq_data), int'(eq_dec), longint'(eq_error), int'(eq_sb),
                 longint'(eq_desc), int'(wb_valid), int'(wb_seq), int'(wb_g1), int'(wb_g2),
                 int'(evt_saturation), r, v, d, e, s, f, changed);
    rst_n    <= r[0];
    al_valid <= v[0];
    al_data  <= d;
    al_erase <= e[3:0];
    al_sb    <= s[21:0];
    freeze   <= f[0];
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
