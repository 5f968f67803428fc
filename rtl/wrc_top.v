module wrc_top (
    input  wire        clk,
    input  wire        rst_n,

    // adc
    input  wire        adc_valid,
    input  wire [23:0] adc_data,

    // sector control
    input  wire        read_gate,
    input  wire [7:0]  sector_tag,
    input  wire [1:0]  sector_zone,

    // afe
    output wire [6:0]  afe_vga_code,
    output wire [6:0]  afe_offset_code,

    // line llr stream
    output wire        m_axis_llr_tvalid,
    input  wire        m_axis_llr_tready,
    output wire [31:0] m_axis_llr_tdata,
    output wire [3:0]  m_axis_llr_tkeep,
    output wire        m_axis_llr_tlast,
    output wire [15:0] m_axis_llr_tuser,

    // replay llr stream
    output wire        m_axis_rllr_tvalid,
    input  wire        m_axis_rllr_tready,
    output wire [31:0] m_axis_rllr_tdata,
    output wire [3:0]  m_axis_rllr_tkeep,
    output wire        m_axis_rllr_tlast,
    output wire [15:0] m_axis_rllr_tuser,

    // extrinsic stream
    input  wire        s_axis_ext_tvalid,
    output wire        s_axis_ext_tready,
    input  wire [31:0] s_axis_ext_tdata,
    input  wire [3:0]  s_axis_ext_tkeep,
    input  wire        s_axis_ext_tlast,
    input  wire [15:0] s_axis_ext_tuser,

    // apb4
    input  wire [11:0] s_apb_paddr,
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [31:0] s_apb_pwdata,
    input  wire [3:0]  s_apb_pstrb,
    input  wire [2:0]  s_apb_pprot,
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr,

    output wire        irq
);

`include "wrc_defs.vh"

    // sample path streams
    wire                            fe_valid;
    wire [WRC_LANES*WRC_FE_W-1:0]   fe_data;
    wire [WRC_LANES-1:0]            fe_erase;
    wire [WRC_SB_W-1:0]             fe_sb;
    wire                            fe_afe_step;

    wire                            tr_valid;
    wire [WRC_COUNT_W-1:0]          tr_count;
    wire [WRC_TR_LANES*WRC_TR_W-1:0] tr_data;
    wire [WRC_TR_LANES-1:0]         tr_erase;
    wire [WRC_TR_LANES-1:0]         tr_track;
    wire [WRC_SB_W-1:0]             tr_sb;

    wire                            eq_valid;
    wire [WRC_COUNT_W-1:0]          eq_count;
    wire [WRC_TR_LANES*WRC_EQ_W-1:0] eq_data;
    wire [WRC_TR_LANES-1:0]         eq_dec;
    wire [WRC_SB_W-1:0]             eq_sb;
    wire [WRC_DESC_W-1:0]           eq_desc;

    wire                            al_valid;
    wire [WRC_LANES*WRC_EQ_W-1:0]   al_data;
    wire [WRC_LANES-1:0]            al_dec;
    wire [WRC_SB_W-1:0]             al_sb;
    wire [WRC_DESC_W-1:0]           al_desc;

    // loop errors from the equalizer
    wire        te_valid;
    wire [2:0]  te_seq;
    wire [23:0] te_error;
    wire [2:0]  te_count;
    wire        dd_valid;
    wire [2:0]  dd_seq;
    wire [12:0] dd_dc_error;
    wire [12:0] dd_agc_error;

    wire                            fr_valid;
    wire [WRC_LANES*WRC_EQ_W-1:0]   fr_data;
    wire [WRC_SB_W-1:0]             fr_sb;
    wire [WRC_DESC_W-1:0]           fr_desc;

    // settings, write-back and events
    wire [7:0] cfg_acq_bits;
    wire [2:0] cfg_acq_comp;
    wire [4:0] cfg_acq_gear;
    wire cfg_agc_freeze;
    wire [7:0] cfg_al_skip;
    wire [31:0] cfg_alternate_mark;
    wire [5:0] cfg_alternate_threshold;
    wire [15:0] cfg_codeword_length;
    wire cfg_dc_freeze;
    wire cfg_fit_en;
    wire [15:0] cfg_freq_clamp;
    wire cfg_eq_adapt_taps;
    wire cfg_eq_adapt_target;
    wire cfg_eq_freeze;
    wire [7:0] cfg_pre_words;
    wire [31:0] cfg_primary_mark;
    wire [5:0] cfg_primary_threshold;
    wire [11:0] cfg_search_window;
    wire cfg_trk_en;
    wire [11:0] cfg_trk_gear;
    wire [1:0] cfg_zps_skip;
    wire evt_abort;
    wire evt_abort_early;
    wire evt_adc_gap;
    wire evt_al_overflow;
    wire evt_alternate;
    wire evt_eq_saturation;
    wire evt_eq_adapt_limit;
    wire evt_fit_clamp;
    wire evt_wb_clamp;
    wire st_fit_valid;
    wire [15:0] st_fit_freq;
    wire evt_ext_drop;
    wire [7:0] evt_ext_drop_tag;
    wire evt_ext_length;
    wire [7:0] evt_ext_length_tag;
    wire evt_replay_start;
    wire [7:0] evt_replay_tag;
    wire evt_replay_done;
    wire evt_slot_lost;
    wire [1:0] evt_not_replayable;
    wire [5:0] evt_llr_overflow_take;
    wire evt_freq_sat;
    wire evt_llr_drop;
    wire [7:0] evt_llr_drop_tag;
    wire evt_llr_overflow;
    wire evt_phase_sat;
    wire evt_pool_exhausted;
    wire [7:0] evt_pool_tag;
    wire evt_sync_miss;
    wire [3:0] ns_dec;
    wire ns_first;
    wire [3:0] ns_keep;
    wire ns_last;
    wire [7:0] ns_tag;
    wire ns_valid;
    wire [1:0] res_code;
    wire [2:0] res_seq;
    wire res_valid;
    wire sos_pulse;
    wire [2:0] sos_seq;
    wire [1:0] sos_zone;
    wire [14:0] tr_index;
    wire [39:0] tr_mu;
    wire [7:0] wb_eq_g1;
    wire [7:0] wb_eq_g2;
    wire [2:0] wb_eq_seq;
    wire [191:0] wb_eq_taps;
    wire wb_eq_valid;
    wire [15:0] wb_fe_dc_fine;
    wire [6:0] wb_fe_offset;
    wire [2:0] wb_fe_seq;
    wire wb_fe_valid;
    wire [6:0] wb_fe_vga;
    wire [79:0] wb_ns_p1;
    wire [79:0] wb_ns_p2;
    wire [2:0] wb_ns_seq;
    wire wb_ns_valid;
    wire [55:0] wb_ns_var;
    wire wb_ns_reused;
    wire [15:0] wb_tr_freq;
    wire [2:0] wb_tr_seq;
    wire wb_tr_valid;
    wire [19:0] zone_acq_ki1;
    wire [19:0] zone_acq_ki2;
    wire [19:0] zone_acq_kp1;
    wire [19:0] zone_acq_kp2;
    wire [19:0] zone_agc_dd_shift;
    wire [19:0] zone_agc_pre_shift;
    wire [63:0] zone_agc_ref;
    wire [31:0] zone_asym;
    wire [19:0] zone_dc_dd_shift;
    wire [63:0] zone_dc_fine;
    wire [19:0] zone_dc_pre_shift;
    wire [63:0] zone_freq_init;
    wire [3:0] zone_freq_learned;
    wire [63:0] zone_freq_prog;
    wire [19:0] zone_eq_tap_shift;
    wire [19:0] zone_eq_target_shift;
    wire [31:0] zone_g1;
    wire [31:0] zone_g2;
    wire [319:0] zone_np_p1;
    wire [319:0] zone_np_p2;
    wire [223:0] zone_np_var;
    wire [27:0] zone_offset_init;
    wire [767:0] zone_taps;
    wire [35:0] zone_trk_ki1;
    wire [35:0] zone_trk_ki2;
    wire [35:0] zone_trk_kp1;
    wire [35:0] zone_trk_kp2;
    wire [27:0] zone_vga_init;

    // noise statistics and thermal-asperity detection
    wire cfg_ns_freeze;
    wire [11:0] zone_ns_fine_step;
    wire [11:0] zone_ns_coarse_step;
    wire [3:0] zone_ns_coarse;
    wire [11:0] zone_ns_epoch;
    wire [3:0] cfg_ns_var_shift;
    wire [3:0] cfg_ns_snr_margin;
    wire cfg_ta_en;
    wire [8:0] cfg_ta_threshold;
    wire [9:0] cfg_ta_hangover;
    wire evt_ta;
    wire evt_ns_done;
    wire evt_ns_discard;
    wire evt_ns_withheld;
    wire ns_stat_valid;
    wire [2:0] ns_stat_seq;
    wire [1:0] ns_stat_zone;
    wire [15:0] ns_stat_snr;
    wire [16:0] ns_stat_bits;
    wire [191:0] ns_stat_mse;

    wrc_frontend u_frontend (
        .clk(clk),
        .rst_n(rst_n),
        .adc_valid(adc_valid),
        .adc_data(adc_data),
        .read_gate(read_gate),
        .sector_tag(sector_tag),
        .sector_zone(sector_zone),
        .afe_vga_code(afe_vga_code),
        .afe_offset_code(afe_offset_code),
        .fe_valid(fe_valid),
        .fe_data(fe_data),
        .fe_erase(fe_erase),
        .fe_sb(fe_sb),
        .fe_afe_step(fe_afe_step),
        .dd_valid(dd_valid),
        .dd_seq(dd_seq),
        .dd_dc_error(dd_dc_error),
        .dd_agc_error(dd_agc_error),
        .cfg_dc_freeze(cfg_dc_freeze),
        .cfg_agc_freeze(cfg_agc_freeze),
        .cfg_pre_words(cfg_pre_words),
        .cfg_ta_en(cfg_ta_en),
        .cfg_ta_threshold(cfg_ta_threshold),
        .cfg_ta_hangover(cfg_ta_hangover),
        .zone_vga_init(zone_vga_init),
        .zone_offset_init(zone_offset_init),
        .zone_dc_fine(zone_dc_fine),
        .zone_asym(zone_asym),
        .zone_agc_ref(zone_agc_ref),
        .zone_dc_pre_shift(zone_dc_pre_shift),
        .zone_dc_dd_shift(zone_dc_dd_shift),
        .zone_agc_pre_shift(zone_agc_pre_shift),
        .zone_agc_dd_shift(zone_agc_dd_shift),
        .sos_pulse(sos_pulse),
        .sos_zone(sos_zone),
        .sos_seq(sos_seq),
        .wb_valid(wb_fe_valid),
        .wb_seq(wb_fe_seq),
        .wb_vga(wb_fe_vga),
        .wb_offset(wb_fe_offset),
        .wb_dc_fine(wb_fe_dc_fine),
        .evt_adc_gap(evt_adc_gap),
        .evt_ta(evt_ta)
    );

    wrc_timing u_timing (
        .clk(clk),
        .rst_n(rst_n),
        .fe_valid(fe_valid),
        .fe_data(fe_data),
        .fe_erase(fe_erase),
        .fe_sb(fe_sb),
        .fe_afe_step(fe_afe_step),
        .te_valid(te_valid),
        .te_error(te_error),
        .te_seq(te_seq),
        .tr_valid(tr_valid),
        .tr_count(tr_count),
        .tr_data(tr_data),
        .tr_erase(tr_erase),
        .tr_track(tr_track),
        .tr_sb(tr_sb),
        .tr_index(tr_index),
        .tr_mu(tr_mu),
        .cfg_zps_skip(cfg_zps_skip),
        .cfg_fit_en(cfg_fit_en),
        .cfg_freq_clamp(cfg_freq_clamp),
        .cfg_acq_bits(cfg_acq_bits),
        .cfg_acq_gear(cfg_acq_gear),
        .cfg_acq_comp(cfg_acq_comp),
        .cfg_trk_en(cfg_trk_en),
        .cfg_trk_gear(cfg_trk_gear),
        .zone_freq_init(zone_freq_init),
        .zone_freq_learned(zone_freq_learned),
        .zone_freq_prog(zone_freq_prog),
        .zone_g1(zone_g1),
        .zone_g2(zone_g2),
        .zone_acq_kp1(zone_acq_kp1),
        .zone_acq_kp2(zone_acq_kp2),
        .zone_acq_ki1(zone_acq_ki1),
        .zone_acq_ki2(zone_acq_ki2),
        .zone_trk_kp1(zone_trk_kp1),
        .zone_trk_kp2(zone_trk_kp2),
        .zone_trk_ki1(zone_trk_ki1),
        .zone_trk_ki2(zone_trk_ki2),
        .wb_valid(wb_tr_valid),
        .wb_seq(wb_tr_seq),
        .wb_freq(wb_tr_freq),
        .evt_freq_sat(evt_freq_sat),
        .evt_phase_sat(evt_phase_sat),
        .st_fit_valid(st_fit_valid),
        .st_fit_freq(st_fit_freq),
        .evt_fit_clamp(evt_fit_clamp),
        .evt_wb_clamp(evt_wb_clamp)
    );

    wrc_equalizer u_equalizer (
        .clk(clk),
        .rst_n(rst_n),
        .tr_valid(tr_valid),
        .tr_count(tr_count),
        .tr_data(tr_data),
        .tr_erase(tr_erase),
        .tr_track(tr_track),
        .tr_sb(tr_sb),
        .eq_valid(eq_valid),
        .eq_count(eq_count),
        .eq_data(eq_data),
        .eq_dec(eq_dec),
        .eq_sb(eq_sb),
        .eq_desc(eq_desc),
        .te_valid(te_valid),
        .te_seq(te_seq),
        .te_error(te_error),
        .te_count(te_count),
        .dd_valid(dd_valid),
        .dd_seq(dd_seq),
        .dd_dc_error(dd_dc_error),
        .dd_agc_error(dd_agc_error),
        .zone_taps(zone_taps),
        .zone_g1(zone_g1),
        .zone_g2(zone_g2),
        .zone_eq_tap_shift(zone_eq_tap_shift),
        .zone_eq_target_shift(zone_eq_target_shift),
        .cfg_eq_adapt_taps(cfg_eq_adapt_taps),
        .cfg_eq_adapt_target(cfg_eq_adapt_target),
        .cfg_eq_freeze(cfg_eq_freeze),
        .wb_valid(wb_eq_valid),
        .wb_seq(wb_eq_seq),
        .wb_taps(wb_eq_taps),
        .wb_g1(wb_eq_g1),
        .wb_g2(wb_eq_g2),
        .evt_saturation(evt_eq_saturation),
        .evt_adapt_limit(evt_eq_adapt_limit)
    );

    wrc_aligner u_aligner (
        .clk(clk),
        .rst_n(rst_n),
        .eq_valid(eq_valid),
        .eq_count(eq_count),
        .eq_data(eq_data),
        .eq_dec(eq_dec),
        .eq_sb(eq_sb),
        .eq_desc(eq_desc),
        .al_valid(al_valid),
        .al_data(al_data),
        .al_dec(al_dec),
        .al_sb(al_sb),
        .al_desc(al_desc),
        .cfg_al_skip(cfg_al_skip),
        .evt_overflow(evt_al_overflow)
    );

    wrc_framer u_framer (
        .clk(clk),
        .rst_n(rst_n),
        .al_valid(al_valid),
        .al_data(al_data),
        .al_dec(al_dec),
        .al_sb(al_sb),
        .al_desc(al_desc),
        .fr_valid(fr_valid),
        .fr_data(fr_data),
        .fr_sb(fr_sb),
        .fr_desc(fr_desc),
        .cfg_primary_mark(cfg_primary_mark),
        .cfg_alternate_mark(cfg_alternate_mark),
        .cfg_primary_threshold(cfg_primary_threshold),
        .cfg_alternate_threshold(cfg_alternate_threshold),
        .cfg_search_window(cfg_search_window),
        .cfg_codeword_length(cfg_codeword_length),
        .res_valid(res_valid),
        .res_seq(res_seq),
        .res_code(res_code),
        .evt_sync_miss(evt_sync_miss),
        .evt_abort(evt_abort),
        .evt_abort_early(evt_abort_early),
        .evt_alternate(evt_alternate)
    );

    // replay path: sample buffer, extrinsic input and their links to the bank
    wire snap_valid;
    wire snap_ok;
    wire [3:0] snap_set;
    wire pin_valid;
    wire [3:0] pin_set;
    wire [15:0] unpin_mask;
    wire lookup_valid;
    wire [7:0] lookup_tag;
    wire lookup_hit;
    wire [1:0] lookup_slot;
    wire lookup_refused;
    wire reserve_clear;
    wire lock_valid;
    wire [1:0] lock_slot;
    wire unlock_valid;
    wire [5:0] slot_state;
    wire [2:0] slot_locked;
    wire [2:0] slot_reserved;
    wire [5:0] slot_age;
    wire [23:0] slot_tag;
    wire [47:0] slot_length;
    wire [11:0] slot_start;
    wire [11:0] slot_set;
    wire [2:0] slot_superseded;
    wire [1:0] sb_rd_valid;
    wire [3:0] sb_rd_slot;
    wire [21:0] sb_rd_word;
    wire [1:0] sb_rd_ready;
    wire [1:0] sb_rd_data_valid;
    wire [255:0] sb_rd_data;
    wire rb_valid;
    wire rb_ready;
    wire [1:0] rb_slot;
    wire [10:0] rb_word;
    wire rb_data_valid;
    wire [255:0] rb_data;
    wire [1:0] sb_wr_slot;
    wire [5:0] sb_wr_take;
    wire replay_start;
    wire [1:0] replay_slot;
    wire [7:0] replay_tag;
    wire replay_end;
    wire [10:0] ring_base;
    wire ring_rd_en;
    wire [5:0] ring_rd_entry;
    wire [191:0] ring_rd_data;
    wire [10:0] prior_entries;
    wire prior_full;
    wire prior_done;
    wire prior_length_error;

    wrc_sample_buffer u_sample_buffer (
        .clk(clk),
        .rst_n(rst_n),
        .fr_valid(fr_valid),
        .fr_data(fr_data),
        .fr_sb(fr_sb),
        .fr_desc(fr_desc),
        .snap_valid(snap_valid),
        .snap_ok(snap_ok),
        .snap_set(snap_set),
        .pin_valid(pin_valid),
        .pin_set(pin_set),
        .unpin_mask(unpin_mask),
        .overflow_valid(evt_llr_overflow),
        .overflow_take(evt_llr_overflow_take),
        .lookup_valid(lookup_valid),
        .lookup_tag(lookup_tag),
        .lookup_hit(lookup_hit),
        .lookup_slot(lookup_slot),
        .lookup_refused(lookup_refused),
        .reserve_clear(reserve_clear),
        .lock_valid(lock_valid),
        .lock_slot(lock_slot),
        .unlock_valid(unlock_valid),
        .slot_state(slot_state),
        .slot_locked(slot_locked),
        .slot_reserved(slot_reserved),
        .slot_age(slot_age),
        .slot_tag(slot_tag),
        .slot_length(slot_length),
        .slot_start(slot_start),
        .slot_set(slot_set),
        .slot_superseded(slot_superseded),
        .rd_valid(sb_rd_valid),
        .rd_slot(sb_rd_slot),
        .rd_word(sb_rd_word),
        .rd_ready(sb_rd_ready),
        .rd_data_valid(sb_rd_data_valid),
        .rd_data(sb_rd_data),
        .rb_valid(rb_valid),
        .rb_ready(rb_ready),
        .rb_slot(rb_slot),
        .rb_word(rb_word),
        .rb_data_valid(rb_data_valid),
        .rb_data(rb_data),
        .wr_slot(sb_wr_slot),
        .wr_take(sb_wr_take),
        .evt_slot_lost(evt_slot_lost),
        .evt_not_replayable(evt_not_replayable)
    );

    wrc_detector_bank u_detector_bank (
        .clk(clk),
        .rst_n(rst_n),
        .fr_valid(fr_valid),
        .fr_data(fr_data),
        .fr_sb(fr_sb),
        .fr_desc(fr_desc),
        .sector_take(sb_wr_take),
        .zone_np_p1(zone_np_p1),
        .zone_np_p2(zone_np_p2),
        .zone_np_var(zone_np_var),
        .m_axis_llr_tvalid(m_axis_llr_tvalid),
        .m_axis_llr_tready(m_axis_llr_tready),
        .m_axis_llr_tdata(m_axis_llr_tdata),
        .m_axis_llr_tkeep(m_axis_llr_tkeep),
        .m_axis_llr_tlast(m_axis_llr_tlast),
        .m_axis_llr_tuser(m_axis_llr_tuser),
        .m_axis_rllr_tvalid(m_axis_rllr_tvalid),
        .m_axis_rllr_tready(m_axis_rllr_tready),
        .m_axis_rllr_tdata(m_axis_rllr_tdata),
        .m_axis_rllr_tkeep(m_axis_rllr_tkeep),
        .m_axis_rllr_tlast(m_axis_rllr_tlast),
        .m_axis_rllr_tuser(m_axis_rllr_tuser),
        .ns_valid(ns_valid),
        .ns_dec(ns_dec),
        .ns_keep(ns_keep),
        .ns_first(ns_first),
        .ns_last(ns_last),
        .ns_tag(ns_tag),
        .snap_valid(snap_valid),
        .snap_ok(snap_ok),
        .snap_set(snap_set),
        .pin_valid(pin_valid),
        .pin_set(pin_set),
        .unpin_mask(unpin_mask),
        .slot_length(slot_length),
        .slot_set(slot_set),
        .slot_start(slot_start),
        .sb_rd_valid(sb_rd_valid),
        .sb_rd_slot(sb_rd_slot),
        .sb_rd_word(sb_rd_word),
        .sb_rd_ready(sb_rd_ready),
        .sb_rd_data_valid(sb_rd_data_valid),
        .sb_rd_data(sb_rd_data),
        .replay_start(replay_start),
        .replay_slot(replay_slot),
        .replay_tag(replay_tag),
        .replay_end(replay_end),
        .prior_entries(prior_entries),
        .prior_full(prior_full),
        .prior_done(prior_done),
        .prior_length_error(prior_length_error),
        .ring_base(ring_base),
        .ring_rd_en(ring_rd_en),
        .ring_rd_entry(ring_rd_entry),
        .ring_rd_data(ring_rd_data),
        .evt_llr_overflow(evt_llr_overflow),
        .evt_llr_overflow_take(evt_llr_overflow_take),
        .evt_replay_done(evt_replay_done),
        .evt_llr_drop(evt_llr_drop),
        .evt_llr_drop_tag(evt_llr_drop_tag),
        .evt_pool_exhausted(evt_pool_exhausted),
        .evt_pool_tag(evt_pool_tag)
    );

    wrc_ext_in u_ext_in (
        .clk(clk),
        .rst_n(rst_n),
        .s_axis_ext_tvalid(s_axis_ext_tvalid),
        .s_axis_ext_tready(s_axis_ext_tready),
        .s_axis_ext_tdata(s_axis_ext_tdata),
        .s_axis_ext_tkeep(s_axis_ext_tkeep),
        .s_axis_ext_tlast(s_axis_ext_tlast),
        .s_axis_ext_tuser(s_axis_ext_tuser),
        .lookup_valid(lookup_valid),
        .lookup_tag(lookup_tag),
        .lookup_hit(lookup_hit),
        .lookup_slot(lookup_slot),
        .lookup_refused(lookup_refused),
        .reserve_clear(reserve_clear),
        .lock_valid(lock_valid),
        .lock_slot(lock_slot),
        .unlock_valid(unlock_valid),
        .slot_state(slot_state),
        .slot_length(slot_length),
        .slot_superseded(slot_superseded),
        .replay_start(replay_start),
        .replay_slot(replay_slot),
        .replay_tag(replay_tag),
        .replay_end(replay_end),
        .ring_base(ring_base),
        .ring_rd_en(ring_rd_en),
        .ring_rd_entry(ring_rd_entry),
        .ring_rd_data(ring_rd_data),
        .prior_entries(prior_entries),
        .prior_full(prior_full),
        .prior_done(prior_done),
        .prior_length_error(prior_length_error),
        .evt_ext_drop(evt_ext_drop),
        .evt_ext_drop_tag(evt_ext_drop_tag),
        .evt_ext_length(evt_ext_length),
        .evt_ext_length_tag(evt_ext_length_tag),
        .evt_replay_start(evt_replay_start),
        .evt_replay_tag(evt_replay_tag)
    );

    wrc_regs u_regs (
        .clk(clk),
        .rst_n(rst_n),
        .s_apb_paddr(s_apb_paddr),
        .s_apb_psel(s_apb_psel),
        .s_apb_penable(s_apb_penable),
        .s_apb_pwrite(s_apb_pwrite),
        .s_apb_pwdata(s_apb_pwdata),
        .s_apb_pstrb(s_apb_pstrb),
        .s_apb_pprot(s_apb_pprot),
        .s_apb_pready(s_apb_pready),
        .s_apb_prdata(s_apb_prdata),
        .s_apb_pslverr(s_apb_pslverr),
        .irq(irq),
        .sos_pulse(sos_pulse),
        .sos_zone(sos_zone),
        .sos_seq(sos_seq),
        .res_valid(res_valid),
        .res_seq(res_seq),
        .res_code(res_code),
        .cfg_pre_words(cfg_pre_words),
        .cfg_dc_freeze(cfg_dc_freeze),
        .cfg_agc_freeze(cfg_agc_freeze),
        .cfg_al_skip(cfg_al_skip),
        .cfg_primary_mark(cfg_primary_mark),
        .cfg_alternate_mark(cfg_alternate_mark),
        .cfg_primary_threshold(cfg_primary_threshold),
        .cfg_alternate_threshold(cfg_alternate_threshold),
        .cfg_search_window(cfg_search_window),
        .cfg_codeword_length(cfg_codeword_length),
        .cfg_zps_skip(cfg_zps_skip),
        .cfg_fit_en(cfg_fit_en),
        .cfg_freq_clamp(cfg_freq_clamp),
        .cfg_trk_en(cfg_trk_en),
        .cfg_acq_bits(cfg_acq_bits),
        .cfg_acq_gear(cfg_acq_gear),
        .cfg_acq_comp(cfg_acq_comp),
        .cfg_trk_gear(cfg_trk_gear),
        .cfg_ns_freeze(cfg_ns_freeze),
        .cfg_ns_var_shift(cfg_ns_var_shift),
        .cfg_ns_snr_margin(cfg_ns_snr_margin),
        .cfg_ta_en(cfg_ta_en),
        .cfg_ta_threshold(cfg_ta_threshold),
        .cfg_ta_hangover(cfg_ta_hangover),
        .cfg_eq_adapt_taps(cfg_eq_adapt_taps),
        .cfg_eq_adapt_target(cfg_eq_adapt_target),
        .cfg_eq_freeze(cfg_eq_freeze),
        .zone_vga_init(zone_vga_init),
        .zone_offset_init(zone_offset_init),
        .zone_dc_fine(zone_dc_fine),
        .zone_freq_init(zone_freq_init),
        .zone_freq_learned(zone_freq_learned),
        .zone_freq_prog(zone_freq_prog),
        .zone_taps(zone_taps),
        .zone_g1(zone_g1),
        .zone_g2(zone_g2),
        .zone_np_p1(zone_np_p1),
        .zone_np_p2(zone_np_p2),
        .zone_np_var(zone_np_var),
        .zone_asym(zone_asym),
        .zone_agc_ref(zone_agc_ref),
        .zone_dc_pre_shift(zone_dc_pre_shift),
        .zone_dc_dd_shift(zone_dc_dd_shift),
        .zone_agc_pre_shift(zone_agc_pre_shift),
        .zone_agc_dd_shift(zone_agc_dd_shift),
        .zone_acq_kp1(zone_acq_kp1),
        .zone_acq_kp2(zone_acq_kp2),
        .zone_acq_ki1(zone_acq_ki1),
        .zone_acq_ki2(zone_acq_ki2),
        .zone_trk_kp1(zone_trk_kp1),
        .zone_trk_kp2(zone_trk_kp2),
        .zone_trk_ki1(zone_trk_ki1),
        .zone_trk_ki2(zone_trk_ki2),
        .zone_eq_tap_shift(zone_eq_tap_shift),
        .zone_eq_target_shift(zone_eq_target_shift),
        .zone_ns_fine_step(zone_ns_fine_step),
        .zone_ns_coarse_step(zone_ns_coarse_step),
        .zone_ns_coarse(zone_ns_coarse),
        .zone_ns_epoch(zone_ns_epoch),
        .wb_fe_valid(wb_fe_valid),
        .wb_fe_seq(wb_fe_seq),
        .wb_fe_vga(wb_fe_vga),
        .wb_fe_offset(wb_fe_offset),
        .wb_fe_dc_fine(wb_fe_dc_fine),
        .wb_tr_valid(wb_tr_valid),
        .wb_tr_seq(wb_tr_seq),
        .wb_tr_freq(wb_tr_freq),
        .wb_eq_valid(wb_eq_valid),
        .wb_eq_seq(wb_eq_seq),
        .wb_eq_taps(wb_eq_taps),
        .wb_eq_g1(wb_eq_g1),
        .wb_eq_g2(wb_eq_g2),
        .wb_ns_valid(wb_ns_valid),
        .wb_ns_seq(wb_ns_seq),
        .wb_ns_p1(wb_ns_p1),
        .wb_ns_p2(wb_ns_p2),
        .wb_ns_var(wb_ns_var),
        .wb_ns_reused(wb_ns_reused),
        .ns_stat_valid(ns_stat_valid),
        .ns_stat_seq(ns_stat_seq),
        .ns_stat_zone(ns_stat_zone),
        .ns_stat_snr(ns_stat_snr),
        .ns_stat_bits(ns_stat_bits),
        .ns_stat_mse(ns_stat_mse),
        .evt_adc_gap(evt_adc_gap),
        .evt_freq_sat(evt_freq_sat),
        .evt_phase_sat(evt_phase_sat),
        .evt_al_overflow(evt_al_overflow),
        .evt_eq_saturation(evt_eq_saturation),
        .evt_alternate(evt_alternate),
        .evt_llr_overflow(evt_llr_overflow),
        .evt_llr_drop(evt_llr_drop),
        .evt_llr_drop_tag(evt_llr_drop_tag),
        .evt_pool_exhausted(evt_pool_exhausted),
        .evt_pool_tag(evt_pool_tag),
        .evt_ext_drop(evt_ext_drop),
        .evt_ext_length(evt_ext_length),
        .evt_ta(evt_ta),
        .evt_ns_done(evt_ns_done),
        .evt_ns_discard(evt_ns_discard),
        .evt_ns_withheld(evt_ns_withheld),
        .evt_ext_drop_tag(evt_ext_drop_tag),
        .evt_ext_length_tag(evt_ext_length_tag),
        .evt_replay_start(evt_replay_start),
        .evt_replay_tag(evt_replay_tag),
        .evt_replay_done(evt_replay_done),
        .evt_slot_lost(evt_slot_lost),
        .evt_not_replayable(evt_not_replayable),
        .rp_slot_state(slot_state),
        .rp_slot_locked(slot_locked),
        .rp_slot_reserved(slot_reserved),
        .rp_slot_age(slot_age),
        .rp_slot_tag(slot_tag),
        .evt_fit_clamp(evt_fit_clamp),
        .evt_wb_clamp(evt_wb_clamp),
        .evt_eq_adapt_limit(evt_eq_adapt_limit),
        .st_fit_valid(st_fit_valid),
        .st_fit_freq(st_fit_freq)
    );

    wrc_noise_stats u_noise_stats (
        .clk(clk),
        .rst_n(rst_n),
        .fr_valid(fr_valid),
        .fr_data(fr_data),
        .fr_sb(fr_sb),
        .fr_desc(fr_desc),
        .ns_valid(ns_valid),
        .ns_dec(ns_dec),
        .ns_keep(ns_keep),
        .ns_first(ns_first),
        .ns_last(ns_last),
        .ns_tag(ns_tag),
        .evt_pool_exhausted(evt_pool_exhausted),
        .sos_pulse(sos_pulse),
        .sos_seq(sos_seq),
        .zone_np_p1(zone_np_p1),
        .zone_np_p2(zone_np_p2),
        .zone_np_var(zone_np_var),
        .zone_ns_fine_step(zone_ns_fine_step),
        .zone_ns_coarse_step(zone_ns_coarse_step),
        .zone_ns_coarse(zone_ns_coarse),
        .zone_ns_epoch(zone_ns_epoch),
        .cfg_ns_freeze(cfg_ns_freeze),
        .cfg_ns_var_shift(cfg_ns_var_shift),
        .cfg_ns_snr_margin(cfg_ns_snr_margin),
        .rb_valid(rb_valid),
        .rb_ready(rb_ready),
        .rb_slot(rb_slot),
        .rb_word(rb_word),
        .rb_data_valid(rb_data_valid),
        .rb_data(rb_data),
        .wr_slot(sb_wr_slot),
        .wb_valid(wb_ns_valid),
        .wb_seq(wb_ns_seq),
        .wb_p1(wb_ns_p1),
        .wb_p2(wb_ns_p2),
        .wb_var(wb_ns_var),
        .stat_valid(ns_stat_valid),
        .stat_seq(ns_stat_seq),
        .stat_zone(ns_stat_zone),
        .stat_snr(ns_stat_snr),
        .stat_bits(ns_stat_bits),
        .stat_mse(ns_stat_mse),
        .evt_done(evt_ns_done),
        .evt_discard(evt_ns_discard),
        .evt_withheld(evt_ns_withheld),
        .evt_reused(wb_ns_reused)
    );

    // outputs kept for later units and for the testbench probes
    wire unused_ok;
    assign unused_ok = &{1'b0,
                         te_count,
                         evt_abort,
                         evt_abort_early,
                         evt_sync_miss,
                         tr_index,
                         tr_mu};

endmodule
