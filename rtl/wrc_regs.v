module wrc_regs (
    input wire clk,
    input wire rst_n,

    // apb4 slave
    input  wire [11:0] s_apb_paddr,
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    // pprot is accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr,

    output wire irq,

    // sector start and result
    input wire       sos_pulse,
    input wire [1:0] sos_zone,
    input wire [2:0] sos_seq,
    input wire       res_valid,
    input wire [2:0] res_seq,
    input wire [1:0] res_code,

    // global settings
    output wire [ 7:0] cfg_pre_words,
    output wire        cfg_dc_freeze,
    output wire        cfg_agc_freeze,
    output wire [ 7:0] cfg_al_skip,
    output wire [31:0] cfg_primary_mark,
    output wire [31:0] cfg_alternate_mark,
    output wire [ 5:0] cfg_primary_threshold,
    output wire [ 5:0] cfg_alternate_threshold,
    output wire [11:0] cfg_search_window,
    output wire [15:0] cfg_codeword_length,
    output wire [ 1:0] cfg_zps_skip,
    output wire        cfg_fit_en,
    output wire [15:0] cfg_freq_clamp,
    output wire        cfg_trk_en,
    output wire [ 7:0] cfg_acq_bits,
    output wire [ 4:0] cfg_acq_gear,
    output wire [ 2:0] cfg_acq_comp,
    output wire [11:0] cfg_trk_gear,
    output wire        cfg_ns_freeze,
    output wire [ 3:0] cfg_ns_var_shift,
    output wire [ 3:0] cfg_ns_snr_margin,
    output wire        cfg_ta_en,
    output wire [ 8:0] cfg_ta_threshold,
    output wire [ 9:0] cfg_ta_hangover,
    output wire        cfg_eq_adapt_taps,
    output wire        cfg_eq_adapt_target,
    output wire        cfg_eq_freeze,

    // zone settings, four zones side by side
    output wire [ 27:0] zone_vga_init,
    output wire [ 27:0] zone_offset_init,
    output wire [ 63:0] zone_dc_fine,
    output wire [ 63:0] zone_freq_init,
    output wire [  3:0] zone_freq_learned,
    output wire [ 63:0] zone_freq_prog,
    output wire [767:0] zone_taps,
    output wire [ 31:0] zone_g1,
    output wire [ 31:0] zone_g2,
    output wire [319:0] zone_np_p1,
    output wire [319:0] zone_np_p2,
    output wire [223:0] zone_np_var,
    output wire [ 31:0] zone_asym,
    output wire [ 63:0] zone_agc_ref,
    output wire [ 19:0] zone_dc_pre_shift,
    output wire [ 19:0] zone_dc_dd_shift,
    output wire [ 19:0] zone_agc_pre_shift,
    output wire [ 19:0] zone_agc_dd_shift,
    output wire [ 19:0] zone_acq_kp1,
    output wire [ 19:0] zone_acq_kp2,
    output wire [ 19:0] zone_acq_ki1,
    output wire [ 19:0] zone_acq_ki2,
    output wire [ 35:0] zone_trk_kp1,
    output wire [ 35:0] zone_trk_kp2,
    output wire [ 35:0] zone_trk_ki1,
    output wire [ 35:0] zone_trk_ki2,
    output wire [ 19:0] zone_eq_tap_shift,
    output wire [ 19:0] zone_eq_target_shift,
    output wire [ 11:0] zone_ns_fine_step,
    output wire [ 11:0] zone_ns_coarse_step,
    output wire [  3:0] zone_ns_coarse,
    output wire [ 11:0] zone_ns_epoch,

    // write-back records
    input wire         wb_fe_valid,
    input wire [  2:0] wb_fe_seq,
    input wire [  6:0] wb_fe_vga,
    input wire [  6:0] wb_fe_offset,
    input wire [ 15:0] wb_fe_dc_fine,
    input wire         wb_tr_valid,
    input wire [  2:0] wb_tr_seq,
    input wire [ 15:0] wb_tr_freq,
    input wire         wb_eq_valid,
    input wire [  2:0] wb_eq_seq,
    input wire [191:0] wb_eq_taps,
    input wire [  7:0] wb_eq_g1,
    input wire [  7:0] wb_eq_g2,
    input wire         wb_ns_valid,
    input wire [  2:0] wb_ns_seq,
    input wire [ 79:0] wb_ns_p1,
    input wire [ 79:0] wb_ns_p2,
    input wire [ 55:0] wb_ns_var,
    // the noise record of the reported sector was dropped because a later start took its seq
    input wire         wb_ns_reused,

    // noise statistics report
    input wire         ns_stat_valid,
    input wire [  2:0] ns_stat_seq,
    input wire [  1:0] ns_stat_zone,
    input wire [ 15:0] ns_stat_snr,
    input wire [ 16:0] ns_stat_bits,
    input wire [191:0] ns_stat_mse,

    // status events
    input wire       evt_adc_gap,
    input wire       evt_freq_sat,
    input wire       evt_phase_sat,
    input wire       evt_al_overflow,
    input wire       evt_eq_saturation,
    input wire       evt_alternate,
    input wire       evt_llr_overflow,
    input wire       evt_llr_drop,
    input wire [7:0] evt_llr_drop_tag,
    input wire       evt_pool_exhausted,
    input wire [7:0] evt_pool_tag,
    input wire       evt_ext_drop,
    input wire       evt_ext_length,
    input wire       evt_ta,
    input wire       evt_ns_done,
    input wire       evt_ns_discard,
    input wire       evt_ns_withheld,

    // replay status
    input wire [ 7:0] evt_ext_drop_tag,
    input wire [ 7:0] evt_ext_length_tag,
    input wire        evt_replay_start,
    input wire [ 7:0] evt_replay_tag,
    input wire        evt_replay_done,
    input wire        evt_slot_lost,
    input wire [ 1:0] evt_not_replayable,
    input wire [ 5:0] rp_slot_state,
    input wire [ 2:0] rp_slot_locked,
    input wire [ 2:0] rp_slot_reserved,
    input wire [ 5:0] rp_slot_age,
    input wire [23:0] rp_slot_tag,
    input wire        evt_fit_clamp,
    input wire        evt_wb_clamp,
    input wire        evt_eq_adapt_limit,

    // timing recovery fit status
    input wire        st_fit_valid,
    input wire [15:0] st_fit_freq
);

  `include "wrc_regs_global_fields.vh"

  localparam ZONES = 4;
  localparam [31:0] ID_VALUE = 32'h5752_4303;

  // special global words
  localparam [5:0] WORD_ID = 6'd0;
  localparam [5:0] WORD_ZONE_UPDATE = 6'd3;
  localparam [5:0] WORD_ZONE_GEN = 6'd4;

  function [GLOBAL_BITS-1:0] global_reset_vector;
    input integer fields;
    integer field;
    integer bit_index;
    reg [REG_W-1:0] value;
    begin
      global_reset_vector = {GLOBAL_BITS{1'b0}};
      for (field = 0; field < fields; field = field + 1) begin
        value = global_field_reset(field);
        for (bit_index = 0; bit_index < global_field_width(field); bit_index = bit_index + 1)
        global_reset_vector[global_field_lsb(field)+bit_index] = value[bit_index];
      end
    end
  endfunction

  function [63:0] global_words;
    input integer fields;
    integer field;
    begin
      global_words = 64'd0;
      for (field = 0; field < fields; field = field + 1)
      global_words[global_field_word(field)] = 1'b1;
    end
  endfunction

  localparam [GLOBAL_BITS-1:0] GLOBAL_RESET = global_reset_vector(GLOBAL_FIELDS);
  localparam [63:0] GLOBAL_WORDS = global_words(GLOBAL_FIELDS);

  genvar f;

  // apb slave and address decode
  wire [5:0] word;
  wire [1:0] bank_zone;
  wire in_global;
  wire in_status;
  wire in_staging;
  wire in_live;
  wire write_now;
  wire [REG_W-1:0] strobe_mask;
  // only the low bits of the write-one registers exist
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REG_W-1:0] set_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  wire global_defined;
  wire global_ro;
  reg [REG_W-1:0] global_rdata;
  wire status_defined;
  wire status_ro;
  wire [REG_W-1:0] status_rdata;
  wire bank_defined;
  wire [REG_W-1:0] bank_rdata;

  wrc_regs_apb u_apb (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_pstrb   (s_apb_pstrb),
      .s_apb_pready  (s_apb_pready),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pslverr (s_apb_pslverr),
      .word          (word),
      .bank_zone     (bank_zone),
      .in_global     (in_global),
      .in_status     (in_status),
      .in_staging    (in_staging),
      .in_live       (in_live),
      .write_now     (write_now),
      .strobe_mask   (strobe_mask),
      .set_bits      (set_bits),
      .global_defined(global_defined),
      .global_ro     (global_ro),
      .global_rdata  (global_rdata),
      .status_defined(status_defined),
      .status_ro     (status_ro),
      .status_rdata  (status_rdata),
      .bank_defined  (bank_defined),
      .bank_rdata    (bank_rdata)
  );

  wire global_field_hit = GLOBAL_WORDS[word];
  assign global_ro = (word == WORD_ID) || (word == WORD_ZONE_GEN);
  assign global_defined = global_field_hit || global_ro || (word == WORD_ZONE_UPDATE);

  // global fields
  reg [GLOBAL_BITS-1:0] global_reg;
  wire [GLOBAL_BITS-1:0] global_next;
  wire [GLOBAL_FIELDS*REG_W-1:0] global_placed;
  wire global_write = write_now && in_global;

  generate
    for (f = 0; f < GLOBAL_FIELDS; f = f + 1) begin : g_global
      localparam LSB = global_field_lsb(f);
      localparam WIDTH = global_field_width(f);
      localparam POS = global_field_pos(f);
      localparam [5:0] WORD = global_field_word(f);

      wire hit = global_write && (word == WORD);
      wire [WIDTH-1:0] mask = strobe_mask[POS+:WIDTH];
      wire [WIDTH-1:0] value = global_reg[LSB+:WIDTH];

      assign global_next[LSB+:WIDTH] =
          hit ? ((value & ~mask) | (s_apb_pwdata[POS+:WIDTH] & mask)) : value;

      if (POS > 0) begin : g_low
        assign global_placed[REG_W*f+:POS] = {POS{1'b0}};
      end
      assign global_placed[REG_W*f+POS+:WIDTH] = value;
      if (POS + WIDTH < REG_W) begin : g_high
        assign global_placed[REG_W*f+POS+WIDTH+:REG_W-POS-WIDTH] = {(REG_W - POS - WIDTH) {1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      global_reg <= GLOBAL_RESET;
    end else begin
      global_reg <= global_next;
    end
  end

  assign cfg_pre_words = global_reg[global_field_lsb(GF_PRE_WORDS)+:8];
  assign cfg_dc_freeze = global_reg[global_field_lsb(GF_DC_FREEZE)];
  assign cfg_agc_freeze = global_reg[global_field_lsb(GF_AGC_FREEZE)];
  assign cfg_al_skip = global_reg[global_field_lsb(GF_AL_SKIP)+:8];
  assign cfg_primary_mark = global_reg[global_field_lsb(GF_PRIMARY_MARK)+:32];
  assign cfg_alternate_mark = global_reg[global_field_lsb(GF_ALTERNATE_MARK)+:32];
  assign cfg_primary_threshold = global_reg[global_field_lsb(GF_PRIMARY_THRESHOLD)+:6];
  assign cfg_alternate_threshold = global_reg[global_field_lsb(GF_ALTERNATE_THRESHOLD)+:6];
  assign cfg_search_window = global_reg[global_field_lsb(GF_SEARCH_WINDOW)+:12];
  assign cfg_codeword_length = global_reg[global_field_lsb(GF_CODEWORD_LENGTH)+:16];
  assign cfg_zps_skip = global_reg[global_field_lsb(GF_ZPS_SKIP)+:2];
  assign cfg_fit_en = global_reg[global_field_lsb(GF_FIT_EN)];
  assign cfg_freq_clamp = global_reg[global_field_lsb(GF_FREQ_CLAMP)+:16];
  assign cfg_trk_en = global_reg[global_field_lsb(GF_TRK_EN)];
  assign cfg_acq_bits = global_reg[global_field_lsb(GF_ACQ_BITS)+:8];
  assign cfg_acq_gear = global_reg[global_field_lsb(GF_ACQ_GEAR)+:5];
  assign cfg_acq_comp = global_reg[global_field_lsb(GF_ACQ_COMP)+:3];
  assign cfg_trk_gear = global_reg[global_field_lsb(GF_TRK_GEAR)+:12];
  assign cfg_ns_freeze = global_reg[global_field_lsb(GF_NS_FREEZE)];
  assign cfg_ns_var_shift = global_reg[global_field_lsb(GF_NS_VAR_SHIFT)+:4];
  assign cfg_ns_snr_margin = global_reg[global_field_lsb(GF_NS_SNR_MARGIN)+:4];
  assign cfg_ta_en = global_reg[global_field_lsb(GF_TA_EN)];
  assign cfg_ta_threshold = global_reg[global_field_lsb(GF_TA_THRESHOLD)+:9];
  assign cfg_ta_hangover = global_reg[global_field_lsb(GF_TA_HANGOVER)+:10];
  assign cfg_eq_adapt_taps = global_reg[global_field_lsb(GF_EQ_ADAPT_TAPS)];
  assign cfg_eq_adapt_target = global_reg[global_field_lsb(GF_EQ_ADAPT_TARGET)];
  assign cfg_eq_freeze = global_reg[global_field_lsb(GF_EQ_FREEZE)];

  wire [WB_UNITS-1:0] wb_enable = global_reg[global_field_lsb(GF_WB_ENABLE)+:WB_UNITS];
  wire [ZONES-1:0] update_request =
      (write_now && in_global && (word == WORD_ZONE_UPDATE)) ? set_bits[ZONES-1:0] : {ZONES{1'b0}};

  // zone banks
  wire [ZONES-1:0] update_pending;
  wire [REG_W-1:0] zone_gen;
  wire evt_wb_overrun;
  wire evt_seq_overrun;
  wire [REG_W-1:0] ns_records;

  wrc_regs_zones u_zones (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sos_pulse           (sos_pulse),
      .sos_zone            (sos_zone),
      .sos_seq             (sos_seq),
      .res_valid           (res_valid),
      .res_seq             (res_seq),
      .res_code            (res_code),
      .wb_enable           (wb_enable),
      .update_request      (update_request),
      .update_pending      (update_pending),
      .zone_gen            (zone_gen),
      .stage_write         (write_now && in_staging),
      .stage_zone          (bank_zone),
      .stage_word          (word),
      .stage_wdata         (s_apb_pwdata),
      .stage_wmask         (strobe_mask),
      .read_live           (in_live),
      .read_zone           (bank_zone),
      .read_word           (word),
      .read_data           (bank_rdata),
      .read_defined        (bank_defined),
      .wb_fe_valid         (wb_fe_valid),
      .wb_fe_seq           (wb_fe_seq),
      .wb_fe_vga           (wb_fe_vga),
      .wb_fe_offset        (wb_fe_offset),
      .wb_fe_dc_fine       (wb_fe_dc_fine),
      .wb_tr_valid         (wb_tr_valid),
      .wb_tr_seq           (wb_tr_seq),
      .wb_tr_freq          (wb_tr_freq),
      .wb_eq_valid         (wb_eq_valid),
      .wb_eq_seq           (wb_eq_seq),
      .wb_eq_taps          (wb_eq_taps),
      .wb_eq_g1            (wb_eq_g1),
      .wb_eq_g2            (wb_eq_g2),
      .wb_ns_valid         (wb_ns_valid),
      .wb_ns_seq           (wb_ns_seq),
      .wb_ns_p1            (wb_ns_p1),
      .wb_ns_p2            (wb_ns_p2),
      .wb_ns_var           (wb_ns_var),
      .wb_ns_reused        (wb_ns_reused),
      .zone_vga_init       (zone_vga_init),
      .zone_offset_init    (zone_offset_init),
      .zone_dc_fine        (zone_dc_fine),
      .zone_freq_init      (zone_freq_init),
      .zone_freq_learned   (zone_freq_learned),
      .zone_freq_prog      (zone_freq_prog),
      .zone_taps           (zone_taps),
      .zone_g1             (zone_g1),
      .zone_g2             (zone_g2),
      .zone_np_p1          (zone_np_p1),
      .zone_np_p2          (zone_np_p2),
      .zone_np_var         (zone_np_var),
      .zone_asym           (zone_asym),
      .zone_agc_ref        (zone_agc_ref),
      .zone_dc_pre_shift   (zone_dc_pre_shift),
      .zone_dc_dd_shift    (zone_dc_dd_shift),
      .zone_agc_pre_shift  (zone_agc_pre_shift),
      .zone_agc_dd_shift   (zone_agc_dd_shift),
      .zone_acq_kp1        (zone_acq_kp1),
      .zone_acq_kp2        (zone_acq_kp2),
      .zone_acq_ki1        (zone_acq_ki1),
      .zone_acq_ki2        (zone_acq_ki2),
      .zone_trk_kp1        (zone_trk_kp1),
      .zone_trk_kp2        (zone_trk_kp2),
      .zone_trk_ki1        (zone_trk_ki1),
      .zone_trk_ki2        (zone_trk_ki2),
      .zone_eq_tap_shift   (zone_eq_tap_shift),
      .zone_eq_target_shift(zone_eq_target_shift),
      .zone_ns_fine_step   (zone_ns_fine_step),
      .zone_ns_coarse_step (zone_ns_coarse_step),
      .zone_ns_coarse      (zone_ns_coarse),
      .zone_ns_epoch       (zone_ns_epoch),
      .ns_records          (ns_records),
      .evt_wb_overrun      (evt_wb_overrun),
      .evt_seq_overrun     (evt_seq_overrun)
  );

  // status, interrupts and counters
  wrc_regs_status u_status (
      .clk               (clk),
      .rst_n             (rst_n),
      .word              (word),
      .status_write      (write_now && in_status),
      .strobe_mask       (strobe_mask),
      .set_bits          (set_bits),
      .wdata             (s_apb_pwdata),
      .status_defined    (status_defined),
      .status_ro         (status_ro),
      .status_rdata      (status_rdata),
      .irq               (irq),
      .sos_pulse         (sos_pulse),
      .res_valid         (res_valid),
      .res_seq           (res_seq),
      .res_code          (res_code),
      .ns_stat_valid     (ns_stat_valid),
      .ns_stat_seq       (ns_stat_seq),
      .ns_stat_zone      (ns_stat_zone),
      .ns_stat_snr       (ns_stat_snr),
      .ns_stat_bits      (ns_stat_bits),
      .ns_stat_mse       (ns_stat_mse),
      .ns_records        (ns_records),
      .evt_adc_gap       (evt_adc_gap),
      .evt_freq_sat      (evt_freq_sat),
      .evt_phase_sat     (evt_phase_sat),
      .evt_al_overflow   (evt_al_overflow),
      .evt_eq_saturation (evt_eq_saturation),
      .evt_alternate     (evt_alternate),
      .evt_llr_overflow  (evt_llr_overflow),
      .evt_llr_drop      (evt_llr_drop),
      .evt_llr_drop_tag  (evt_llr_drop_tag),
      .evt_pool_exhausted(evt_pool_exhausted),
      .evt_pool_tag      (evt_pool_tag),
      .evt_ext_drop      (evt_ext_drop),
      .evt_ext_length    (evt_ext_length),
      .evt_ta            (evt_ta),
      .evt_ns_done       (evt_ns_done),
      .evt_ns_discard    (evt_ns_discard),
      .evt_ns_withheld   (evt_ns_withheld),
      .evt_wb_overrun    (evt_wb_overrun),
      .evt_seq_overrun   (evt_seq_overrun),
      .evt_ext_drop_tag  (evt_ext_drop_tag),
      .evt_ext_length_tag(evt_ext_length_tag),
      .evt_replay_start  (evt_replay_start),
      .evt_replay_tag    (evt_replay_tag),
      .evt_replay_done   (evt_replay_done),
      .evt_slot_lost     (evt_slot_lost),
      .evt_not_replayable(evt_not_replayable),
      .rp_slot_state     (rp_slot_state),
      .rp_slot_locked    (rp_slot_locked),
      .rp_slot_reserved  (rp_slot_reserved),
      .rp_slot_age       (rp_slot_age),
      .rp_slot_tag       (rp_slot_tag),
      .evt_fit_clamp     (evt_fit_clamp),
      .evt_wb_clamp      (evt_wb_clamp),
      .evt_eq_adapt_limit(evt_eq_adapt_limit),
      .st_fit_valid      (st_fit_valid),
      .st_fit_freq       (st_fit_freq)
  );

  // global read data
  always @(*) begin : p_global_read
    integer field;
    global_rdata = {REG_W{1'b0}};
    case (word)
      WORD_ID: global_rdata = ID_VALUE;
      WORD_ZONE_UPDATE: global_rdata[ZONES-1:0] = update_pending;
      WORD_ZONE_GEN: global_rdata = zone_gen;
      default: begin
        for (field = 0; field < GLOBAL_FIELDS; field = field + 1) begin
          if (word == global_field_word(field)) begin
            global_rdata = global_rdata | global_placed[REG_W*field+:REG_W];
          end
        end
      end
    endcase
  end

endmodule
