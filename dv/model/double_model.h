#ifndef DOUBLE_MODEL_H
#define DOUBLE_MODEL_H

#include <stdint.h>

#include "channel.h"

#define WRC_DM_STATES   16
#define WRC_DM_PATTERNS 8
#define WRC_DM_SPAN     48
#define WRC_DM_TAPS     16

/* np detector in real units (samples on the equalized scale) */
typedef struct {
  double g1;
  double g2;
  double level;
  double p1[WRC_DM_PATTERNS];
  double p2[WRC_DM_PATTERNS];
  double variance[WRC_DM_PATTERNS];
  int window_bits;
  int warm_bits;
  int tail_bits;
} wrc_dsova_cfg_t;

void wrc_dsova_default(wrc_dsova_cfg_t *cfg, double g1, double g2, double variance);

/*
 * sample[-2] and sample[-1] are the two samples before bit 0, and
 * sample[length .. length+tail-1] the tail; erased marks a lost sample.
 * prior and llr are in nats, positive for bit 0.
 */
void wrc_dsova_codeword(const wrc_dsova_cfg_t *cfg, const double *sample, const uint8_t *erased,
                        const double *prior, int length, int start_state, double *llr,
                        uint8_t *decision);

/* settings of the sample path, as register codes; zone 0 only */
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
  int pre_words;
  int freq_init;
  int freq_learned;
  int freq_prog;
  int freq_clamp;
  int wb_tr;
  int acq_kp[2];
  int acq_ki[2];
  int trk_kp[2][2];         /* {m, s} */
  int trk_ki[2][2];
  int zps_skip;
  int fit_en;
  int acq_bits;
  int acq_gear;
  int acq_comp;
  int trk_en;
  int trk_gear;
  int al_skip;
  int taps[WRC_DM_TAPS];
  int g1;
  int g2;
  int tap_shift;
  int target_shift;
  int adapt_taps;
  int adapt_target;
  int wb_eq;
  uint32_t primary_mark;
  uint32_t alternate_mark;
  int primary_threshold;
  int alternate_threshold;
  int search_window;
  int codeword_length;
  int np_p1[WRC_DM_PATTERNS];
  int np_p2[WRC_DM_PATTERNS];
  int np_var[WRC_DM_PATTERNS];
  int np_adapt;             /* predictors and variances estimated from earlier sectors */
} wrc_dchain_cfg_t;

void wrc_dchain_defaults(wrc_dchain_cfg_t *cfg);

/* one decoded sector */
typedef struct {
  int tag;
  int seq;
  int length;
  int aborted;
  double *llr;
  uint8_t *decision;
} wrc_dchain_sector_t;

/* one interpolation instant of a sector, with the true time of its position */
typedef struct {
  int seq;
  int index;                /* N, instants since the sector's first */
  double time;              /* in bit periods */
  int first_read;           /* the sector fits its frequency */
} wrc_dchain_instant_t;

/* preamble estimator window of a sector that loads */
typedef struct {
  int tag;
  int64_t first_cycle;      /* adc cycle of block 0 */
  uint32_t marks;           /* bit i set when block i carried the code step marker */
  int marked;               /* the last marked block from 1 to 21, 0 without one */
  double quiet;             /* N in turns */
  int split;                /* m, the first block of the second segment, 0 for the whole window */
  int first_read;
  int fit_used;
  double fit;               /* before the clamp, samples per bit minus one */
  double load_error;        /* the first loaded instant from its nearest bit, in T */
} wrc_dchain_window_t;

typedef struct wrc_dchain wrc_dchain_t;

wrc_dchain_t *wrc_dchain_new(const wrc_dchain_cfg_t *cfg, double lsb_per_unit);
void wrc_dchain_free(wrc_dchain_t *chain);
/* one ADC cycle; returns a decoded sector or NULL */
void wrc_dchain_cycle(wrc_dchain_t *chain, const wrc_channel_cycle_t *in);
int wrc_dchain_pop_sector(wrc_dchain_t *chain, wrc_dchain_sector_t *out);
void wrc_dchain_sector_free(wrc_dchain_sector_t *sector);
int wrc_dchain_pop_instant(wrc_dchain_t *chain, wrc_dchain_instant_t *out);
int wrc_dchain_pop_window(wrc_dchain_t *chain, wrc_dchain_window_t *out);
void wrc_dchain_codes(const wrc_dchain_t *chain, int *vga, int *offset);
/* the zone's taps and target as the next sector will commit them */
void wrc_dchain_zone(const wrc_dchain_t *chain, double taps[WRC_DM_TAPS], double *g1, double *g2);

/* taps and target for the tanh channel at pw50, noise in saturation units */
int wrc_dchain_design(wrc_dchain_cfg_t *cfg, double pw50, double noise_sigma, unsigned seed);

#endif
