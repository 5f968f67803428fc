module tb_unit_tr;

  import "DPI-C" function int sp_tr_begin(
    input int seed,
    input int spacing_cuts,
    input int marks,
    input int gate
  );
  import "DPI-C" function int sp_tr_end();
  import "DPI-C" function int sp_tr_zone_field(
    input int zone,
    input int field
  );
  import "DPI-C" function void sp_tr_cfg(
    output int zps_skip,
    output int fit_en,
    output int acq_bits,
    output int acq_gear,
    output int acq_comp,
    output int trk_en,
    output int trk_gear,
    output int freq_clamp
  );
  import "DPI-C" function void sp_tr_lane(
    input int lane,
    input int index,
    input int mu
  );
  import "DPI-C" function void sp_tr_cycle(
    input  int     tr_valid,
    input  int     tr_count,
    input  longint tr_data,
    input  int     tr_erase,
    input  int     tr_track,
    input  int     tr_sb,
    input  int     wb_valid,
    input  int     wb_seq,
    input  int     wb_freq,
    input  int     fit_valid,
    input  int     fit_freq,
    input  int     evt_freq_sat,
    input  int     evt_phase_sat,
    input  int     evt_fit_clamp,
    input  int     evt_wb_clamp,
    output int     rst_n,
    output int     fe_valid,
    output int     fe_data,
    output int     fe_erase,
    output int     fe_sb,
    output int     fe_afe_step,
    output int     te_valid,
    output int     te_seq,
    output int     te_error,
    output int     zone_changed
  );

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        fe_valid;
  logic [31:0] fe_data;
  logic [ 3:0] fe_erase;
  logic [21:0] fe_sb;
  logic        fe_afe_step;
  logic        te_valid;
  logic [23:0] te_error;
  logic [ 2:0] te_seq;
  logic        tr_valid;
  logic [ 2:0] tr_count;
  logic [39:0] tr_data;
  logic [ 4:0] tr_erase;
  logic [ 4:0] tr_track;
  logic [21:0] tr_sb;
  logic [14:0] tr_index;
  logic [39:0] tr_mu;
  logic [ 1:0] cfg_zps_skip;
  logic        cfg_fit_en;
  logic [15:0] cfg_freq_clamp;
  logic [ 7:0] cfg_acq_bits;
  logic [ 4:0] cfg_acq_gear;
  logic [ 2:0] cfg_acq_comp;
  logic        cfg_trk_en;
  logic [11:0] cfg_trk_gear;
  logic [63:0] zone_freq_init;
  logic [ 3:0] zone_freq_learned;
  logic [63:0] zone_freq_prog;
  logic [31:0] zone_g1;
  logic [31:0] zone_g2;
  logic [19:0] zone_acq_kp1;
  logic [19:0] zone_acq_kp2;
  logic [19:0] zone_acq_ki1;
  logic [19:0] zone_acq_ki2;
  logic [35:0] zone_trk_kp1;
  logic [35:0] zone_trk_kp2;
  logic [35:0] zone_trk_ki1;
  logic [35:0] zone_trk_ki2;
  logic        wb_valid;
  logic [ 2:0] wb_seq;
  logic [15:0] wb_freq;
  logic        st_fit_valid;
  logic [15:0] st_fit_freq;
  logic        evt_freq_sat;
  logic        evt_phase_sat;
  logic        evt_fit_clamp;
  logic        evt_wb_clamp;

  wrc_timing dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .fe_valid         (fe_valid),
      .fe_data          (fe_data),
      .fe_erase         (fe_erase),
      .fe_sb            (fe_sb),
      .fe_afe_step      (fe_afe_step),
      .te_valid         (te_valid),
      .te_error         (te_error),
      .te_seq           (te_seq),
      .tr_valid         (tr_valid),
      .tr_count         (tr_count),
      .tr_data          (tr_data),
      .tr_erase         (tr_erase),
      .tr_track         (tr_track),
      .tr_sb            (tr_sb),
      .tr_index         (tr_index),
      .tr_mu            (tr_mu),
      .cfg_zps_skip     (cfg_zps_skip),
      .cfg_fit_en       (cfg_fit_en),
      .cfg_freq_clamp   (cfg_freq_clamp),
      .cfg_acq_bits     (cfg_acq_bits),
      .cfg_acq_gear     (cfg_acq_gear),
      .cfg_acq_comp     (cfg_acq_comp),
      .cfg_trk_en       (cfg_trk_en),
      .cfg_trk_gear     (cfg_trk_gear),
      .zone_freq_init   (zone_freq_init),
      .zone_freq_learned(zone_freq_learned),
      .zone_freq_prog   (zone_freq_prog),
      .zone_g1          (zone_g1),
      .zone_g2          (zone_g2),
      .zone_acq_kp1     (zone_acq_kp1),
      .zone_acq_kp2     (zone_acq_kp2),
      .zone_acq_ki1     (zone_acq_ki1),
      .zone_acq_ki2     (zone_acq_ki2),
      .zone_trk_kp1     (zone_trk_kp1),
      .zone_trk_kp2     (zone_trk_kp2),
      .zone_trk_ki1     (zone_trk_ki1),
      .zone_trk_ki2     (zone_trk_ki2),
      .wb_valid         (wb_valid),
      .wb_seq           (wb_seq),
      .wb_freq          (wb_freq),
      .st_fit_valid     (st_fit_valid),
      .st_fit_freq      (st_fit_freq),
      .evt_freq_sat     (evt_freq_sat),
      .evt_phase_sat    (evt_phase_sat),
      .evt_fit_clamp    (evt_fit_clamp),
      .evt_wb_clamp     (evt_wb_clamp)
  );

  int cycles;
  int seed;
  int spacing_cuts;
  int marks;
  int gate;
  int count = 0;

  task automatic load_settings();
    int zs, fe, ab, ag, ac, te, tg, fc;
    for (int z = 0; z < 4; z++) begin
      zone_freq_init[16*z+:16] <= 16'(sp_tr_zone_field(z, 0));
      zone_acq_kp1[5*z+:5]     <= 5'(sp_tr_zone_field(z, 1));
      zone_acq_kp2[5*z+:5]     <= 5'(sp_tr_zone_field(z, 2));
      zone_acq_ki1[5*z+:5]     <= 5'(sp_tr_zone_field(z, 3));
      zone_acq_ki2[5*z+:5]     <= 5'(sp_tr_zone_field(z, 4));
      zone_trk_kp1[9*z+:9]     <= 9'(sp_tr_zone_field(z, 5));
      zone_trk_kp2[9*z+:9]     <= 9'(sp_tr_zone_field(z, 6));
      zone_trk_ki1[9*z+:9]     <= 9'(sp_tr_zone_field(z, 7));
      zone_trk_ki2[9*z+:9]     <= 9'(sp_tr_zone_field(z, 8));
      zone_freq_learned[z]     <= 1'(sp_tr_zone_field(z, 9));
      zone_freq_prog[16*z+:16] <= 16'(sp_tr_zone_field(z, 10));
      zone_g1[8*z+:8]          <= 8'(sp_tr_zone_field(z, 11));
      zone_g2[8*z+:8]          <= 8'(sp_tr_zone_field(z, 12));
    end
    sp_tr_cfg(zs, fe, ab, ag, ac, te, tg, fc);
    cfg_zps_skip   <= zs[1:0];
    cfg_fit_en     <= fe[0];
    cfg_acq_bits   <= ab[7:0];
    cfg_acq_gear   <= ag[4:0];
    cfg_acq_comp   <= ac[2:0];
    cfg_trk_en     <= te[0];
    cfg_trk_gear   <= tg[11:0];
    cfg_freq_clamp <= fc[15:0];
  endtask

  initial forever #1 clk = ~clk;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("spacing_cuts=%d", spacing_cuts)) spacing_cuts = 0;
    if (!$value$plusargs("marks=%d", marks)) marks = 0;
    if (!$value$plusargs("gate=%d", gate)) gate = 0;
    if (sp_tr_begin(seed, spacing_cuts, marks, gate) != 0) $fatal(1, "timing model did not start");
  end

  always @(posedge clk) begin
    int r, v, d, e, s, g, tv, ts, terr, changed;
    for (int j = 0; j < 5; j++) sp_tr_lane(j, int'(tr_index[3*j+:3]), int'(tr_mu[8*j+:8]));
    sp_tr_cycle(int'(tr_valid), int'(tr_count), longint'(tr_data), int'(tr_erase), int'(tr_track),
                int'(tr_sb), int'(wb_valid), int'(wb_seq), int'(wb_freq), int'(st_fit_valid),
                int'(st_fit_freq), int'(evt_freq_sat), int'(evt_phase_sat), int'(evt_fit_clamp),
                int'(evt_wb_clamp), r, v, d, e, s, g, tv, ts, terr, changed);
    rst_n       <= r[0];
    fe_valid    <= v[0];
    fe_data     <= d;
    fe_erase    <= e[3:0];
    fe_sb       <= s[21:0];
    fe_afe_step <= g[0];
    te_valid    <= tv[0];
    te_seq      <= ts[2:0];
    te_error    <= terr[23:0];
    // settings follow every cycle, because the globals can change between sectors
    load_settings();
    count++;
    if (count == cycles) begin
      if (sp_tr_end() != 0) begin
        $display("FAIL unit_timing");
        $fatal(1, "timing unit does not match its model");
      end
      $display("PASS unit_timing");
      $finish;
    end
  end

endmodule
