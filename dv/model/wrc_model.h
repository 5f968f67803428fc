#ifndef WRC_MODEL_H
#define WRC_MODEL_H

#include <stdint.h>

#include "noise_model.h"

/* same values as the shared verilog header */
#define WRC_LANES 4
#define WRC_TR_LANES 5
#define WRC_ADC_W 6
#define WRC_FE_W 8
#define WRC_TR_W 8
#define WRC_EQ_W 8
#define WRC_LLR_W 6
#define WRC_VGA_W 7
#define WRC_OFFSET_W 7
#define WRC_ERASED (-128)
#define WRC_EQ_MAX 127

#define WRC_TAG_W 8
#define WRC_ZONE_W 2
#define WRC_ZONES 4
#define WRC_SEQ_W 3
#define WRC_MARK_W 32
#define WRC_CW_MAX 36864
#define WRC_CW_MIN 512
#define WRC_HEAD_BITS 32
#define WRC_TAIL_BITS 64
#define WRC_WIN_BITS 512
#define WRC_WARM_BITS 64

#define WRC_SB_SOS 0
#define WRC_SB_EOS 1
#define WRC_SB_HEAD 2
#define WRC_SB_CWS 3
#define WRC_SB_CWE 4
#define WRC_SB_TAIL 5
#define WRC_SB_ABORT 6
#define WRC_SB_LAST_LSB 7
#define WRC_SB_SEQ_LSB 9
#define WRC_SB_ZONE_LSB 12
#define WRC_SB_TAG_LSB 14
#define WRC_SB_W 22

#define WRC_TUSER_TAG_LSB 0
#define WRC_TUSER_ERASE_LSB 8
#define WRC_TUSER_ABORT 12
#define WRC_TUSER_OVERFLOW 13
#define WRC_TUSER_LENERR 14

#define WRC_DESC_G1_LSB 0
#define WRC_DESC_G2_LSB 8
#define WRC_DESC_CWLEN_LSB 16
#define WRC_DESC_STATE_LSB 32
#define WRC_DESC_W 36

/* result codes of a sector at the framer */
#define WRC_RES_HIT 0
#define WRC_RES_MISS 1
#define WRC_RES_ABORT 2
#define WRC_RES_ABORT_EARLY 3

/*
 * One word of an internal stream (fe_, tr_, eq_, al_, fr_). Data are signed
 * lane values, lane 0 the earliest. count is used by tr_ and eq_, dec by eq_
 * and al_, erase by fe_ and tr_ (later an erased sample is -128), track by
 * tr_, desc by eq_, al_ and fr_, afe_step by fe_.
 */
typedef struct {
  int valid;
  int count;
  int data[WRC_TR_LANES];
  int erase[WRC_TR_LANES];
  int dec[WRC_TR_LANES];
  int error[WRC_TR_LANES];
  int track[WRC_TR_LANES];
  uint32_t sb;
  uint64_t desc;
  int afe_step;
} wrc_word_t;

/* one beat of an llr or extrinsic stream */
typedef struct {
  uint32_t data;
  int keep;
  int last;
  int user;
} wrc_beat_t;

static inline uint32_t wrc_field(uint64_t word, int lsb, int width) {
  return (uint32_t)((word >> lsb) & ((1ULL << width) - 1));
}

static inline int wrc_sb_flag(uint32_t sb, int bit) { return (int)((sb >> bit) & 1); }
static inline int wrc_sb_last(uint32_t sb) { return (int)wrc_field(sb, WRC_SB_LAST_LSB, 2); }
static inline int wrc_sb_seq(uint32_t sb) { return (int)wrc_field(sb, WRC_SB_SEQ_LSB, WRC_SEQ_W); }
static inline int wrc_sb_zone(uint32_t sb) { return (int)wrc_field(sb, WRC_SB_ZONE_LSB, WRC_ZONE_W); }
static inline int wrc_sb_tag(uint32_t sb) { return (int)wrc_field(sb, WRC_SB_TAG_LSB, WRC_TAG_W); }

static inline uint32_t wrc_sb_sector(int seq, int zone, int tag) {
  return ((uint32_t)(seq & 7) << WRC_SB_SEQ_LSB) | ((uint32_t)(zone & 3) << WRC_SB_ZONE_LSB) |
         ((uint32_t)(tag & 0xff) << WRC_SB_TAG_LSB);
}

static inline int wrc_signed(uint32_t value, int width) {
  uint32_t sign = 1u << (width - 1);
  value &= (sign << 1) - 1;
  return (int)(value ^ sign) - (int)sign;
}

static inline int wrc_desc_g1(uint64_t desc) { return wrc_signed(wrc_field(desc, WRC_DESC_G1_LSB, 8), 8); }
static inline int wrc_desc_g2(uint64_t desc) { return wrc_signed(wrc_field(desc, WRC_DESC_G2_LSB, 8), 8); }
static inline int wrc_desc_cw_len(uint64_t desc) { return (int)wrc_field(desc, WRC_DESC_CWLEN_LSB, 16); }
static inline int wrc_desc_state(uint64_t desc) { return (int)wrc_field(desc, WRC_DESC_STATE_LSB, 4); }

/* packed lane vectors as they appear on the ports, lane 0 in the low bits */
static inline void wrc_unpack_lanes(uint64_t packed, int lanes, int width, int *out) {
  for (int i = 0; i < lanes; i++) {
    out[i] = wrc_signed((uint32_t)(packed >> (i * width)), width);
  }
}

static inline uint64_t wrc_pack_lanes(const int *in, int lanes, int width) {
  uint64_t packed = 0;
  for (int i = 0; i < lanes; i++) {
    packed |= ((uint64_t)in[i] & ((1ULL << width) - 1)) << (i * width);
  }
  return packed;
}

/* equalizer */
#define WRC_EQ_TAPS 16
#define WRC_EQ_CURSOR 8
#define WRC_EQ_LATENCY 6
#define WRC_EQ_RECORD_LATENCY 8
#define WRC_EQ_TAP_W 12

/* zone fields of the equalizer */
typedef struct {
  int taps[WRC_EQ_TAPS];
  int g1;
  int g2;
  int tap_shift;
  int target_shift;
} wrc_eq_set_t;

/* global fields of the equalizer */
typedef struct {
  int adapt_taps;
  int adapt_target;
  int freeze;
} wrc_eq_cfg_t;

typedef struct {
  int valid;
  int seq;
  wrc_eq_set_t set;         /* taps, g1 and g2 */
} wrc_eq_wb_t;

/* tracking timing error record, to the timing unit */
typedef struct {
  int valid;
  int seq;
  int error;
  int count;
} wrc_te_t;

/* decision-directed dc and agc error record, to the front end */
typedef struct {
  int valid;
  int seq;
  int dc_error;
  int agc_error;
} wrc_dd_t;

typedef struct {
  wrc_word_t word;
  int saturation;
  wrc_te_t te;
  wrc_dd_t dd;
  wrc_eq_wb_t wb;
  int adapt_limit;
} wrc_eq_out_t;

typedef struct wrc_eq_model wrc_eq_model_t;

wrc_eq_model_t *wrc_eq_new(void);
void wrc_eq_free(wrc_eq_model_t *m);
void wrc_eq_reset(wrc_eq_model_t *m);
/* one clock: the tr_ word of this cycle in, the eq_, te_, dd_ and wb_ outputs of this cycle out */
void wrc_eq_step(wrc_eq_model_t *m, const wrc_word_t *tr, const wrc_eq_set_t zone[WRC_ZONES],
                 const wrc_eq_cfg_t *cfg, wrc_eq_out_t *out);
void wrc_eq_set_reset_values(wrc_eq_set_t *set);
/* the outputs of the coming cycle, which depend on no input of that cycle */
void wrc_eq_peek(const wrc_eq_model_t *m, wrc_eq_out_t *out);
/* working codes of the cycle to come */
void wrc_eq_codes(const wrc_eq_model_t *m, wrc_eq_set_t *set);
/* equalized sample and decision of one position, as the chapter states them */
int wrc_eq_filter(const int taps[WRC_EQ_TAPS], const int x[WRC_EQ_TAPS], int *saturated);
int wrc_eq_decide(int y, int d1, int d2, int g1, int g2);

/* framer */
#define WRC_FR_LATENCY 4
#define WRC_FR_RESULT_LATENCY 3

typedef struct {
  uint32_t primary_mark;
  uint32_t alternate_mark;
  int primary_threshold;
  int alternate_threshold;
  int search_window;
  int codeword_length;
} wrc_fr_cfg_t;

typedef struct {
  wrc_word_t word;
  int res_valid;
  int res_seq;
  int res_code;
  int evt_sync_miss;
  int evt_abort;
  int evt_abort_early;
  int evt_alternate;
} wrc_fr_out_t;

typedef struct wrc_fr_model wrc_fr_model_t;

void wrc_fr_cfg_reset_values(wrc_fr_cfg_t *cfg);
wrc_fr_model_t *wrc_fr_new(void);
void wrc_fr_free(wrc_fr_model_t *m);
void wrc_fr_reset(wrc_fr_model_t *m);
/* one clock: the al_ word of this cycle in, the fr_ outputs of this cycle out */
void wrc_fr_step(wrc_fr_model_t *m, const wrc_word_t *al, const wrc_fr_cfg_t *cfg, wrc_fr_out_t *out);
int wrc_fr_codeword_length(int programmed);
/* codeword start c0 of the latest sector with a sync hit, and its seq; -1 before any */
int wrc_fr_last_start(const wrc_fr_model_t *m, int *seq);
/* cycles from the next step until the first queued SOS word leaves, with its tag; -1 when none is queued */
int wrc_fr_sos_due(const wrc_fr_model_t *m, int *tag);

/* aligner */
#define WRC_AL_CAP 256
#define WRC_AL_FLUSH 12
#define WRC_AL_MIN_SKIP 5

typedef struct {
  wrc_word_t word;
  int evt_overflow;
} wrc_al_out_t;

typedef struct wrc_al_model wrc_al_model_t;

wrc_al_model_t *wrc_al_new(void);
void wrc_al_free(wrc_al_model_t *m);
void wrc_al_reset(wrc_al_model_t *m);
/* one clock: the eq_ group of this cycle in, the al_ outputs of this cycle out */
void wrc_al_step(wrc_al_model_t *m, const wrc_word_t *eq, int skip, wrc_al_out_t *out);
int wrc_al_backlog(const wrc_al_model_t *m);

/* front end */

typedef struct {
  int vga_init;
  int offset_init;
  int dc_fine;
  int asym;
  int agc_ref;
  int dc_pre_shift;
  int dc_dd_shift;
  int agc_pre_shift;
  int agc_dd_shift;
} wrc_fe_zone_t;

typedef struct {
  int pre_words;
  int dc_freeze;
  int agc_freeze;
  int ta_en;
  int ta_threshold;
  int ta_hangover;
} wrc_fe_cfg_t;

typedef struct {
  int adc_valid;
  int adc[WRC_LANES];
  int read_gate;
  int tag;
  int zone;
} wrc_adc_in_t;

typedef struct {
  int valid;
  int seq;
  int vga;
  int offset;
  int dc_fine;
} wrc_fe_wb_t;

typedef struct {
  wrc_word_t word;
  int vga_code;
  int offset_code;
  int sos_pulse;
  int sos_zone;
  int sos_seq;
  wrc_fe_wb_t wb;
  int evt_adc_gap;
  int evt_ta;
  int ta_hold;              /* hangover counter above zero: f and g hold */
} wrc_fe_out_t;

typedef struct wrc_fe_model wrc_fe_model_t;

void wrc_fe_zone_reset_values(wrc_fe_zone_t *zone);
void wrc_fe_cfg_reset_values(wrc_fe_cfg_t *cfg);
wrc_fe_model_t *wrc_fe_new(void);
void wrc_fe_free(wrc_fe_model_t *m);
void wrc_fe_reset(wrc_fe_model_t *m);
/*
 * one clock: the adc inputs and dd_ record of this cycle in, the outputs of
 * this cycle out; reset high runs the cycle as one with rst_n low
 */
void wrc_fe_step(wrc_fe_model_t *m, const wrc_adc_in_t *adc, const wrc_dd_t *dd,
                 const wrc_fe_zone_t zone[WRC_ZONES], const wrc_fe_cfg_t *cfg, int reset,
                 wrc_fe_out_t *out);
int wrc_fe_state_f(const wrc_fe_model_t *m);
int wrc_fe_state_g(const wrc_fe_model_t *m);

/* thermal-asperity detector of the front end */
#define WRC_TA_RING 16

typedef struct {
  int sum[WRC_TA_RING];     /* s(c), by word */
  int baseline[WRC_TA_RING];
  int detect[WRC_TA_RING];
  int counter;              /* hangover counter register */
  int counter_before;
} wrc_ta_model_t;

void wrc_ta_reset(wrc_ta_model_t *m);
/* step of cycle u: x holds the codes of word u - 1, the word in s1 */
void wrc_ta_step(wrc_ta_model_t *m, int64_t u, const int x[WRC_LANES], const wrc_fe_cfg_t *cfg);

/* timing recovery */
#define WRC_TR_NCO_DELAY 24
#define WRC_TR_WINDOW 22

typedef struct {
  int freq_init;
  int freq_learned;
  int freq_prog;
  int g1;                   /* the zone's target, for the normalization */
  int g2;
  int acq_kp1;
  int acq_kp2;
  int acq_ki1;
  int acq_ki2;
  int trk_kp1;              /* {m, s} packed as m in 8:5, s in 4:0 */
  int trk_kp2;
  int trk_ki1;
  int trk_ki2;
} wrc_tr_zone_t;

typedef struct {
  int zps_skip;
  int fit_en;
  int freq_clamp;
  int acq_bits;
  int acq_gear;
  int acq_comp;
  int trk_en;
  int trk_gear;
} wrc_tr_cfg_t;

typedef struct {
  int valid;
  int seq;
  int freq;
} wrc_tr_wb_t;

typedef struct {
  wrc_word_t word;
  int index[WRC_TR_LANES];
  int mu[WRC_TR_LANES];
  wrc_tr_wb_t wb;
  int fit_valid;
  int fit_freq;
  int evt_freq_sat;
  int evt_phase_sat;
  int evt_fit_clamp;
  int evt_wb_clamp;
  /* the load of the nco step before, none of them ports */
  int load_valid;
  int load_fit;             /* a first read that uses its fit */
  int load_first_read;
  int load_split;           /* m of its window */
  int load_phase;           /* Zl */
  int load_step;            /* m_s, the last marked block from 1 to 21, or 0 */
  int load_noise;           /* N of its window */
  int load_marks;           /* window blocks with fe_afe_step, block 0 included */
  int load_skip;
} wrc_tr_out_t;

typedef struct wrc_tr_model wrc_tr_model_t;

void wrc_tr_zone_reset_values(wrc_tr_zone_t *zone);
void wrc_tr_cfg_reset_values(wrc_tr_cfg_t *cfg);
wrc_tr_model_t *wrc_tr_new(void);
void wrc_tr_free(wrc_tr_model_t *m);
void wrc_tr_reset(wrc_tr_model_t *m);
/* one clock: the fe_ word and te_ record of this cycle in, the tr_ outputs of this cycle out */
void wrc_tr_step(wrc_tr_model_t *m, const wrc_word_t *fe, const wrc_te_t *te, const wrc_tr_zone_t zone[WRC_ZONES],
                 const wrc_tr_cfg_t *cfg, wrc_tr_out_t *out);
int wrc_tr_interpolate(const int t[4], int mu);
/* angle of (i, q) in 2^-16 turn, with the pre-rotation scale of the chapter */
int wrc_tr_cordic(int i_sum, int q_sum, int scale);
/* frequency fit of a window split at block `split` (0 for none): K(m), S and Ifit0 from the 22 block angles */
int wrc_tr_fit_gain(int split);
int64_t wrc_tr_fit_sum(const int angle[WRC_TR_WINDOW], int split);
int64_t wrc_tr_fit_raw(const int angle[WRC_TR_WINDOW], int split);
/* a window whose N is below the limit is quiet */
#define WRC_TR_QUIET_LIMIT 16384
/* N and m of a window from its block angles, with block i marked in bit i of `marked` */
int wrc_tr_window_noise(const int angle[WRC_TR_WINDOW], uint32_t marked);
int wrc_tr_window_split(const int angle[WRC_TR_WINDOW], uint32_t marked);
/* G(m), and Zl of a window split at m from the phases Za and Zb of its segments */
int wrc_tr_phase_gain(int split);
int wrc_tr_split_phase(int za, int zb, int split);
/* loop state of the cycle the nco handled last, for the timing targets */
int wrc_tr_integrator(const wrc_tr_model_t *m);

/* settings as the units see them, from the register model */
typedef struct {
  wrc_fe_zone_t fe_zone[WRC_ZONES];
  wrc_fe_cfg_t fe;
  wrc_tr_zone_t tr_zone[WRC_ZONES];
  wrc_tr_cfg_t tr;
  int al_skip;
  wrc_eq_set_t eq_zone[WRC_ZONES];
  wrc_eq_cfg_t eq;
  wrc_fr_cfg_t fr;
  wrc_ns_coef_t np_zone[WRC_ZONES];
  wrc_ns_gear_t ns_gear[WRC_ZONES];
  wrc_ns_cfg_t ns;
} wrc_settings_t;

void wrc_settings_reset(wrc_settings_t *settings);

/* closed-loop sample path: afe codes in, every internal stream out */
typedef struct {
  wrc_fe_out_t fe;
  wrc_tr_out_t tr;
  wrc_eq_out_t eq;
  wrc_al_out_t al;
  wrc_fr_out_t fr;
  int adc[WRC_LANES];
} wrc_sp_cycle_t;

typedef struct wrc_sp wrc_sp_t;

/* lsb_per_unit, reset codes and latency as in the afe model */
wrc_sp_t *wrc_sp_new(double lsb_per_unit);
void wrc_sp_free(wrc_sp_t *sp);
/*
 * One clock. analog holds the channel samples of the cycle, which the
 * model's own afe converts with the codes its front end drove eight cycles
 * before. adc_valid, read_gate, tag and zone are the port inputs.
 */
void wrc_sp_step(wrc_sp_t *sp, const double analog[WRC_LANES], const wrc_adc_in_t *ports,
                 const wrc_settings_t *settings, int reset, wrc_sp_cycle_t *out);
/* unit states of the closed loop, for the loop-hold checks */
const wrc_fe_model_t *wrc_sp_fe(const wrc_sp_t *sp);
const wrc_tr_model_t *wrc_sp_tr(const wrc_sp_t *sp);

/* registers, zone banks and write-back */
#define WRC_REG_CTRL 0x008
#define WRC_REG_IRQ_MASK 0x104
#define WRC_REG_STAGING 0x400
#define WRC_REG_LIVE 0x800
#define WRC_REG_BANK_WORDS 64

enum {
  WRC_IRQ_SECTOR,
  WRC_IRQ_SYNC_MISS,
  WRC_IRQ_ABORT,
  WRC_IRQ_ABORT_EARLY,
  WRC_IRQ_ALTERNATE,
  WRC_IRQ_AL_OVERFLOW,
  WRC_IRQ_LLR_OVERFLOW,
  WRC_IRQ_LLR_DROP,
  WRC_IRQ_POOL_EXHAUSTED,
  WRC_IRQ_ADC_GAP,
  WRC_IRQ_EQ_SATURATION,
  WRC_IRQ_EXT_DROP,
  WRC_IRQ_EXT_LENGTH,
  WRC_IRQ_WB_OVERRUN,
  WRC_IRQ_SEQ_OVERRUN,
  WRC_IRQ_FREQ_SAT,
  WRC_IRQ_PHASE_SAT,
  WRC_IRQ_REPLAY_DONE,
  WRC_IRQ_SLOT_LOST,
  WRC_IRQ_NOT_REPLAYABLE,
  WRC_IRQ_TR_FIT_CLAMP = 23,
  WRC_IRQ_TR_WB_CLAMP,
  WRC_IRQ_EQ_ADAPT_LIMIT,
  WRC_IRQ_NS_WITHHELD,
  WRC_IRQ_SOURCES
};

#define WRC_IRQ_TA 20
#define WRC_IRQ_NS_DONE 21
#define WRC_IRQ_NS_DISCARD 22
#define WRC_IRQ_BITS 0x07ffffffu

/* the sample-path events and records of one cycle */
typedef struct {
  int sos_pulse;
  int sos_zone;
  int sos_seq;
  int res_valid;
  int res_seq;
  int res_code;
  uint32_t events;          /* one bit per irq source, results excluded */
  int fit_valid;            /* first-read fit of the timing unit */
  int fit_freq;
  wrc_fe_wb_t fe;
  wrc_tr_wb_t tr;
  wrc_eq_wb_t eq;
  wrc_ns_wb_t ns;
  int ns_reused;            /* the noise statistics dropped a record whose seq a later start took */
  wrc_ns_stat_t ns_stat;
} wrc_regs_in_t;

typedef struct {
  int valid;                /* a transfer completes in this cycle */
  int write;
  int addr;
  uint32_t wdata;
  int strb;
  uint32_t rdata;           /* model's answer */
  int error;
  uint32_t unknown;         /* read bits the model cannot predict */
} wrc_apb_t;

typedef struct wrc_regs_model wrc_regs_model_t;

wrc_regs_model_t *wrc_regs_new(void);
void wrc_regs_free(wrc_regs_model_t *m);
void wrc_regs_reset(wrc_regs_model_t *m);
/* settings the units see in the current cycle */
void wrc_regs_settings(const wrc_regs_model_t *m, wrc_settings_t *settings);
int wrc_regs_irq(const wrc_regs_model_t *m, int *known);
/*
 * One clock. setup is a setup phase seen in this cycle (its read value is
 * taken now), access an access phase (answered now, written at the end).
 */
void wrc_regs_step(wrc_regs_model_t *m, const wrc_apb_t *setup, wrc_apb_t *access, const wrc_regs_in_t *in);
/* listed registers, for sweeps: address, access type and reset value */
int wrc_regs_list(int index, int *addr, int *access, uint32_t *reset, uint32_t *mask);
enum { WRC_ACCESS_RW, WRC_ACCESS_RO, WRC_ACCESS_W1C, WRC_ACCESS_W1S, WRC_ACCESS_WO };
uint32_t wrc_regs_peek(const wrc_regs_model_t *m, int addr);

/* noise statistics */
typedef struct {
  int valid;
  int dec;
  int keep;
  int first;
  int last;
} wrc_ns_beat_t;

typedef struct {
  wrc_ns_wb_t wb;
  wrc_ns_stat_t stat;
  int evt_done;
  int evt_discard;
  int evt_withheld;
  int evt_reused;           /* the record was dropped because a later sector start took its seq */
  int withheld;             /* a record was due and held back; not a port */
  int fresh;                /* the zone's estimate of an earlier epoch would have withheld it; not a port */
  int coarse;               /* the sector committed in its zone's coarse gear; not a port */
  int lost;                 /* discarded because a later sector overwrote its slot; not a port */
  int lost_unwritten;       /* lost, although the later sector had not written the word the beat needed; not a port */
} wrc_ns_out_t;

typedef struct wrc_ns_model wrc_ns_model_t;

wrc_ns_model_t *wrc_ns_new(void);
void wrc_ns_free(wrc_ns_model_t *m);
void wrc_ns_reset(wrc_ns_model_t *m);
/* one clock: the fr_ word, ns_ beat and pool event of this cycle in, the outputs of this cycle out */
void wrc_ns_step(wrc_ns_model_t *m, const wrc_word_t *fr, const wrc_ns_beat_t *beat, int pool_event,
                 const wrc_ns_coef_t zone[WRC_ZONES], const wrc_ns_gear_t gear[WRC_ZONES], const wrc_ns_cfg_t *cfg,
                 int reset, wrc_ns_out_t *out);
const char *wrc_ns_error(const wrc_ns_model_t *m);
/* the sample-buffer slot of the sector whose sos word is on fr_ in the next step, or -1 */
void wrc_ns_slot(wrc_ns_model_t *m, int slot);
/* the count of sector starts of its seq that the sector whose sos word is on fr_ next carries to its record */
void wrc_ns_start(wrc_ns_model_t *m, int start);
/* a sector start with this seq (sos_pulse) in the next step */
void wrc_ns_sector_start(wrc_ns_model_t *m, int seq);
int wrc_ns_log(uint64_t x);
int wrc_ns_code(int64_t q);
int wrc_ns_vcode(int64_t v);
int64_t wrc_ns_variance_state(int code);

#endif
