module tb_unit_fe;

  import "DPI-C" function int sp_fe_begin(input int seed);
  import "DPI-C" function int sp_fe_end();
  import "DPI-C" function int sp_fe_zone_field(
    input int zone,
    input int field
  );
  import "DPI-C" function void sp_fe_cycle(
    input int vga_code,
    input int offset_code,
    input int fe_valid,
    input int fe_data,
    input int fe_erase,
    input int fe_sb,
    input int fe_afe_step,
    input int sos_pulse,
    input int sos_zone,
    input int sos_seq,
    input int wb_valid,
    input int wb_seq,
    input int wb_vga,
    input int wb_offset,
    input int wb_dc_fine,
    input int evt_adc_gap,
    output int rst_n,
    output int adc_valid,
    output int adc_data,
    output int read_gate,
    output int sector_tag,
    output int sector_zone,
    output int dd_valid,
    output int dd_seq,
    output int dd_dc_error,
    output int dd_agc_error,
    output int dc_freeze,
    output int agc_freeze,
    output int pre_words,
    output int zone_changed
  );

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        adc_valid;
  logic [23:0] adc_data;
  logic        read_gate;
  logic [ 7:0] sector_tag;
  logic [ 1:0] sector_zone;
  logic [ 6:0] afe_vga_code;
  logic [ 6:0] afe_offset_code;
  logic        fe_valid;
  logic [31:0] fe_data;
  logic [ 3:0] fe_erase;
  logic [21:0] fe_sb;
  logic        fe_afe_step;
  logic        dd_valid;
  logic [ 2:0] dd_seq;
  logic [12:0] dd_dc_error;
  logic [12:0] dd_agc_error;
  logic        cfg_dc_freeze;
  logic        cfg_agc_freeze;
  logic [ 7:0] cfg_pre_words;
  logic [27:0] zone_vga_init;
  logic [27:0] zone_offset_init;
  logic [63:0] zone_dc_fine;
  logic [31:0] zone_asym;
  logic [63:0] zone_agc_ref;
  logic [19:0] zone_dc_pre_shift;
  logic [19:0] zone_dc_dd_shift;
  logic [19:0] zone_agc_pre_shift;
  logic [19:0] zone_agc_dd_shift;
  logic        sos_pulse;
  logic [ 1:0] sos_zone;
  logic [ 2:0] sos_seq;
  logic        wb_valid;
  logic [ 2:0] wb_seq;
  logic [ 6:0] wb_vga;
  logic [ 6:0] wb_offset;
  logic [15:0] wb_dc_fine;
  logic        evt_adc_gap;

  wrc_frontend dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .adc_valid         (adc_valid),
      .adc_data          (adc_data),
      .read_gate         (read_gate),
      .sector_tag        (sector_tag),
      .sector_zone       (sector_zone),
      .afe_vga_code      (afe_vga_code),
      .afe_offset_code   (afe_offset_code),
      .fe_valid          (fe_valid),
      .fe_data           (fe_data),
      .fe_erase          (fe_erase),
      .fe_sb             (fe_sb),
      .fe_afe_step       (fe_afe_step),
      .dd_valid          (dd_valid),
      .dd_seq            (dd_seq),
      .dd_dc_error       (dd_dc_error),
      .dd_agc_error      (dd_agc_error),
      .cfg_dc_freeze     (cfg_dc_freeze),
      .cfg_agc_freeze    (cfg_agc_freeze),
      .cfg_pre_words     (cfg_pre_words),
      .cfg_ta_en         (1'b0),
      .cfg_ta_threshold  (9'd448),
      .cfg_ta_hangover   (10'd64),
      .zone_vga_init     (zone_vga_init),
      .zone_offset_init  (zone_offset_init),
      .zone_dc_fine      (zone_dc_fine),
      .zone_asym         (zone_asym),
      .zone_agc_ref      (zone_agc_ref),
      .zone_dc_pre_shift (zone_dc_pre_shift),
      .zone_dc_dd_shift  (zone_dc_dd_shift),
      .zone_agc_pre_shift(zone_agc_pre_shift),
      .zone_agc_dd_shift (zone_agc_dd_shift),
      .sos_pulse         (sos_pulse),
      .sos_zone          (sos_zone),
      .sos_seq           (sos_seq),
      .wb_valid          (wb_valid),
      .wb_seq            (wb_seq),
      .wb_vga            (wb_vga),
      .wb_offset         (wb_offset),
      .wb_dc_fine        (wb_dc_fine),
      .evt_adc_gap       (evt_adc_gap),
      .evt_ta            ()
  );

  int cycles;
  int seed;
  int count = 0;

  task automatic load_zones();
    for (int z = 0; z < 4; z++) begin
      zone_vga_init[7*z+:7]      <= 7'(sp_fe_zone_field(z, 0));
      zone_offset_init[7*z+:7]   <= 7'(sp_fe_zone_field(z, 1));
      zone_dc_fine[16*z+:16]     <= 16'(sp_fe_zone_field(z, 2));
      zone_asym[8*z+:8]          <= 8'(sp_fe_zone_field(z, 3));
      zone_agc_ref[16*z+:16]     <= 16'(sp_fe_zone_field(z, 4));
      zone_dc_pre_shift[5*z+:5]  <= 5'(sp_fe_zone_field(z, 5));
      zone_dc_dd_shift[5*z+:5]   <= 5'(sp_fe_zone_field(z, 6));
      zone_agc_pre_shift[5*z+:5] <= 5'(sp_fe_zone_field(z, 7));
      zone_agc_dd_shift[5*z+:5]  <= 5'(sp_fe_zone_field(z, 8));
    end
  endtask

  initial forever #1 clk = ~clk;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (sp_fe_begin(seed) != 0) $fatal(1, "front-end model did not start");
  end

  always @(posedge clk) begin
    int r, v, d, g, t, z, dv, ds, dc, da, dfz, afz, pw, changed;
    sp_fe_cycle(int'(afe_vga_code), int'(afe_offset_code), int'(fe_valid), int'(fe_data),
                 int'(fe_erase), int'(fe_sb), int'(fe_afe_step), int'(sos_pulse), int'(sos_zone),
                 int'(sos_seq), int'(wb_valid), int'(wb_seq), int'(wb_vga), int'(wb_offset),
                 int'(wb_dc_fine), int'(evt_adc_gap), r, v, d, g, t, z, dv, ds, dc, da, dfz, afz, pw,
                 changed);
    rst_n          <= r[0];
    adc_valid      <= v[0];
    adc_data       <= d[23:0];
    read_gate      <= g[0];
    sector_tag     <= t[7:0];
    sector_zone    <= z[1:0];
    dd_valid       <= dv[0];
    dd_seq         <= ds[2:0];
    dd_dc_error    <= dc[12:0];
    dd_agc_error   <= da[12:0];
    cfg_dc_freeze  <= dfz[0];
    cfg_agc_freeze <= afz[0];
    cfg_pre_words  <= pw[7:0];
    if (changed != 0 || count == 0) load_zones();
    count++;
    if (count == cycles) begin
      if (sp_fe_end() != 0) begin
        $display("FAIL unit_frontend");
        $fatal(1, "front end does not match its model");
      end
      $display("PASS unit_frontend");
      $finish;
    end
  end

endmodule
