#ifndef CHANNEL_H
#define CHANNEL_H

#include <stdint.h>

#define WRC_CHANNEL_PREAMBLE_BITS 96
#define WRC_CHANNEL_MARK_BITS 32
#define WRC_CHANNEL_POSTAMBLE_BITS 64
#define WRC_CHANNEL_MIN_GAP_BITS 64
#define WRC_CHANNEL_CW_MAX 36864
#define WRC_CHANNEL_NO_DROP INT32_MIN
#define WRC_CHANNEL_MAX_ASPERITIES 256

typedef struct {
  /* times are in bit periods, and sample n is taken at phase + n * (1 + offset) */
  uint64_t seed;
  double pw50;
  double offset;
  double phase;

  /* noise, either by snr_db or by explicit sigmas */
  int use_snr;
  double snr_db;
  double jitter_share;      /* part of the noise power from jitter */
  double white_sigma;       /* in units of the saturation level */
  double jitter_sigma;      /* in T */

  /* impairments, in units of the saturation level */
  double dc_offset;
  double asymmetry;         /* y = r + asymmetry * r^2 */
  double wander_amplitude;
  double wander_period;     /* in T */
  double wander_phase;      /* radians */
  double coupling_corner;   /* high-pass pole as a fraction of the sample rate */

  int lead_bits;            /* gate-low bits before the first sector */
  int scramble_sideband;    /* random tag and zone outside the rise cycle */
} wrc_channel_cfg_t;

typedef struct {
  int64_t bit;              /* media bit index of the onset */
  double amplitude;
  double rise;              /* in T */
  double decay;             /* in T */
} wrc_asperity_t;

typedef struct {
  int tag;
  int zone;
  int cw_len;
  int gap_bits;             /* gate-low bits after the sector, at least 64 */
  int short_gap;            /* 1 keeps a gap_bits below 64, which breaks the sector format */
  int preamble_bits;        /* 0 gives 96 */
  uint32_t primary_mark;
  uint32_t alternate_mark;
  int primary_errors;       /* bits flipped in the written mark */
  int alternate_errors;
  int32_t drop_bit;         /* gate falls at the cell start of this codeword bit */
  int cut;                  /* 1 ends the written sector at its drop, so the gap and the next sector follow it */
  int gate_bits;            /* above 0, a gate pulse of this many preamble bits, the next sector after it */
  uint64_t data_seed;       /* 0 derives one from the channel seed */
  const uint8_t *data;      /* optional codeword bits, copied */
} wrc_sector_cfg_t;

typedef struct {
  int index;
  int tag;
  int zone;
  int cw_len;
  int preamble_bits;
  int64_t start_bit;        /* preamble bit 0 */
  int64_t primary_bit;
  int64_t alternate_bit;
  int64_t cw_bit;           /* codeword bit 0 */
  int64_t post_bit;
  int64_t end_bit;          /* first gap bit */
  int64_t next_bit;         /* start of whatever follows the gap */
  double gate_rise_time;
  double gate_fall_time;
  int64_t gate_rise_cycle;  /* -1 until it happens */
  int64_t gate_fall_cycle;
  int dropped;
  int32_t drop_bit;
  uint32_t primary_written;
  uint32_t alternate_written;
  uint8_t *cw;              /* cw_len codeword bits */
} wrc_sector_t;

typedef struct {
  int64_t cycle;
  double time[4];           /* true sample times in T */
  double clean[4];          /* noiseless readback without impairments */
  double analog[4];         /* what the AFE sees, in saturation units */
  int gate;
  int tag;
  int zone;
  int sector;               /* sector whose gate is high, or -1 */
  int gate_rise;
  int gate_fall;
} wrc_channel_cycle_t;

typedef struct wrc_channel wrc_channel_t;

void wrc_channel_defaults(wrc_channel_cfg_t *cfg);
void wrc_sector_defaults(wrc_sector_cfg_t *sector);
wrc_channel_t *wrc_channel_new(const wrc_channel_cfg_t *cfg);
void wrc_channel_free(wrc_channel_t *ch);

/* sectors are laid out on the media in the order they are added */
int wrc_channel_add_sector(wrc_channel_t *ch, const wrc_sector_cfg_t *sector);
int wrc_channel_add_asperity(wrc_channel_t *ch, const wrc_asperity_t *asperity);
const wrc_asperity_t *wrc_channel_asperity(const wrc_channel_t *ch, int index);
int wrc_channel_asperity_count(const wrc_channel_t *ch);
void wrc_channel_set_offset(wrc_channel_t *ch, double offset);

void wrc_channel_step(wrc_channel_t *ch, wrc_channel_cycle_t *out);

int wrc_channel_sector_count(const wrc_channel_t *ch);
const wrc_sector_t *wrc_channel_sector(const wrc_channel_t *ch, int index);
/* true media bit, or -1 once it has left the history window */
int wrc_channel_bit(const wrc_channel_t *ch, int64_t bit);
int64_t wrc_channel_cycle(const wrc_channel_t *ch);

/* noise sigmas that a snr_db and jitter_share give at a pw50 */
void wrc_channel_noise_sigmas(double snr_db, double jitter_share, double pw50,
                              double *white_sigma, double *jitter_sigma);
double wrc_channel_jitter_gain(double pw50);
double wrc_channel_step_response(double pw50, double t);
double wrc_channel_bit_response(double pw50, double t);
uint64_t wrc_channel_mix(uint64_t seed, uint64_t stream);

#endif
