#include "channel.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#define RING_BITS 17
#define RING_SIZE (1 << RING_BITS)
#define RING_MASK (RING_SIZE - 1)

enum {
  STREAM_IDLE = 1,
  STREAM_JITTER,
  STREAM_WHITE,
  STREAM_MARK,
  STREAM_SIDEBAND,
  STREAM_SECTOR = 1000
};

typedef struct {
  uint64_t s[4];
  int have_spare;
  double spare;
} rng_t;

struct wrc_channel {
  wrc_channel_cfg_t cfg;
  double white_sigma;
  double jitter_sigma;
  int window;

  rng_t idle_rng;
  rng_t jitter_rng;
  rng_t white_rng;
  rng_t mark_rng;
  rng_t sideband_rng;

  int8_t bits[RING_SIZE];
  double jitter[RING_SIZE];
  int64_t generated;        /* bits below this index exist */

  wrc_sector_t *sectors;
  int sector_count;
  int sector_alloc;
  int next_layout;          /* first sector not yet written to the media */
  int64_t layout_bit;       /* where the next added sector may start */

  wrc_asperity_t asperities[WRC_CHANNEL_MAX_ASPERITIES];
  int asperity_count;

  double time_base;         /* time of sample sample_base */
  int64_t sample_base;
  int64_t sample;
  int64_t cycle;
  int gate_sector;          /* sector whose gate is high, or -1 */
  int next_gate;            /* next sector to open a gate */
  double coupling_state;
};

uint64_t wrc_channel_mix(uint64_t seed, uint64_t stream) {
  uint64_t z = seed + 0x9e3779b97f4a7c15ULL * (stream + 1);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

static void rng_seed(rng_t *rng, uint64_t seed) {
  for (int i = 0; i < 4; i++) {
    rng->s[i] = wrc_channel_mix(seed, (uint64_t)i);
  }
  rng->have_spare = 0;
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

static uint64_t rng_next(rng_t *rng) {
  uint64_t *s = rng->s;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

static int rng_bit(rng_t *rng) { return (int)(rng_next(rng) >> 63); }

static double rng_uniform(rng_t *rng) {
  return ((double)(rng_next(rng) >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

static double rng_gauss(rng_t *rng) {
  if (rng->have_spare) {
    rng->have_spare = 0;
    return rng->spare;
  }
  double u = rng_uniform(rng);
  double v = rng_uniform(rng);
  double radius = sqrt(-2.0 * log(u));
  rng->spare = radius * sin(2.0 * M_PI * v);
  rng->have_spare = 1;
  return radius * cos(2.0 * M_PI * v);
}

static double sample_time(const wrc_channel_t *ch, int64_t sample) {
  return ch->time_base + (double)(sample - ch->sample_base) * (1.0 + ch->cfg.offset);
}

double wrc_channel_step_response(double pw50, double t) { return tanh(log(3.0) * t / pw50); }

double wrc_channel_bit_response(double pw50, double t) {
  return 0.5 * (wrc_channel_step_response(pw50, t + 0.5) -
                wrc_channel_step_response(pw50, t - 0.5));
}

/* half the energy of s'(t) per bit, for random data with transition probability 1/2 */
double wrc_channel_jitter_gain(double pw50) { return 2.0 * log(3.0) / (3.0 * pw50); }

void wrc_channel_noise_sigmas(double snr_db, double jitter_share, double pw50,
                              double *white_sigma, double *jitter_sigma) {
  double power = pow(10.0, -snr_db / 10.0);
  *white_sigma = sqrt((1.0 - jitter_share) * power);
  *jitter_sigma = sqrt(jitter_share * power / wrc_channel_jitter_gain(pw50));
}

void wrc_channel_defaults(wrc_channel_cfg_t *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->seed = 1;
  cfg->pw50 = 1.0;
  cfg->jitter_share = 0.5;
  cfg->wander_period = 4096.0;
  cfg->lead_bits = 256;
}

void wrc_sector_defaults(wrc_sector_cfg_t *sector) {
  memset(sector, 0, sizeof(*sector));
  sector->cw_len = 4096;
  sector->gap_bits = WRC_CHANNEL_MIN_GAP_BITS;
  sector->preamble_bits = WRC_CHANNEL_PREAMBLE_BITS;
  /* the framer's reset marks */
  sector->primary_mark = 0xa3c59e0fu;
  sector->alternate_mark = 0x4d2bf1c6u;
  sector->drop_bit = WRC_CHANNEL_NO_DROP;
}

wrc_channel_t *wrc_channel_new(const wrc_channel_cfg_t *cfg) {
  wrc_channel_t *ch = calloc(1, sizeof(*ch));
  if (!ch) {
    return NULL;
  }
  ch->cfg = *cfg;
  if (ch->cfg.pw50 <= 0.0) {
    ch->cfg.pw50 = 1.0;
  }
  if (cfg->use_snr) {
    wrc_channel_noise_sigmas(cfg->snr_db, cfg->jitter_share, ch->cfg.pw50, &ch->white_sigma,
                             &ch->jitter_sigma);
  } else {
    ch->white_sigma = cfg->white_sigma;
    ch->jitter_sigma = cfg->jitter_sigma;
  }

  /* tanh tails fall below 1e-9 beyond 10 pw50 */
  ch->window = (int)ceil(12.0 * ch->cfg.pw50) + 2;

  rng_seed(&ch->idle_rng, wrc_channel_mix(cfg->seed, STREAM_IDLE));
  rng_seed(&ch->jitter_rng, wrc_channel_mix(cfg->seed, STREAM_JITTER));
  rng_seed(&ch->white_rng, wrc_channel_mix(cfg->seed, STREAM_WHITE));
  rng_seed(&ch->mark_rng, wrc_channel_mix(cfg->seed, STREAM_MARK));
  rng_seed(&ch->sideband_rng, wrc_channel_mix(cfg->seed, STREAM_SIDEBAND));

  /* media history starts well before sample 0 */
  ch->generated = (int64_t)floor(cfg->phase) - ch->window - 8;
  ch->layout_bit = cfg->lead_bits > 0 ? cfg->lead_bits : 0;
  ch->time_base = cfg->phase;
  ch->gate_sector = -1;
  return ch;
}

void wrc_channel_free(wrc_channel_t *ch) {
  if (!ch) {
    return;
  }
  for (int i = 0; i < ch->sector_count; i++) {
    free(ch->sectors[i].cw);
  }
  free(ch->sectors);
  free(ch);
}

int wrc_channel_add_sector(wrc_channel_t *ch, const wrc_sector_cfg_t *cfg) {
  if (cfg->cw_len < 1 || cfg->cw_len > WRC_CHANNEL_CW_MAX) {
    return -1;
  }
  if (ch->sector_count == ch->sector_alloc) {
    int alloc = ch->sector_alloc ? 2 * ch->sector_alloc : 16;
    wrc_sector_t *grown = realloc(ch->sectors, (size_t)alloc * sizeof(*grown));
    if (!grown) {
      return -1;
    }
    ch->sectors = grown;
    ch->sector_alloc = alloc;
  }

  wrc_sector_t *sec = &ch->sectors[ch->sector_count];
  memset(sec, 0, sizeof(*sec));
  sec->index = ch->sector_count;
  sec->tag = cfg->tag & 0xff;
  sec->zone = cfg->zone & 3;
  sec->cw_len = cfg->cw_len;
  sec->preamble_bits = cfg->preamble_bits > 0 ? cfg->preamble_bits : WRC_CHANNEL_PREAMBLE_BITS;
  sec->drop_bit = cfg->drop_bit;
  sec->gate_rise_cycle = -1;
  sec->gate_fall_cycle = -1;

  /* a sector added late starts after the media already written */
  int64_t start = ch->layout_bit;
  int64_t earliest = ch->generated + WRC_CHANNEL_MIN_GAP_BITS;
  if (ch->next_layout == ch->sector_count && start < earliest) {
    start = earliest;
  }
  int64_t sample_bit = (int64_t)ceil(sample_time(ch, ch->sample)) + 8;
  if (start < sample_bit) {
    start = sample_bit;
  }
  int gap = cfg->gap_bits < WRC_CHANNEL_MIN_GAP_BITS && !cfg->short_gap ? WRC_CHANNEL_MIN_GAP_BITS : cfg->gap_bits;
  if (gap < 1) {
    gap = 1;
  }

  sec->start_bit = start;
  sec->primary_bit = start + sec->preamble_bits;
  sec->alternate_bit = sec->primary_bit + WRC_CHANNEL_MARK_BITS;
  sec->cw_bit = sec->alternate_bit + WRC_CHANNEL_MARK_BITS;
  sec->post_bit = sec->cw_bit + sec->cw_len;
  sec->end_bit = sec->post_bit + WRC_CHANNEL_POSTAMBLE_BITS;

  /* a pulse holds only the start of its preamble, so the gate falls before the marks */
  if (cfg->gate_bits > 0 && start + cfg->gate_bits < sec->primary_bit) {
    sec->end_bit = start + cfg->gate_bits;
    sec->dropped = 1;
    sec->drop_bit = (int32_t)(sec->end_bit - sec->cw_bit);
  }
  sec->next_bit = sec->end_bit + gap;
  ch->layout_bit = sec->next_bit;

  sec->gate_rise_time = (double)sec->start_bit - 0.5;
  sec->gate_fall_time = (double)sec->end_bit - 0.5;
  if (cfg->drop_bit != WRC_CHANNEL_NO_DROP) {
    double drop = (double)(sec->cw_bit + cfg->drop_bit) - 0.5;
    if (drop < sec->gate_fall_time) {
      sec->dropped = 1;
      sec->gate_fall_time = drop;
    }
    if (sec->gate_fall_time < sec->gate_rise_time + 1.0) {
      sec->gate_fall_time = sec->gate_rise_time + 1.0;
    }
  }

  /* a cut sector was written only up to its drop, as a write that stopped there */
  if (cfg->cut && sec->dropped) {
    sec->end_bit = (int64_t)(sec->gate_fall_time + 0.5);
    sec->next_bit = sec->end_bit + gap;
    ch->layout_bit = sec->next_bit;
  }

  /* marks with their chosen bit errors */
  sec->primary_written = cfg->primary_mark;
  sec->alternate_written = cfg->alternate_mark;
  for (int pass = 0; pass < 2; pass++) {
    int errors = pass ? cfg->alternate_errors : cfg->primary_errors;
    uint32_t *mark = pass ? &sec->alternate_written : &sec->primary_written;
    uint32_t flipped = 0;
    if (errors > WRC_CHANNEL_MARK_BITS) {
      errors = WRC_CHANNEL_MARK_BITS;
    }
    while (errors > 0) {
      uint32_t bit = 1u << (rng_next(&ch->mark_rng) % WRC_CHANNEL_MARK_BITS);
      if (!(flipped & bit)) {
        flipped |= bit;
        errors--;
      }
    }
    *mark ^= flipped;
  }

  sec->cw = malloc((size_t)sec->cw_len);
  if (!sec->cw) {
    return -1;
  }
  if (cfg->data) {
    for (int i = 0; i < sec->cw_len; i++) {
      sec->cw[i] = cfg->data[i] & 1;
    }
  } else {
    rng_t data_rng;
    uint64_t seed = cfg->data_seed ? cfg->data_seed
                                   : wrc_channel_mix(ch->cfg.seed, STREAM_SECTOR + sec->index);
    rng_seed(&data_rng, seed);
    for (int i = 0; i < sec->cw_len; i++) {
      sec->cw[i] = (uint8_t)rng_bit(&data_rng);
    }
  }
  return ch->sector_count++;
}

int wrc_channel_add_asperity(wrc_channel_t *ch, const wrc_asperity_t *asperity) {
  if (ch->asperity_count == WRC_CHANNEL_MAX_ASPERITIES) {
    return -1;
  }
  ch->asperities[ch->asperity_count] = *asperity;
  return ch->asperity_count++;
}

const wrc_asperity_t *wrc_channel_asperity(const wrc_channel_t *ch, int index) {
  return index >= 0 && index < ch->asperity_count ? &ch->asperities[index] : NULL;
}

int wrc_channel_asperity_count(const wrc_channel_t *ch) { return ch->asperity_count; }

void wrc_channel_set_offset(wrc_channel_t *ch, double offset) {
  ch->time_base = sample_time(ch, ch->sample);
  ch->sample_base = ch->sample;
  ch->cfg.offset = offset;
}

/* bit of a sector field, or -1 outside the sector */
static int sector_bit(wrc_channel_t *ch, const wrc_sector_t *sec, int64_t k) {
  if (k < sec->start_bit || k >= sec->end_bit) {
    return -1;
  }
  if (k < sec->primary_bit) {
    int64_t i = k - sec->start_bit;
    return (i & 2) ? 0 : 1;
  }
  if (k < sec->alternate_bit) {
    return (sec->primary_written >> (31 - (k - sec->primary_bit))) & 1;
  }
  if (k < sec->cw_bit) {
    return (sec->alternate_written >> (31 - (k - sec->alternate_bit))) & 1;
  }
  if (k < sec->post_bit) {
    return sec->cw[k - sec->cw_bit];
  }
  /* postamble continues the sector's own random stream */
  rng_t post_rng;
  rng_seed(&post_rng, wrc_channel_mix(ch->cfg.seed ^ 0x5a5a5a5aULL, (uint64_t)sec->index * 131 +
                                                                      (uint64_t)(k - sec->post_bit)));
  return rng_bit(&post_rng);
}

static void generate_until(wrc_channel_t *ch, int64_t limit) {
  while (ch->generated < limit) {
    int64_t k = ch->generated;
    int bit = -1;
    while (ch->next_layout < ch->sector_count && k >= ch->sectors[ch->next_layout].end_bit) {
      ch->next_layout++;
    }
    if (ch->next_layout < ch->sector_count) {
      bit = sector_bit(ch, &ch->sectors[ch->next_layout], k);
    }
    if (bit < 0) {
      bit = rng_bit(&ch->idle_rng);
    }
    ch->bits[k & RING_MASK] = (int8_t)(bit ? 1 : -1);
    ch->jitter[k & RING_MASK] = ch->jitter_sigma * rng_gauss(&ch->jitter_rng);
    ch->generated++;
  }
}

/* sum of tanh transition responses, with the level of the bits before the window */
static double readback(wrc_channel_t *ch, double t, int with_jitter) {
  int64_t centre = (int64_t)floor(t);
  int64_t first = centre - ch->window;
  int64_t last = centre + ch->window;
  double pw50 = ch->cfg.pw50;
  double value = 0.5 * (ch->bits[(first - 1) & RING_MASK] + ch->bits[last & RING_MASK]);
  for (int64_t k = first; k <= last; k++) {
    int8_t a = ch->bits[k & RING_MASK];
    int8_t before = ch->bits[(k - 1) & RING_MASK];
    if (a != before) {
      double position = (double)k - 0.5 + (with_jitter ? ch->jitter[k & RING_MASK] : 0.0);
      value += 0.5 * (a - before) * wrc_channel_step_response(pw50, t - position);
    }
  }
  return value;
}

static double asperity_value(const wrc_channel_t *ch, double t) {
  double value = 0.0;
  for (int i = 0; i < ch->asperity_count; i++) {
    const wrc_asperity_t *ta = &ch->asperities[i];
    double age = t - (double)ta->bit;
    if (age < 0.0 || age > 60.0 * ta->decay) {
      continue;
    }
    double shape = ta->decay > 0.0 ? exp(-age / ta->decay) : 0.0;
    if (ta->rise > 0.0) {
      shape *= 1.0 - exp(-age / ta->rise);
    }
    value += ta->amplitude * shape;
  }
  return value;
}

void wrc_channel_step(wrc_channel_t *ch, wrc_channel_cycle_t *out) {
  const wrc_channel_cfg_t *cfg = &ch->cfg;
  memset(out, 0, sizeof(*out));
  out->cycle = ch->cycle;

  for (int lane = 0; lane < 4; lane++) {
    double t = sample_time(ch, ch->sample++);
    generate_until(ch, (int64_t)floor(t) + ch->window + 2);

    double clean = readback(ch, t, 0);
    double r = ch->jitter_sigma > 0.0 ? readback(ch, t, 1) : clean;
    double head = r + cfg->asymmetry * r * r + asperity_value(ch, t);
    if (cfg->coupling_corner > 0.0) {
      ch->coupling_state += cfg->coupling_corner * (head - ch->coupling_state);
      head -= ch->coupling_state;
    }
    double wander = 0.0;
    if (cfg->wander_amplitude != 0.0 && cfg->wander_period > 0.0) {
      wander = cfg->wander_amplitude * sin(2.0 * M_PI * t / cfg->wander_period + cfg->wander_phase);
    }
    double white = ch->white_sigma > 0.0 ? ch->white_sigma * rng_gauss(&ch->white_rng) : 0.0;

    out->time[lane] = t;
    out->clean[lane] = clean;
    out->analog[lane] = head + wander + cfg->dc_offset + white;
  }

  /* gate follows the time of lane 0 */
  double t0 = out->time[0];
  if (ch->gate_sector >= 0) {
    wrc_sector_t *sec = &ch->sectors[ch->gate_sector];
    if (t0 >= sec->gate_fall_time) {
      sec->gate_fall_cycle = ch->cycle;
      out->gate_fall = 1;
      ch->gate_sector = -1;
    }
  }
  if (ch->gate_sector < 0 && ch->next_gate < ch->sector_count) {
    wrc_sector_t *sec = &ch->sectors[ch->next_gate];
    if (t0 >= sec->gate_rise_time) {
      sec->gate_rise_cycle = ch->cycle;
      out->gate_rise = 1;
      ch->gate_sector = ch->next_gate++;
      if (t0 >= sec->gate_fall_time) {
        sec->gate_fall_time = t0 + 1.0;
      }
    }
  }

  out->sector = ch->gate_sector;
  out->gate = ch->gate_sector >= 0;
  int shown = ch->gate_sector >= 0 ? ch->gate_sector : ch->next_gate;
  if (shown < ch->sector_count) {
    out->tag = ch->sectors[shown].tag;
    out->zone = ch->sectors[shown].zone;
  }
  if (cfg->scramble_sideband && !out->gate_rise) {
    uint64_t draw = rng_next(&ch->sideband_rng);
    out->tag = (int)(draw & 0xff);
    out->zone = (int)((draw >> 8) & 3);
  }
  ch->cycle++;
}

int wrc_channel_sector_count(const wrc_channel_t *ch) { return ch->sector_count; }

const wrc_sector_t *wrc_channel_sector(const wrc_channel_t *ch, int index) {
  if (index < 0 || index >= ch->sector_count) {
    return NULL;
  }
  return &ch->sectors[index];
}

int wrc_channel_bit(const wrc_channel_t *ch, int64_t bit) {
  if (bit >= ch->generated || bit < ch->generated - RING_SIZE + 1) {
    return -1;
  }
  return ch->bits[bit & RING_MASK] > 0;
}

int64_t wrc_channel_cycle(const wrc_channel_t *ch) { return ch->cycle; }
