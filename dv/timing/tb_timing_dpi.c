#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "afe.h"
#include "channel.h"

#define TIME_RING 4096
#define MAX_SECTORS 64
#define SCORE_FIRST 80
#define SCORE_LAST 95
#define LOCK_BIT 88
#define PEAK_FIRST 96
#define PEAK_LAST 1119

typedef struct {
  int interrupted;
  double sum_sq;
  int scored;
  int slips;
  int locked;
  int64_t offset;           /* media bit minus output sample number */
  int64_t tracked;          /* samples checked for slips */
  double track_sum_sq;
  double peak;              /* largest error magnitude over PEAK_FIRST to PEAK_LAST */
  int peaked;
} sector_stats_t;

static struct {
  wrc_channel_t *ch;
  wrc_afe_t afe;
  double offset;
  int64_t cycle;
  double time0[TIME_RING];
  int seq;                  /* SEQ of the latest SOS at the input */
  int next_seq;
  int sector;               /* sector of the open gate at the input, or -1 */
  int64_t samples;          /* output samples so far */
  int out_sector;           /* sector whose SOS was last seen on tr_* */
  int out_open;
  sector_stats_t stats[MAX_SECTORS];
  int track;
  int restart;              /* a reset asked for a new SOS while the gate is high */
  int restart_out;          /* that SOS is still on its way to the output */
} tb;

int tbt_open(double offset, double phase, double snr_db, int seed, int cw_len, int sectors,
             double lsb_per_unit, int track, int drop_bit) {
  wrc_channel_cfg_t cfg;
  wrc_afe_cfg_t afe_cfg;
  wrc_channel_free(tb.ch);
  memset(&tb, 0, sizeof(tb));
  wrc_channel_defaults(&cfg);
  cfg.seed = (uint64_t)seed;
  cfg.offset = offset;
  cfg.phase = phase;
  if (snr_db > 0.0) {
    cfg.use_snr = 1;
    cfg.snr_db = snr_db;
  }
  cfg.lead_bits = 160;
  tb.ch = wrc_channel_new(&cfg);
  if (!tb.ch) {
    return -1;
  }
  if (sectors > MAX_SECTORS) {
    sectors = MAX_SECTORS;
  }
  for (int i = 0; i < sectors; i++) {
    wrc_sector_cfg_t sec;
    wrc_sector_defaults(&sec);
    sec.tag = i + 1;
    sec.zone = 0;
    sec.cw_len = cw_len;
    sec.gap_bits = 96;
    /* every third sector ends early when a drop bit is given */
    if (drop_bit != 0 && i % 3 == 1) {
      sec.drop_bit = drop_bit;
    }
    if (wrc_channel_add_sector(tb.ch, &sec) < 0) {
      return -1;
    }
  }
  wrc_afe_defaults(&afe_cfg);
  afe_cfg.lsb_per_unit = lsb_per_unit;
  wrc_afe_init(&tb.afe, &afe_cfg);
  tb.offset = offset;
  tb.sector = -1;
  tb.out_sector = -1;
  tb.track = track;
  return 0;
}

void tbt_close(void) {
  wrc_channel_free(tb.ch);
  tb.ch = NULL;
}

/* one fe_* word; returns the packed data and sets the sideband */
int tbt_step(int in_reset, int *sb) {
  wrc_channel_cycle_t out;
  int codes[4];
  wrc_channel_step(tb.ch, &out);
  wrc_afe_drive(&tb.afe, out.cycle, 64, 0);
  wrc_afe_convert(&tb.afe, out.cycle, out.analog, codes);
  tb.time0[out.cycle % TIME_RING] = out.time[0];

  int word_sb = 0;
  if (out.gate_fall) {
    word_sb |= 1 << 1;
    tb.sector = -1;
  }
  if (out.gate_rise || (tb.restart && in_reset && out.gate)) {
    /* as the front end does after a reset, a gate that is already high starts a sector */
    word_sb |= 1 << 0;
    tb.sector = out.sector;
    tb.seq = tb.next_seq;
    tb.next_seq = (tb.next_seq + 1) & 7;
    if (!out.gate_rise) {
      tb.restart_out = 1;
    }
  }
  /* only the word driven at the last edge in reset is accepted, so keep asking until then */
  if (!in_reset) {
    tb.restart = 0;
  }
  word_sb |= (tb.seq & 7) << 9;
  word_sb |= (out.tag & 0xff) << 14;
  *sb = word_sb;
  tb.cycle = out.cycle + 1;

  uint32_t data = 0;
  for (int lane = 0; lane < 4; lane++) {
    data |= (uint32_t)((4 * codes[lane]) & 0xff) << (8 * lane);
  }
  return (int)data;
}

/* an output word: one call per lane, in order; sos and eos as on tr_sb */
void tbt_lane(int word, int sos, int index, int mu) {
  if (sos && tb.restart_out) {
    /* the sector the reset cut, restarted without a preamble */
    tb.restart_out = 0;
    tb.out_open = 1;
  } else if (sos) {
    tb.out_sector++;
    tb.out_open = 1;
  }
  double position = (double)index + mu / 256.0;
  double time = tb.time0[word % TIME_RING] + position * (1.0 + tb.offset);
  int64_t sample = tb.samples++;
  if (tb.out_sector < 0 || tb.out_sector >= MAX_SECTORS || !tb.out_open) {
    return;
  }
  const wrc_sector_t *sec = wrc_channel_sector(tb.ch, tb.out_sector);
  sector_stats_t *st = &tb.stats[tb.out_sector];
  int64_t bit = (int64_t)llround(time);
  double error = time - (double)bit;
  int64_t preamble_bit = bit - sec->start_bit;

  if (preamble_bit >= SCORE_FIRST && preamble_bit <= SCORE_LAST) {
    st->sum_sq += error * error;
    st->scored++;
  }
  if (preamble_bit >= PEAK_FIRST && preamble_bit <= PEAK_LAST) {
    if (fabs(error) > st->peak) {
      st->peak = fabs(error);
    }
    st->peaked++;
  }
  /* an acquisition run counts slips up to the marks, a tracking run to the sector end */
  int64_t check_end = tb.track ? sec->end_bit : sec->primary_bit;
  if (preamble_bit >= LOCK_BIT && bit < check_end) {
    if (!st->locked) {
      st->locked = 1;
      st->offset = bit - sample;
    } else if (bit - sample != st->offset) {
      st->slips++;
      st->offset = bit - sample;
    }
    if (bit >= sec->cw_bit) {
      st->track_sum_sq += error * error;
      st->tracked++;
    }
  }
}

/* reset of the unit in mid-traffic: the open sector is left out of the checks */
void tbt_reset(void) {
  if (tb.out_open && tb.out_sector >= 0 && tb.out_sector < MAX_SECTORS) {
    tb.stats[tb.out_sector].interrupted = 1;
  }
  tb.out_open = 0;
  tb.restart = 1;
}

int tbt_cycle(void) { return (int)tb.cycle; }

void tbt_word_end(int eos) {
  if (eos) {
    tb.out_open = 0;
  }
}

int tbt_sector_count(void) { return tb.out_sector + 1; }

/* per sector: rms error over the scored preamble bits, slips, tracking rms */
int tbt_sector_interrupted(int sector) {
  return sector >= 0 && sector < MAX_SECTORS && tb.stats[sector].interrupted;
}

int tbt_sector_dropped(int sector) {
  const wrc_sector_t *sec = wrc_channel_sector(tb.ch, sector);
  return sec ? sec->dropped : 0;
}

void tbt_sector_result(int sector, double *rms, int *scored, int *slips, double *track_rms) {
  if (sector < 0 || sector >= MAX_SECTORS) {
    *rms = 1.0;
    *scored = 0;
    *slips = 1;
    *track_rms = 1.0;
    return;
  }
  sector_stats_t *st = &tb.stats[sector];
  *scored = st->scored;
  *rms = st->scored ? sqrt(st->sum_sq / st->scored) : 1.0;
  *slips = st->slips + (st->locked ? 0 : 1);
  *track_rms = st->tracked ? sqrt(st->track_sum_sq / (double)st->tracked) : 0.0;
}

/* largest timing error after the preamble, over preamble bits PEAK_FIRST to PEAK_LAST */
void tbt_sector_peak(int sector, double *peak, int *samples) {
  if (sector < 0 || sector >= MAX_SECTORS) {
    *peak = 1.0;
    *samples = 0;
    return;
  }
  *peak = tb.stats[sector].peak;
  *samples = tb.stats[sector].peaked;
}
