`timescale 1ns / 1ps

module tb_regs;

  import "DPI-C" function int regs_count();
  import "DPI-C" function void regs_entry(
    input  int index,
    output int address,
    output int access,
    output int reset_value,
    output int mask
  );
  import "DPI-C" function string regs_name(input int index);

  localparam int ACC_RO = 0;
  localparam int ACC_RW = 1;
  localparam int ACC_W1C = 2;
  localparam int ACC_W1S = 3;
  localparam int ACC_WO = 4;

  // addresses from the register document
  localparam int A_SCRATCH = 'h004;
  localparam int A_CTRL = 'h008;
  localparam int A_ZONE_UPDATE = 'h00c;
  localparam int A_ZONE_GEN = 'h010;
  localparam int A_IRQ_RAW = 'h100;
  localparam int A_IRQ_MASK = 'h104;
  localparam int A_IRQ_STATUS = 'h108;
  localparam int A_LAST_RESULT = 'h10c;
  localparam int A_DROP_TAGS = 'h110;
  localparam int A_NS_SNR = 'h160;
  localparam int A_NS_BITS = 'h164;
  localparam int A_TA_COUNT = 'h168;
  localparam int A_NS_MSE0 = 'h180;
  localparam int A_COUNT_CLEAR = 'h114;
  localparam int A_SECTOR_COUNT = 'h120;
  localparam int A_SYNC_MISS_COUNT = 'h124;
  localparam int A_ABORT_COUNT = 'h128;
  localparam int A_LLR_OVERFLOW_COUNT = 'h12c;
  localparam int A_AL_OVERFLOW_COUNT = 'h130;
  localparam int A_RP_REPLAY_COUNT = 'h150;
  localparam int A_RP_EXT_DROP_COUNT = 'h154;
  localparam int A_RP_EXT_LENGTH_COUNT = 'h158;
  localparam int A_RP_NOT_REPLAYABLE_COUNT = 'h15c;
  localparam int A_TR_LAST_FIT = 'h1c0;
  localparam int A_NS_WITHHELD = 'h16c;
  localparam int A_NS_WITHHELD_COUNT0 = 'h170;
  localparam int A_NS_RECORDS = 'h1c4;
  localparam int O_VGA_INIT = 'h00;
  localparam int O_OFFSET_INIT = 'h04;
  localparam int O_DC_FINE = 'h08;
  localparam int O_ASYM = 'h0c;
  localparam int O_AGC_REF = 'h10;
  localparam int O_LOOP_SHIFT = 'h14;
  localparam int O_FREQ_INIT = 'h20;
  localparam int O_ACQ_SHIFT = 'h24;
  localparam int O_TRK_KP = 'h28;
  localparam int O_TRK_KI = 'h2c;
  localparam int O_FREQ_PROG = 'h30;
  localparam int O_TAP0 = 'h40;
  localparam int O_TARGET = 'h80;
  localparam int O_EQ_STEP = 'h84;
  localparam int O_NP_PRED0 = 'ha0;
  localparam int O_NP_VAR0 = 'hc0;
  localparam int O_NS_GEAR = 'hc8;

  function automatic int staging(int zone, int offset);
    return 'h400 + 'h100 * zone + offset;
  endfunction

  function automatic int live(int zone, int offset);
    return 'h800 + 'h100 * zone + offset;
  endfunction

  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // dut ports
  logic [11:0] paddr = '0;
  logic psel = 0;
  logic penable = 0;
  logic pwrite = 0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  logic sos_pulse = 0;
  logic [1:0] sos_zone = '0;
  logic [2:0] sos_seq = '0;
  logic res_valid = 0;
  logic [2:0] res_seq = '0;
  logic [1:0] res_code = '0;

  logic [7:0] cfg_pre_words;
  logic cfg_dc_freeze;
  logic cfg_agc_freeze;
  logic [7:0] cfg_al_skip;
  logic [31:0] cfg_primary_mark;
  logic [31:0] cfg_alternate_mark;
  logic [5:0] cfg_primary_threshold;
  logic [5:0] cfg_alternate_threshold;
  logic [11:0] cfg_search_window;
  logic [15:0] cfg_codeword_length;
  logic [1:0] cfg_zps_skip;
  logic cfg_fit_en;
  logic [15:0] cfg_freq_clamp;
  logic cfg_eq_adapt_taps;
  logic cfg_eq_adapt_target;
  logic cfg_eq_freeze;
  logic cfg_trk_en;
  logic [7:0] cfg_acq_bits;
  logic [4:0] cfg_acq_gear;
  logic [2:0] cfg_acq_comp;
  logic [11:0] cfg_trk_gear;
  logic cfg_ns_freeze;
  logic [3:0] cfg_ns_var_shift;
  logic [3:0] cfg_ns_snr_margin;
  logic cfg_ta_en;
  logic [8:0] cfg_ta_threshold;
  logic [9:0] cfg_ta_hangover;

  logic [27:0] zone_vga_init;
  logic [27:0] zone_offset_init;
  logic [63:0] zone_dc_fine;
  logic [63:0] zone_freq_init;
  logic [3:0] zone_freq_learned;
  logic [63:0] zone_freq_prog;
  logic [19:0] zone_eq_tap_shift;
  logic [19:0] zone_eq_target_shift;
  logic [11:0] zone_ns_fine_step;
  logic [11:0] zone_ns_coarse_step;
  logic [3:0] zone_ns_coarse;
  logic [11:0] zone_ns_epoch;
  logic [767:0] zone_taps;
  logic [31:0] zone_g1;
  logic [31:0] zone_g2;
  logic [319:0] zone_np_p1;
  logic [319:0] zone_np_p2;
  logic [223:0] zone_np_var;
  logic [31:0] zone_asym;
  logic [63:0] zone_agc_ref;
  logic [19:0] zone_dc_pre_shift;
  logic [19:0] zone_dc_dd_shift;
  logic [19:0] zone_agc_pre_shift;
  logic [19:0] zone_agc_dd_shift;
  logic [19:0] zone_acq_kp1;
  logic [19:0] zone_acq_kp2;
  logic [19:0] zone_acq_ki1;
  logic [19:0] zone_acq_ki2;
  logic [35:0] zone_trk_kp1;
  logic [35:0] zone_trk_kp2;
  logic [35:0] zone_trk_ki1;
  logic [35:0] zone_trk_ki2;

  logic wb_fe_valid = 0;
  logic [2:0] wb_fe_seq = '0;
  logic [6:0] wb_fe_vga = '0;
  logic [6:0] wb_fe_offset = '0;
  logic [15:0] wb_fe_dc_fine = '0;
  logic wb_tr_valid = 0;
  logic [2:0] wb_tr_seq = '0;
  logic [15:0] wb_tr_freq = '0;
  logic wb_eq_valid = 0;
  logic [2:0] wb_eq_seq = '0;
  logic [191:0] wb_eq_taps = '0;
  logic [7:0] wb_eq_g1 = '0;
  logic [7:0] wb_eq_g2 = '0;
  logic wb_ns_valid = 0;
  logic [2:0] wb_ns_seq = '0;
  logic [79:0] wb_ns_p1 = '0;
  logic [79:0] wb_ns_p2 = '0;
  logic [55:0] wb_ns_var = '0;
  logic wb_ns_reused = 0;

  logic [26:0] evt = '0;
  logic ns_stat_valid = 0;
  logic [2:0] ns_stat_seq = '0;
  logic [1:0] ns_stat_zone = '0;
  logic [15:0] ns_stat_snr = '0;
  logic [16:0] ns_stat_bits = '0;
  logic [191:0] ns_stat_mse = '0;
  logic st_fit_valid = 1'b0;
  logic [15:0] st_fit_freq = '0;
  logic [7:0] evt_llr_drop_tag = '0;
  logic [7:0] evt_pool_tag = '0;

  // event bits in IRQ_RAW order; sources 0 to 3 come from res_*
  localparam int IRQ_SECTOR = 0;
  localparam int IRQ_SYNC_MISS = 1;
  localparam int IRQ_ABORT = 2;
  localparam int IRQ_ABORT_EARLY = 3;
  localparam int IRQ_ALTERNATE = 4;
  localparam int IRQ_AL_OVERFLOW = 5;
  localparam int IRQ_LLR_OVERFLOW = 6;
  localparam int IRQ_LLR_DROP = 7;
  localparam int IRQ_POOL_EXHAUSTED = 8;
  localparam int IRQ_ADC_GAP = 9;
  localparam int IRQ_EQ_SATURATION = 10;
  localparam int IRQ_EXT_DROP = 11;
  localparam int IRQ_EXT_LENGTH = 12;
  localparam int IRQ_WB_OVERRUN = 13;
  localparam int IRQ_SEQ_OVERRUN = 14;
  localparam int IRQ_FREQ_SAT = 15;
  localparam int IRQ_PHASE_SAT = 16;
  localparam int IRQ_REPLAY_DONE = 17;
  localparam int IRQ_SLOT_LOST = 18;
  localparam int IRQ_NOT_REPLAYABLE = 19;
  localparam int IRQ_TA = 20;
  localparam int IRQ_NS_DONE = 21;
  localparam int IRQ_NS_DISCARD = 22;
  localparam int IRQ_TR_FIT_CLAMP = 23;
  localparam int IRQ_TR_WB_CLAMP = 24;
  localparam int IRQ_EQ_ADAPT_LIMIT = 25;
  localparam int IRQ_NS_WITHHELD = 26;
  localparam int IRQ_SOURCES = 27;
  localparam logic [31:0] IRQ_ALL = 32'h07ff_ffff;

  wrc_regs dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_apb_paddr            (paddr),
      .s_apb_psel             (psel),
      .s_apb_penable          (penable),
      .s_apb_pwrite           (pwrite),
      .s_apb_pwdata           (pwdata),
      .s_apb_pstrb            (pstrb),
      .s_apb_pprot            (pprot),
      .s_apb_pready           (pready),
      .s_apb_prdata           (prdata),
      .s_apb_pslverr          (pslverr),
      .irq                    (irq),
      .sos_pulse              (sos_pulse),
      .sos_zone               (sos_zone),
      .sos_seq                (sos_seq),
      .res_valid              (res_valid),
      .res_seq                (res_seq),
      .res_code               (res_code),
      .cfg_pre_words          (cfg_pre_words),
      .cfg_dc_freeze          (cfg_dc_freeze),
      .cfg_agc_freeze         (cfg_agc_freeze),
      .cfg_al_skip            (cfg_al_skip),
      .cfg_primary_mark       (cfg_primary_mark),
      .cfg_alternate_mark     (cfg_alternate_mark),
      .cfg_primary_threshold  (cfg_primary_threshold),
      .cfg_alternate_threshold(cfg_alternate_threshold),
      .cfg_search_window      (cfg_search_window),
      .cfg_codeword_length    (cfg_codeword_length),
      .cfg_zps_skip           (cfg_zps_skip),
      .cfg_fit_en             (cfg_fit_en),
      .cfg_freq_clamp         (cfg_freq_clamp),
      .cfg_trk_en             (cfg_trk_en),
      .cfg_acq_bits           (cfg_acq_bits),
      .cfg_acq_gear           (cfg_acq_gear),
      .cfg_acq_comp           (cfg_acq_comp),
      .cfg_trk_gear           (cfg_trk_gear),
      .cfg_ns_freeze          (cfg_ns_freeze),
      .cfg_ns_var_shift       (cfg_ns_var_shift),
      .cfg_ns_snr_margin      (cfg_ns_snr_margin),
      .cfg_ta_en              (cfg_ta_en),
      .cfg_ta_threshold       (cfg_ta_threshold),
      .cfg_ta_hangover        (cfg_ta_hangover),
      .cfg_eq_adapt_taps      (cfg_eq_adapt_taps),
      .cfg_eq_adapt_target    (cfg_eq_adapt_target),
      .cfg_eq_freeze          (cfg_eq_freeze),
      .zone_vga_init          (zone_vga_init),
      .zone_offset_init       (zone_offset_init),
      .zone_dc_fine           (zone_dc_fine),
      .zone_freq_init         (zone_freq_init),
      .zone_freq_learned      (zone_freq_learned),
      .zone_freq_prog         (zone_freq_prog),
      .zone_taps              (zone_taps),
      .zone_g1                (zone_g1),
      .zone_g2                (zone_g2),
      .zone_np_p1             (zone_np_p1),
      .zone_np_p2             (zone_np_p2),
      .zone_np_var            (zone_np_var),
      .zone_asym              (zone_asym),
      .zone_agc_ref           (zone_agc_ref),
      .zone_dc_pre_shift      (zone_dc_pre_shift),
      .zone_dc_dd_shift       (zone_dc_dd_shift),
      .zone_agc_pre_shift     (zone_agc_pre_shift),
      .zone_agc_dd_shift      (zone_agc_dd_shift),
      .zone_acq_kp1           (zone_acq_kp1),
      .zone_acq_kp2           (zone_acq_kp2),
      .zone_acq_ki1           (zone_acq_ki1),
      .zone_acq_ki2           (zone_acq_ki2),
      .zone_trk_kp1           (zone_trk_kp1),
      .zone_trk_kp2           (zone_trk_kp2),
      .zone_trk_ki1           (zone_trk_ki1),
      .zone_trk_ki2           (zone_trk_ki2),
      .zone_eq_tap_shift      (zone_eq_tap_shift),
      .zone_eq_target_shift   (zone_eq_target_shift),
      .zone_ns_fine_step      (zone_ns_fine_step),
      .zone_ns_coarse_step    (zone_ns_coarse_step),
      .zone_ns_coarse         (zone_ns_coarse),
      .zone_ns_epoch          (zone_ns_epoch),
      .wb_fe_valid            (wb_fe_valid),
      .wb_fe_seq              (wb_fe_seq),
      .wb_fe_vga              (wb_fe_vga),
      .wb_fe_offset           (wb_fe_offset),
      .wb_fe_dc_fine          (wb_fe_dc_fine),
      .wb_tr_valid            (wb_tr_valid),
      .wb_tr_seq              (wb_tr_seq),
      .wb_tr_freq             (wb_tr_freq),
      .wb_eq_valid            (wb_eq_valid),
      .wb_eq_seq              (wb_eq_seq),
      .wb_eq_taps             (wb_eq_taps),
      .wb_eq_g1               (wb_eq_g1),
      .wb_eq_g2               (wb_eq_g2),
      .wb_ns_valid            (wb_ns_valid),
      .wb_ns_seq              (wb_ns_seq),
      .wb_ns_p1               (wb_ns_p1),
      .wb_ns_p2               (wb_ns_p2),
      .wb_ns_var              (wb_ns_var),
      .wb_ns_reused           (wb_ns_reused),
      .ns_stat_valid          (ns_stat_valid),
      .ns_stat_seq            (ns_stat_seq),
      .ns_stat_zone           (ns_stat_zone),
      .ns_stat_snr            (ns_stat_snr),
      .ns_stat_bits           (ns_stat_bits),
      .ns_stat_mse            (ns_stat_mse),
      .evt_adc_gap            (evt[IRQ_ADC_GAP]),
      .evt_freq_sat           (evt[IRQ_FREQ_SAT]),
      .evt_phase_sat          (evt[IRQ_PHASE_SAT]),
      .evt_al_overflow        (evt[IRQ_AL_OVERFLOW]),
      .evt_eq_saturation      (evt[IRQ_EQ_SATURATION]),
      .evt_alternate          (evt[IRQ_ALTERNATE]),
      .evt_llr_overflow       (evt[IRQ_LLR_OVERFLOW]),
      .evt_llr_drop           (evt[IRQ_LLR_DROP]),
      .evt_llr_drop_tag       (evt_llr_drop_tag),
      .evt_pool_exhausted     (evt[IRQ_POOL_EXHAUSTED]),
      .evt_pool_tag           (evt_pool_tag),
      .evt_ext_drop           (evt[IRQ_EXT_DROP]),
      .evt_ext_length         (evt[IRQ_EXT_LENGTH]),
      .evt_ta                 (evt[IRQ_TA]),
      .evt_ns_done            (evt[IRQ_NS_DONE]),
      .evt_ns_discard         (evt[IRQ_NS_DISCARD]),
      .evt_ns_withheld        (evt[IRQ_NS_WITHHELD]),
      .evt_ext_drop_tag       (8'd0),
      .evt_ext_length_tag     (8'd0),
      .evt_replay_start       (1'b0),
      .evt_replay_tag         (8'd0),
      .evt_replay_done        (evt[IRQ_REPLAY_DONE]),
      .evt_slot_lost          (evt[IRQ_SLOT_LOST]),
      .evt_not_replayable     ({1'b0, evt[IRQ_NOT_REPLAYABLE]}),
      .rp_slot_state          (6'd0),
      .rp_slot_locked         (3'd0),
      .rp_slot_reserved       (3'd0),
      .rp_slot_age            (6'd0),
      .rp_slot_tag            (24'd0),
      .evt_fit_clamp          (evt[IRQ_TR_FIT_CLAMP]),
      .evt_wb_clamp           (evt[IRQ_TR_WB_CLAMP]),
      .evt_eq_adapt_limit     (evt[IRQ_EQ_ADAPT_LIMIT]),
      .st_fit_valid           (st_fit_valid),
      .st_fit_freq            (st_fit_freq)
  );

  // expected register contents, by address
  int errors = 0;
  int checks = 0;
  int reg_count;
  int reg_address[$];
  int reg_access[$];
  int reg_reset[$];
  int reg_mask[$];
  string reg_names[$];
  logic [31:0] model[int];
  bit known[int];

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic expect_equal(string what, logic [31:0] seen, logic [31:0] expected);
    checks++;
    if (seen !== expected)
      fail($sformatf("%s: read 0x%08h, expected 0x%08h", what, seen, expected));
  endtask

  // apb master: setup at a falling edge, access at the next, then wait for pready
  time release_time = -1;
  int  last_waits;

  task automatic apb(input bit write, input int address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] read_data, output bit error);
    int waits;
    if ($time != release_time) @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = address[11:0];
    pwdata = write ? data : $urandom;
    pstrb = write ? strobe : 4'h0;
    @(negedge clk);
    penable = 1;
    waits   = 0;
    forever begin
      #4;
      if (pready) break;
      @(negedge clk);
      waits++;
      if (waits > 10) begin
        fail($sformatf("no pready at 0x%03h", address));
        break;
      end
    end
    last_waits = waits;
    read_data = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 0;
    penable = 0;
    paddr = $urandom;
    release_time = $time;
  endtask

  task automatic write(input int address, input logic [31:0] data, input logic [3:0] strobe = 4'hf);
    logic [31:0] unused;
    bit error;
    apb(1, address, data, strobe, unused, error);
    checks++;
    if (error) fail($sformatf("write 0x%03h answered pslverr", address));
  endtask

  task automatic read(input int address, output logic [31:0] data);
    bit error;
    apb(0, address, 0, 0, data, error);
    checks++;
    if (error) fail($sformatf("read 0x%03h answered pslverr", address));
  endtask

  task automatic check_read(input int address, input logic [31:0] expected, input string what);
    logic [31:0] data;
    read(address, data);
    expect_equal($sformatf("%s (0x%03h)", what, address), data, expected);
  endtask

  // drive one-cycle inputs from a falling edge
  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
    release_time = -1;
  endtask

  // model of the register file
  function automatic int table_index(int address);
    foreach (reg_address[i]) if (reg_address[i] == address) return i;
    return -1;
  endfunction

  // noise gear and epoch of each zone, beside the readable NS_RECORDS
  bit ns_written[4];
  int ns_epoch[4];

  function automatic int ns_records_of(int zone);
    return (model[A_NS_RECORDS] >> (8 * zone)) & 'hff;
  endfunction

  function automatic void ns_records_set(int zone, int value);
    model[A_NS_RECORDS] = (model[A_NS_RECORDS] & ~('hff << (8 * zone))) | (value << (8 * zone));
  endfunction

  function automatic void model_reset();
    foreach (reg_address[i]) model[reg_address[i]] = reg_reset[i];
    for (int z = 0; z < 4; z++) begin
      ns_written[z] = 0;
      ns_epoch[z] = 0;
    end
  endfunction

  task automatic check_all(string label);
    int errors_at_start = errors;
    foreach (reg_address[i]) begin
      logic [31:0] data;
      if (reg_access[i] == ACC_WO) continue;
      read(reg_address[i], data);
      expect_equal($sformatf("%s %s", label, reg_names[i]), data, model[reg_address[i]]);
    end
    $display("check: %s, %0d registers read, %0d mismatches", label, reg_count,
             errors - errors_at_start);
  endtask

  // zone outputs against the live bank of the model, layouts from the unit chapters
  task automatic check_zone_outputs(string label);
    int errors_at_start = errors;
    for (int z = 0; z < 4; z++) begin
      expect_equal($sformatf("%s zone_vga_init %0d", label, z), 32'(zone_vga_init[7*z+:7]),
                   model[live(z, O_VGA_INIT)] & 'h7f);
      expect_equal($sformatf("%s zone_offset_init %0d", label, z), 32'(zone_offset_init[7*z+:7]),
                   model[live(z, O_OFFSET_INIT)] & 'h7f);
      expect_equal($sformatf("%s zone_dc_fine %0d", label, z), 32'(zone_dc_fine[16*z+:16]),
                   model[live(z, O_DC_FINE)] & 'hffff);
      expect_equal($sformatf("%s zone_asym %0d", label, z), 32'(zone_asym[8*z+:8]), model[live(
                   z, O_ASYM)] & 'hff);
      expect_equal($sformatf("%s zone_agc_ref %0d", label, z), 32'(zone_agc_ref[16*z+:16]),
                   model[live(z, O_AGC_REF)] & 'hffff);
      expect_equal($sformatf("%s zone_loop_shifts %0d", label, z), {
                   3'b0,
                   zone_agc_dd_shift[5*z+:5],
                   3'b0,
                   zone_agc_pre_shift[5*z+:5],
                   3'b0,
                   zone_dc_dd_shift[5*z+:5],
                   3'b0,
                   zone_dc_pre_shift[5*z+:5]
                   }, model[live(z, O_LOOP_SHIFT)]);
      expect_equal($sformatf("%s zone_freq_init %0d", label, z), {
                   15'd0, zone_freq_learned[z], zone_freq_init[16*z+:16]},
                   model[live(z, O_FREQ_INIT)]);
      expect_equal($sformatf("%s zone_freq_prog %0d", label, z), 32'(zone_freq_prog[16*z+:16]),
                   model[live(z, O_FREQ_PROG)]);
      expect_equal($sformatf("%s zone_eq shifts %0d", label, z), {
                   19'd0, zone_eq_target_shift[5*z+:5], 3'b0, zone_eq_tap_shift[5*z+:5]},
                   model[live(z, O_EQ_STEP)]);
      expect_equal($sformatf("%s zone_acq shifts %0d", label, z), {
                   3'b0,
                   zone_acq_ki2[5*z+:5],
                   3'b0,
                   zone_acq_ki1[5*z+:5],
                   3'b0,
                   zone_acq_kp2[5*z+:5],
                   3'b0,
                   zone_acq_kp1[5*z+:5]
                   }, model[live(z, O_ACQ_SHIFT)]);
      expect_equal($sformatf("%s zone_trk_kp %0d", label, z), {
                   7'b0, zone_trk_kp2[9*z+:9], 7'b0, zone_trk_kp1[9*z+:9]}, model[live(z, O_TRK_KP
                   )]);
      expect_equal($sformatf("%s zone_trk_ki %0d", label, z), {
                   7'b0, zone_trk_ki2[9*z+:9], 7'b0, zone_trk_ki1[9*z+:9]}, model[live(z, O_TRK_KI
                   )]);
      for (int j = 0; j < 16; j++)
      expect_equal($sformatf("%s zone_taps %0d tap %0d", label, z, j),
                   32'(zone_taps[12*(16*z+j)+:12]), model[live(z, O_TAP0+4*j)] & 'hfff);
      expect_equal($sformatf("%s zone_g1/g2 %0d", label, z), {
                   16'd0, zone_g2[8*z+:8], zone_g1[8*z+:8]}, model[live(z, O_TARGET)]);
      for (int c = 0; c < 8; c++) begin
        expect_equal($sformatf("%s zone_np_p1/p2 %0d pattern %0d", label, z, c), {
                     6'd0, zone_np_p2[10*(8*z+c)+:10], 6'd0, zone_np_p1[10*(8*z+c)+:10]},
                     model[live(z, O_NP_PRED0+4*c)]);
        expect_equal($sformatf("%s zone_np_var %0d pattern %0d", label, z, c),
                     32'(zone_np_var[7*(8*z+c)+:7]), (model[live(z, O_NP_VAR0+4*(c/4)
                     )] >> (8 * (c % 4))) & 'h7f);
      end
    end
    for (int z = 0; z < 4; z++) begin
      logic [31:0] gear = model[live(z, O_NS_GEAR)];
      expect_equal($sformatf("%s zone_ns_fine_step %0d", label, z), 32'(zone_ns_fine_step[3*z+:3]),
                   gear & 'h7);
      expect_equal($sformatf("%s zone_ns_coarse_step %0d", label, z),
                   32'(zone_ns_coarse_step[3*z+:3]), (gear >> 8) & 'h7);
      expect_equal($sformatf("%s zone_ns_coarse %0d", label, z), 32'(zone_ns_coarse[z]),
                   32'(ns_records_of(z) < ((gear >> 16) & 'hff)));
      expect_equal($sformatf("%s zone_ns_epoch %0d", label, z), 32'(zone_ns_epoch[3*z+:3]),
                   ns_epoch[z] & 7);
    end
    if (errors != errors_at_start)
      $display("check: %s zone outputs, %0d mismatches", label, errors - errors_at_start);
  endtask

  task automatic check_cfg_outputs(string label);
    expect_equal({label, " cfg_pre_words"}, 32'(cfg_pre_words), model['h020] & 'hff);
    expect_equal({label, " cfg_dc_freeze"}, 32'(cfg_dc_freeze), (model['h020] >> 8) & 1);
    expect_equal({label, " cfg_agc_freeze"}, 32'(cfg_agc_freeze), (model['h020] >> 9) & 1);
    expect_equal({label, " cfg_al_skip"}, 32'(cfg_al_skip), model['h024] & 'hff);
    expect_equal({label, " cfg_primary_mark"}, cfg_primary_mark, model['h040]);
    expect_equal({label, " cfg_alternate_mark"}, cfg_alternate_mark, model['h044]);
    expect_equal({label, " cfg_primary_threshold"}, 32'(cfg_primary_threshold),
                 model['h048] & 'h3f);
    expect_equal({label, " cfg_alternate_threshold"}, 32'(cfg_alternate_threshold),
                 (model['h048] >> 8) & 'h3f);
    expect_equal({label, " cfg_search_window"}, 32'(cfg_search_window), model['h04c] & 'hfff);
    expect_equal({label, " cfg_codeword_length"}, 32'(cfg_codeword_length), model['h050] & 'hffff);
    expect_equal({label, " timing controls"}, {
                 25'd0, cfg_trk_en, 1'b0, cfg_fit_en, 2'b0, cfg_zps_skip},
                 model['h030]);
    expect_equal({label, " cfg_freq_clamp"}, 32'(cfg_freq_clamp), model['h060]);
    expect_equal({label, " equalizer controls"}, {
                 29'd0, cfg_eq_freeze, cfg_eq_adapt_target, cfg_eq_adapt_taps}, model['h070]);
    expect_equal({label, " timing acquisition"}, {
                 13'd0, cfg_acq_comp, 3'd0, cfg_acq_gear, cfg_acq_bits}, model['h034]);
    expect_equal({label, " cfg_trk_gear"}, 32'(cfg_trk_gear), model['h038]);
    expect_equal({label, " noise statistics controls"}, {
                 4'd0, cfg_ns_snr_margin, 4'd0, cfg_ns_var_shift, 15'd0, cfg_ns_freeze},
                 model['h080]);
    expect_equal({label, " asperity controls"}, {
                 6'd0, cfg_ta_hangover, 3'd0, cfg_ta_threshold, 3'd0, cfg_ta_en}, model['h084]);
  endtask

  // write-back records: random values, placed into the model on request
  typedef struct {
    logic [6:0]   vga;
    logic [6:0]   offset;
    logic [15:0]  dc_fine;
    logic [15:0]  freq;
    logic [191:0] taps;
    logic [7:0]   g1;
    logic [7:0]   g2;
    logic [79:0]  p1;
    logic [79:0]  p2;
    logic [55:0]  variance;
  } record_t;

  function automatic record_t random_record();
    record_t r;
    r.vga = $urandom;
    r.offset = $urandom;
    r.dc_fine = $urandom;
    r.freq = $urandom;
    for (int i = 0; i < 6; i++) r.taps[32*i+:32] = $urandom;
    r.g1 = $urandom;
    r.g2 = $urandom;
    r.p1 = {$urandom, $urandom, $urandom};
    r.p2 = {$urandom, $urandom, $urandom};
    r.variance = {$urandom, $urandom};
    return r;
  endfunction

  function automatic void model_apply(int unit, int zone, record_t r);
    case (unit)
      0: begin
        model[live(zone, O_VGA_INIT)] = r.vga;
        model[live(zone, O_OFFSET_INIT)] = r.offset;
        model[live(zone, O_DC_FINE)] = r.dc_fine;
      end
      1: model[live(zone, O_FREQ_INIT)] = {15'd0, 1'b1, r.freq};
      2: begin
        for (int j = 0; j < 16; j++) model[live(zone, O_TAP0+4*j)] = r.taps[12*j+:12];
        model[live(zone, O_TARGET)] = {16'd0, r.g2, r.g1};
      end
      default: begin
        if (ns_records_of(zone) < 255) ns_records_set(zone, ns_records_of(zone) + 1);
        for (int c = 0; c < 8; c++)
        model[live(zone, O_NP_PRED0+4*c)] = {6'd0, r.p2[10*c+:10], 6'd0, r.p1[10*c+:10]};
        for (int k = 0; k < 2; k++) begin
          logic [31:0] word = '0;
          for (int b = 0; b < 4; b++) word[8*b+:7] = r.variance[7*(4*k+b)+:7];
          model[live(zone, O_NP_VAR0+4*k)] = word;
        end
      end
    endcase
  endfunction

  `include "tb_regs_tests.svh"

endmodule
