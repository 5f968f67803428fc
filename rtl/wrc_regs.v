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
    output wire [ 2:0] cfg_ns_pred_step,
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

    // noise statistics report
    input wire         ns_stat_valid,
    input wire [  2:0] ns_stat_seq,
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
    input wire       evt_fit_clamp,
    input wire       evt_wb_clamp,
    input wire       evt_eq_adapt_limit,

    // timing recovery fit status
    input wire        st_fit_valid,
    input wire [15:0] st_fit_freq
);

  `include "wrc_regs_global_fields.vh"

  localparam ZONES = 4;
  localparam [31:0] ID_VALUE = 32'h5752_4302;

  // regions, paddr[11:8]
  localparam [3:0] REGION_GLOBAL = 4'h0;
  localparam [3:0] REGION_STATUS = 4'h1;

  // special global words
  localparam [5:0] WORD_ID = 6'd0;
  localparam [5:0] WORD_ZONE_UPDATE = 6'd3;
  localparam [5:0] WORD_ZONE_GEN = 6'd4;

  // status words
  localparam [5:0] WORD_IRQ_RAW = 6'd0;
  localparam [5:0] WORD_IRQ_MASK = 6'd1;
  localparam [5:0] WORD_IRQ_STATUS = 6'd2;
  localparam [5:0] WORD_LAST_RESULT = 6'd3;
  localparam [5:0] WORD_DROP_TAGS = 6'd4;
  localparam [5:0] WORD_COUNT_CLEAR = 6'd5;
  localparam [5:0] WORD_COUNT_FIRST = 6'd8;
  localparam [5:0] WORD_COUNT_LAST = 6'd12;
  localparam [5:0] WORD_NS_SNR = 6'd24;
  localparam [5:0] WORD_NS_BITS = 6'd25;
  localparam [5:0] WORD_TA_COUNT = 6'd26;
  localparam [5:0] WORD_NS_MSE_FIRST = 6'd32;
  localparam [5:0] WORD_NS_MSE_LAST = 6'd39;
  localparam PATTERNS = 8;
  localparam MSE_W = 24;
  localparam [31:0] MSE_STRIDE = MSE_W;
  localparam [5:0] WORD_RP_SLOTS = 6'd16;
  localparam [5:0] WORD_RP_SLOT_TAGS = 6'd17;
  localparam [5:0] WORD_RP_EXT_TAGS = 6'd18;
  localparam [5:0] WORD_RP_COUNT_CLEAR = 6'd19;
  localparam [5:0] WORD_RP_COUNT_FIRST = 6'd20;
  localparam [5:0] WORD_RP_COUNT_LAST = 6'd23;
  localparam [5:0] WORD_TR_LAST_FIT = 6'd48;

  // interrupt sources
  localparam IRQ_SECTOR = 0;
  localparam IRQ_SYNC_MISS = 1;
  localparam IRQ_ABORT = 2;
  localparam IRQ_ABORT_EARLY = 3;
  localparam IRQ_ALTERNATE = 4;
  localparam IRQ_AL_OVERFLOW = 5;
  localparam IRQ_LLR_OVERFLOW = 6;
  localparam IRQ_LLR_DROP = 7;
  localparam IRQ_POOL_EXHAUSTED = 8;
  localparam IRQ_ADC_GAP = 9;
  localparam IRQ_EQ_SATURATION = 10;
  localparam IRQ_EXT_DROP = 11;
  localparam IRQ_EXT_LENGTH = 12;
  localparam IRQ_WB_OVERRUN = 13;
  localparam IRQ_SEQ_OVERRUN = 14;
  localparam IRQ_FREQ_SAT = 15;
  localparam IRQ_PHASE_SAT = 16;
  localparam IRQ_REPLAY_DONE = 17;
  localparam IRQ_SLOT_LOST = 18;
  localparam IRQ_NOT_REPLAYABLE = 19;
  localparam IRQ_TA = 20;
  localparam IRQ_NS_DONE = 21;
  localparam IRQ_NS_DISCARD = 22;
  localparam IRQ_TR_FIT_CLAMP = 23;
  localparam IRQ_TR_WB_CLAMP = 24;
  localparam IRQ_EQ_ADAPT_LIMIT = 25;
  localparam IRQ_BITS = 26;
  localparam [IRQ_BITS-1:0] IRQ_DEFINED = 26'h3ff_ffff;

  // counters
  localparam COUNT_SECTOR = 0;
  localparam COUNT_SYNC_MISS = 1;
  localparam COUNT_ABORT = 2;
  localparam COUNT_LLR_OVERFLOW = 3;
  localparam COUNT_AL_OVERFLOW = 4;
  localparam COUNTERS = 5;

  // replay counters
  localparam RP_COUNT_REPLAY = 0;
  localparam RP_COUNT_EXT_DROP = 1;
  localparam RP_COUNT_EXT_LENGTH = 2;
  localparam RP_COUNT_NOT_REPLAYABLE = 3;
  localparam RP_COUNTERS = 4;

  localparam [1:0] RES_SYNC_MISS = 2'd1;
  localparam [1:0] RES_ABORT = 2'd2;
  localparam [1:0] RES_ABORT_EARLY = 2'd3;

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

  // apb phases
  reg captured_reg;
  reg error_reg;
  reg ready_reg;
  reg slverr_reg;
  reg [REG_W-1:0] rdata_reg;

  wire capture = s_apb_psel && !captured_reg;
  wire access_done = s_apb_psel && s_apb_penable && captured_reg;
  wire write_now = rst_n && access_done && s_apb_pwrite && !error_reg;

  assign s_apb_pready  = ready_reg;
  assign s_apb_pslverr = slverr_reg;
  assign s_apb_prdata  = rdata_reg;

  // address decode
  wire [3:0] region = s_apb_paddr[11:8];
  wire [5:0] word = s_apb_paddr[7:2];
  wire aligned = (s_apb_paddr[1:0] == 2'b00);
  wire in_global = aligned && (region == REGION_GLOBAL);
  wire in_status = aligned && (region == REGION_STATUS);
  wire in_staging = aligned && (s_apb_paddr[11:10] == 2'b01);
  wire in_live = aligned && (s_apb_paddr[11:10] == 2'b10);
  wire [1:0] bank_zone = s_apb_paddr[9:8];

  wire [REG_W-1:0] strobe_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  // only the low bits of the write-one registers exist
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REG_W-1:0] set_bits = s_apb_pwdata & strobe_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  wire global_field_hit = GLOBAL_WORDS[word];
  wire global_ro = (word == WORD_ID) || (word == WORD_ZONE_GEN);
  wire global_defined = global_field_hit || global_ro || (word == WORD_ZONE_UPDATE);
  wire status_ro = (word == WORD_IRQ_STATUS) || (word == WORD_LAST_RESULT) ||
      (word == WORD_DROP_TAGS) || (word == WORD_TR_LAST_FIT) ||
      ((word >= WORD_COUNT_FIRST) && (word <= WORD_COUNT_LAST)) ||
      (word == WORD_NS_SNR) || (word == WORD_NS_BITS) || (word == WORD_TA_COUNT) ||
      ((word >= WORD_NS_MSE_FIRST) && (word <= WORD_NS_MSE_LAST)) ||
      (word == WORD_RP_SLOTS) || (word == WORD_RP_SLOT_TAGS) || (word == WORD_RP_EXT_TAGS) ||
      ((word >= WORD_RP_COUNT_FIRST) && (word <= WORD_RP_COUNT_LAST));
  wire status_defined = status_ro || (word == WORD_IRQ_RAW) || (word == WORD_IRQ_MASK) ||
      (word == WORD_COUNT_CLEAR) || (word == WORD_RP_COUNT_CLEAR);
  wire bank_defined;

  wire defined = (in_global && global_defined) || (in_status && status_defined) ||
      ((in_staging || in_live) && bank_defined);
  wire read_only = (in_global && global_ro) || (in_status && status_ro) || in_live;
  wire access_error = !defined || (s_apb_pwrite && read_only);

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
  assign cfg_ns_pred_step = global_reg[global_field_lsb(GF_NS_PRED_STEP)+:3];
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
  wire [REG_W-1:0] bank_rdata;
  wire evt_wb_overrun;
  wire evt_seq_overrun;

  wrc_regs_zones u_zones (
      .clk               (clk),
      .rst_n             (rst_n),
      .sos_pulse         (sos_pulse),
      .sos_zone          (sos_zone),
      .sos_seq           (sos_seq),
      .res_valid         (res_valid),
      .res_seq           (res_seq),
      .res_code          (res_code),
      .wb_enable         (wb_enable),
      .update_request    (update_request),
      .update_pending    (update_pending),
      .zone_gen          (zone_gen),
      .stage_write       (write_now && in_staging),
      .stage_zone        (bank_zone),
      .stage_word        (word),
      .stage_wdata       (s_apb_pwdata),
      .stage_wmask       (strobe_mask),
      .read_live         (in_live),
      .read_zone         (bank_zone),
      .read_word         (word),
      .read_data         (bank_rdata),
      .read_defined      (bank_defined),
      .wb_fe_valid       (wb_fe_valid),
      .wb_fe_seq         (wb_fe_seq),
      .wb_fe_vga         (wb_fe_vga),
      .wb_fe_offset      (wb_fe_offset),
      .wb_fe_dc_fine     (wb_fe_dc_fine),
      .wb_tr_valid       (wb_tr_valid),
      .wb_tr_seq         (wb_tr_seq),
      .wb_tr_freq        (wb_tr_freq),
      .wb_eq_valid       (wb_eq_valid),
      .wb_eq_seq         (wb_eq_seq),
      .wb_eq_taps        (wb_eq_taps),
      .wb_eq_g1          (wb_eq_g1),
      .wb_eq_g2          (wb_eq_g2),
      .wb_ns_valid       (wb_ns_valid),
      .wb_ns_seq         (wb_ns_seq),
      .wb_ns_p1          (wb_ns_p1),
      .wb_ns_p2          (wb_ns_p2),
      .wb_ns_var         (wb_ns_var),
      .zone_vga_init     (zone_vga_init),
      .zone_offset_init  (zone_offset_init),
      .zone_dc_fine      (zone_dc_fine),
      .zone_freq_init    (zone_freq_init),
      .zone_freq_learned (zone_freq_learned),
      .zone_freq_prog    (zone_freq_prog),
      .zone_taps         (zone_taps),
      .zone_g1           (zone_g1),
      .zone_g2           (zone_g2),
      .zone_np_p1        (zone_np_p1),
      .zone_np_p2        (zone_np_p2),
      .zone_np_var       (zone_np_var),
      .zone_asym         (zone_asym),
      .zone_agc_ref      (zone_agc_ref),
      .zone_dc_pre_shift (zone_dc_pre_shift),
      .zone_dc_dd_shift  (zone_dc_dd_shift),
      .zone_agc_pre_shift(zone_agc_pre_shift),
      .zone_agc_dd_shift (zone_agc_dd_shift),
      .zone_acq_kp1      (zone_acq_kp1),
      .zone_acq_kp2      (zone_acq_kp2),
      .zone_acq_ki1      (zone_acq_ki1),
      .zone_acq_ki2      (zone_acq_ki2),
      .zone_trk_kp1      (zone_trk_kp1),
      .zone_trk_kp2      (zone_trk_kp2),
      .zone_trk_ki1      (zone_trk_ki1),
      .zone_trk_ki2      (zone_trk_ki2),
      .zone_eq_tap_shift (zone_eq_tap_shift),
      .zone_eq_target_shift(zone_eq_target_shift),
      .evt_wb_overrun    (evt_wb_overrun),
      .evt_seq_overrun   (evt_seq_overrun)
  );

  // interrupt status
  reg irq_reg;
  reg [IRQ_BITS-1:0] irq_raw_reg;
  reg [IRQ_BITS-1:0] irq_mask_reg;
  reg [IRQ_BITS-1:0] events;
  reg [8:0] last_result_reg;
  reg [7:0] drop_tag_reg;
  reg [7:0] pool_tag_reg;
  reg [7:0] ext_drop_tag_reg;
  reg [7:0] ext_length_tag_reg;
  reg [7:0] replay_tag_reg;
  reg [16:0] last_fit_reg;

  always @(*) begin
    events = {IRQ_BITS{1'b0}};
    events[IRQ_SECTOR] = res_valid;
    events[IRQ_SYNC_MISS] = res_valid && (res_code == RES_SYNC_MISS);
    events[IRQ_ABORT] = res_valid && (res_code == RES_ABORT);
    events[IRQ_ABORT_EARLY] = res_valid && (res_code == RES_ABORT_EARLY);
    events[IRQ_ALTERNATE] = evt_alternate;
    events[IRQ_AL_OVERFLOW] = evt_al_overflow;
    events[IRQ_LLR_OVERFLOW] = evt_llr_overflow;
    events[IRQ_LLR_DROP] = evt_llr_drop;
    events[IRQ_POOL_EXHAUSTED] = evt_pool_exhausted;
    events[IRQ_ADC_GAP] = evt_adc_gap;
    events[IRQ_EQ_SATURATION] = evt_eq_saturation;
    events[IRQ_EXT_DROP] = evt_ext_drop;
    events[IRQ_EXT_LENGTH] = evt_ext_length;
    events[IRQ_WB_OVERRUN] = evt_wb_overrun;
    events[IRQ_SEQ_OVERRUN] = evt_seq_overrun;
    events[IRQ_FREQ_SAT] = evt_freq_sat;
    events[IRQ_PHASE_SAT] = evt_phase_sat;
    events[IRQ_TA] = evt_ta;
    events[IRQ_NS_DONE] = evt_ns_done;
    events[IRQ_NS_DISCARD] = evt_ns_discard;
    events[IRQ_REPLAY_DONE] = evt_replay_done;
    events[IRQ_SLOT_LOST] = evt_slot_lost;
    events[IRQ_NOT_REPLAYABLE] = |evt_not_replayable;
    events[IRQ_TR_FIT_CLAMP] = evt_fit_clamp;
    events[IRQ_TR_WB_CLAMP] = evt_wb_clamp;
    events[IRQ_EQ_ADAPT_LIMIT] = evt_eq_adapt_limit;
  end

  wire status_write = write_now && in_status;
  wire [IRQ_BITS-1:0] irq_clear =
      (status_write && (word == WORD_IRQ_RAW)) ? set_bits[IRQ_BITS-1:0] : {IRQ_BITS{1'b0}};
  wire [IRQ_BITS-1:0] mask_strobe =
      (status_write && (word == WORD_IRQ_MASK)) ? (strobe_mask[IRQ_BITS-1:0] & IRQ_DEFINED) :
      {IRQ_BITS{1'b0}};

  wire [IRQ_BITS-1:0] irq_raw_next = (irq_raw_reg & ~irq_clear) | events;
  wire [IRQ_BITS-1:0] irq_mask_next =
      (irq_mask_reg & ~mask_strobe) | (s_apb_pwdata[IRQ_BITS-1:0] & mask_strobe);

  // an event wins over a clear in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_reg <= 1'b0;
      irq_raw_reg <= {IRQ_BITS{1'b0}};
      irq_mask_reg <= {IRQ_BITS{1'b0}};
      last_result_reg <= 9'd0;
      drop_tag_reg <= 8'd0;
      pool_tag_reg <= 8'd0;
      ext_drop_tag_reg <= 8'd0;
      ext_length_tag_reg <= 8'd0;
      replay_tag_reg <= 8'd0;
      last_fit_reg <= 17'd0;
    end else begin
      if (evt_ext_drop) begin
        ext_drop_tag_reg <= evt_ext_drop_tag;
      end
      if (evt_ext_length) begin
        ext_length_tag_reg <= evt_ext_length_tag;
      end
      if (evt_replay_start) begin
        replay_tag_reg <= evt_replay_tag;
      end
      irq_reg <= |(irq_raw_next & irq_mask_next);
      irq_raw_reg <= irq_raw_next;
      irq_mask_reg <= irq_mask_next;
      if (res_valid) begin
        last_result_reg <= {1'b1, 2'b00, res_code, 1'b0, res_seq};
      end
      if (evt_llr_drop) begin
        drop_tag_reg <= evt_llr_drop_tag;
      end
      if (evt_pool_exhausted) begin
        pool_tag_reg <= evt_pool_tag;
      end
      if (st_fit_valid) begin
        last_fit_reg <= {1'b1, st_fit_freq};
      end
    end
  end

  assign irq = irq_reg;

  // noise statistics report and asperity count
  reg [              24:0] ns_snr_reg;
  reg [              16:0] ns_bits_reg;
  reg [PATTERNS*MSE_W-1:0] ns_mse_reg;
  reg [              31:0] ta_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ns_snr_reg   <= 25'd0;
      ns_bits_reg  <= 17'd0;
      ns_mse_reg   <= {(PATTERNS * MSE_W) {1'b0}};
      ta_count_reg <= 32'd0;
    end else begin
      if (ns_stat_valid) begin
        ns_snr_reg  <= {1'b1, 5'd0, ns_stat_seq, ns_stat_snr};
        ns_bits_reg <= ns_stat_bits;
        ns_mse_reg  <= ns_stat_mse;
      end
      ta_count_reg <= ta_count_reg + {31'd0, evt_ta};
    end
  end

  // counters
  reg [31:0] count_reg[0:COUNTERS-1];
  reg count_step[0:COUNTERS-1];
  wire [COUNTERS-1:0] count_clear =
      (status_write && (word == WORD_COUNT_CLEAR)) ? set_bits[COUNTERS-1:0] : {COUNTERS{1'b0}};

  always @(*) begin
    count_step[COUNT_SECTOR] = sos_pulse;
    count_step[COUNT_SYNC_MISS] = events[IRQ_SYNC_MISS];
    count_step[COUNT_ABORT] = events[IRQ_ABORT] || events[IRQ_ABORT_EARLY];
    count_step[COUNT_LLR_OVERFLOW] = evt_llr_overflow;
    count_step[COUNT_AL_OVERFLOW] = evt_al_overflow;
  end

  // a cleared counter still counts the event of the clearing cycle
  always @(posedge clk) begin : p_counters
    integer index;
    for (index = 0; index < COUNTERS; index = index + 1) begin
      if (!rst_n) begin
        count_reg[index] <= 32'd0;
      end else begin
        count_reg[index] <= (count_clear[index] ? 32'd0 : count_reg[index]) +
            {31'd0, count_step[index]};
      end
    end
  end

  // replay counters
  reg [31:0] rp_count_reg[0:RP_COUNTERS-1];
  reg [1:0] rp_count_step[0:RP_COUNTERS-1];
  wire [RP_COUNTERS-1:0] rp_count_clear =
      (status_write && (word == WORD_RP_COUNT_CLEAR)) ? set_bits[RP_COUNTERS-1:0] :
      {RP_COUNTERS{1'b0}};

  always @(*) begin
    rp_count_step[RP_COUNT_REPLAY] = {1'b0, evt_replay_done};
    rp_count_step[RP_COUNT_EXT_DROP] = {1'b0, evt_ext_drop};
    rp_count_step[RP_COUNT_EXT_LENGTH] = {1'b0, evt_ext_length};
    rp_count_step[RP_COUNT_NOT_REPLAYABLE] = evt_not_replayable;
  end

  always @(posedge clk) begin : p_rp_counters
    integer index;
    for (index = 0; index < RP_COUNTERS; index = index + 1) begin
      if (!rst_n) begin
        rp_count_reg[index] <= 32'd0;
      end else begin
        rp_count_reg[index] <= (rp_count_clear[index] ? 32'd0 : rp_count_reg[index]) +
            {30'd0, rp_count_step[index]};
      end
    end
  end

  // slot table view
  wire [REG_W-1:0] rp_slots_word;
  genvar slot_view;
  generate
    for (slot_view = 0; slot_view < 3; slot_view = slot_view + 1) begin : g_rp_slots
      assign rp_slots_word[8*slot_view+:8] = {
        2'b00,
        rp_slot_age[2*slot_view+:2],
        rp_slot_reserved[slot_view],
        rp_slot_locked[slot_view],
        rp_slot_state[2*slot_view+:2]
      };
    end
  endgenerate
  assign rp_slots_word[31:24] = 8'd0;

  // read data
  reg [REG_W-1:0] global_rdata;
  reg [REG_W-1:0] status_rdata;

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

  always @(*) begin
    status_rdata = {REG_W{1'b0}};
    case (word)
      WORD_IRQ_RAW: status_rdata[IRQ_BITS-1:0] = irq_raw_reg;
      WORD_IRQ_MASK: status_rdata[IRQ_BITS-1:0] = irq_mask_reg;
      WORD_IRQ_STATUS: status_rdata[IRQ_BITS-1:0] = irq_raw_reg & irq_mask_reg;
      WORD_LAST_RESULT: status_rdata[8:0] = last_result_reg;
      WORD_DROP_TAGS: status_rdata[15:0] = {pool_tag_reg, drop_tag_reg};
      WORD_NS_SNR: status_rdata[24:0] = ns_snr_reg;
      WORD_NS_BITS: status_rdata[16:0] = ns_bits_reg;
      WORD_TA_COUNT: status_rdata = ta_count_reg;
      WORD_RP_SLOTS: status_rdata = rp_slots_word;
      WORD_RP_SLOT_TAGS: status_rdata[23:0] = rp_slot_tag;
      WORD_RP_EXT_TAGS: status_rdata[23:0] = {replay_tag_reg, ext_length_tag_reg, ext_drop_tag_reg};
      WORD_TR_LAST_FIT: status_rdata = {last_fit_reg[16], 15'd0, last_fit_reg[15:0]};
      default: begin
        if ((word >= WORD_COUNT_FIRST) && (word <= WORD_COUNT_LAST)) begin
          status_rdata = count_reg[word[2:0]];
        end
        if ((word >= WORD_NS_MSE_FIRST) && (word <= WORD_NS_MSE_LAST)) begin
          status_rdata[MSE_W-1:0] = ns_mse_reg[{29'd0, word[2:0]}*MSE_STRIDE+:MSE_W];
        end
        if ((word >= WORD_RP_COUNT_FIRST) && (word <= WORD_RP_COUNT_LAST)) begin
          status_rdata = rp_count_reg[word[1:0]];
        end
      end
    endcase
  end

  wire [REG_W-1:0] read_value = (s_apb_pwrite || access_error) ? {REG_W{1'b0}} :
      in_global ? global_rdata : in_status ? status_rdata : bank_rdata;

  // read data and response are taken in the setup phase
  always @(posedge clk) begin
    if (!rst_n) begin
      captured_reg <= 1'b0;
      error_reg <= 1'b0;
      rdata_reg <= {REG_W{1'b0}};
    end else if (capture) begin
      captured_reg <= 1'b1;
      error_reg <= access_error;
      rdata_reg <= read_value;
    end else if (access_done || !s_apb_psel) begin
      captured_reg <= 1'b0;
    end
  end

  // ready for the cycle after the setup phase, which the protocol makes the access phase
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg  <= 1'b0;
      slverr_reg <= 1'b0;
    end else begin
      ready_reg  <= capture;
      slverr_reg <= capture && access_error;
    end
  end

endmodule
