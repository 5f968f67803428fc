#include <stdlib.h>
#include <string.h>

#include "wrc_model.h"

#define TR_RING 128
#define TR_MASK (TR_RING - 1)
#define TR_ONE (1LL << 24)
#define TR_CYCLE (1LL << 26)
#define TR_P_LIMIT (1LL << 23)

enum { MODE_IDLE, MODE_WAIT, MODE_ACQ, MODE_TRK };

/* tracking cycles of a first read in the pull-in gear, and where the count of tracking cycles stops */
#define TR_PULL_IN_CYCLES 128
#define TR_TRACKING_COUNT_MAX 4095

typedef struct {
  int data[WRC_LANES];
  int erase[WRC_LANES];
  int afe_step;
  uint32_t sb;
} tr_input_t;

typedef struct {
  int n;
  int y[WRC_TR_LANES];
  int erase[WRC_TR_LANES];
  int label[WRC_TR_LANES];
  int track[WRC_TR_LANES];
  int index[WRC_TR_LANES];
  int mu[WRC_TR_LANES];
  int count;                /* instant counter N of the cycle */
  int mode;
  int tracking;             /* a tracking cycle, which on a first read includes the acquisition cycles */
  int gain_p;               /* acquisition gain fields of the sector for this cycle */
  int gain_i;
  int trk_gain_p;           /* tracking gain fields of this cycle's gear */
  int trk_gain_i;
  int acq_bits;
  int acq_comp;
  int norm_rt;              /* normalization of the sector's target */
  int norm_e;
  uint32_t sb;
} tr_cycle_t;

/* estimator result of one sector, ready before its load cycle */
typedef struct {
  int valid;
  int64_t r;
  int zc;
  int za;
  int zb;
  int split;                /* m */
  int step;                 /* m_s */
  int noise;                /* N */
  int marks;
  int skip;
  int64_t fit;              /* Ifit0 */
  int erased;               /* a window word had an fe_erase bit, so a first read loads without its fit */
} tr_estimate_t;

struct wrc_tr_model {
  int64_t cycle;
  int64_t words;

  tr_input_t input[TR_RING];
  tr_cycle_t cycles[TR_RING];
  int64_t p[TR_RING];
  int64_t integrator[TR_RING];
  int64_t le_p[TR_RING];    /* acquisition errors by cycle */
  int64_t le_i[TR_RING];
  int64_t taken[TR_RING];   /* H taken in the nco step of each cycle */

  /* nco */
  int64_t phi;
  int q;
  int count;

  /* sector seen by the nco, with its zone and global fields */
  int open;
  int64_t start;
  wrc_tr_zone_t gains;
  wrc_tr_cfg_t latched;
  int seq;
  int first_read;
  int tracking_cycles;
  int erased;
  int norm_rt;
  int norm_e;
  int loaded;
  int64_t load_r;
  int64_t last_le_i;        /* integral error of this step's loop filter */

  /* estimator on the inputs */
  int est_active;
  int64_t est_start;
  int est_skip;
  int est_i[WRC_TR_WINDOW];
  int est_q[WRC_TR_WINDOW];
  int est_erased;
  uint32_t est_marked;      /* block i in bit i */
  int est_marks;
  tr_estimate_t estimate;

  /* tracking accumulator */
  int64_t h;

  /* registered outputs */
  wrc_tr_out_t next;
};

void wrc_tr_zone_reset_values(wrc_tr_zone_t *zone) {
  memset(zone, 0, sizeof(*zone));
  zone->g1 = 64;
  zone->acq_kp1 = 6;
  zone->acq_kp2 = 7;
  zone->trk_kp1 = (15 << 5) | 13;
  zone->trk_kp2 = (10 << 5) | 13;
  zone->trk_ki1 = (10 << 5) | 18;
  zone->trk_ki2 = (10 << 5) | 20;
}

void wrc_tr_cfg_reset_values(wrc_tr_cfg_t *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->zps_skip = 1;
  cfg->fit_en = 1;
  cfg->freq_clamp = 3146;
  cfg->acq_bits = 94;
  cfg->acq_gear = 4;
  cfg->acq_comp = 0;
  cfg->trk_en = 1;
  cfg->trk_gear = 512;
}

wrc_tr_model_t *wrc_tr_new(void) {
  wrc_tr_model_t *m = malloc(sizeof(*m));
  if (m) {
    memset(m, 0, sizeof(*m));
    wrc_tr_reset(m);
  }
  return m;
}

void wrc_tr_free(wrc_tr_model_t *m) { free(m); }

void wrc_tr_reset(wrc_tr_model_t *m) {
  int64_t cycle = m->cycle;
  memset(m, 0, sizeof(*m));
  m->cycle = cycle;
  m->count = 255;
}

int wrc_tr_integrator(const wrc_tr_model_t *m) {
  return (int)m->integrator[(m->words - WRC_TR_NCO_DELAY) & TR_MASK];
}

static int64_t shr(int64_t value, int shift) {
  if (shift <= 0) {
    return value;
  }
  if (shift > 62) {
    return value < 0 ? -1 : 0;
  }
  return value >= 0 ? value >> shift : -((-value + (1LL << shift) - 1) >> shift);
}

static int64_t round_shift(int64_t value, int shift) { return shr(value + (1LL << (shift - 1)), shift); }

static int64_t clamp(int64_t value, int64_t low, int64_t high, int *saturated) {
  if (value < low) {
    *saturated = 1;
    return low;
  }
  if (value > high) {
    *saturated = 1;
    return high;
  }
  return value;
}

static int64_t sat24(int64_t value, int *saturated) { return clamp(value, -(1LL << 23), (1LL << 23) - 1, saturated); }

static int64_t sat26(int64_t value, int *saturated) { return clamp(value, -(1LL << 25), (1LL << 25) - 1, saturated); }

static int64_t mod(int64_t value, int64_t modulus) {
  int64_t r = value % modulus;
  return r < 0 ? r + modulus : r;
}

static int wrap16(int64_t value) {
  int64_t r = mod(value, 65536);
  return (int)(r >= 32768 ? r - 65536 : r);
}

int wrc_tr_interpolate(const int t[4], int mu) {
  int64_t c1_raw = -2LL * t[0] - 3LL * t[1] + 6LL * t[2] - t[3];
  int64_t c2_raw = (int64_t)t[0] - 2LL * t[1] + t[2];
  int64_t c3_raw = -(int64_t)t[0] + 3LL * t[1] - 3LL * t[2] + t[3];
  int64_t c1 = round_shift(683 * c1_raw, 6);
  int64_t c3 = round_shift(683 * c3_raw, 6);
  int64_t c2 = 32 * c2_raw;
  int64_t m2 = shr((int64_t)mu * mu, 6);
  int64_t q3 = shr(c3 * mu, 4);
  int64_t t1 = 4 * c1 * mu;
  int64_t t2 = c2 * m2;
  int64_t t3 = shr(q3 * m2, 4);
  int unused = 0;
  return (int)clamp(round_shift(65536LL * t[1] + t1 + t2 + t3, 16), -128, 127, &unused);
}

static const int cordic_angles[10] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20};

int wrc_tr_cordic(int i_sum, int q_sum, int scale) {
  int64_t x;
  int64_t y;
  int64_t z;
  if (q_sum >= 0) {
    x = (int64_t)scale * q_sum;
    y = -(int64_t)scale * i_sum;
    z = 16384;
  } else {
    x = -(int64_t)scale * q_sum;
    y = (int64_t)scale * i_sum;
    z = -16384;
  }
  for (int i = 0; i < 10; i++) {
    int64_t x_old = x;
    if (y >= 0) {
      x = x + shr(y, i);
      y = y - shr(x_old, i);
      z += cordic_angles[i];
    } else {
      x = x - shr(y, i);
      y = y + shr(x_old, i);
      z -= cordic_angles[i];
    }
  }
  return (int)mod(z, 65536);
}

/* D(m) of the chapter, and K(m) rounded half up in integers */
static int64_t fit_denominator(int split) {
  int64_t first = split;
  int64_t second = WRC_TR_WINDOW - split;
  return first * (first * first - 1) + second * (second * second - 1);
}

int wrc_tr_fit_gain(int split) {
  int64_t d = fit_denominator(split);
  return (int)((2 * 6 * (1LL << 24) + d) / (2 * d));
}

/* weight w(i) of the difference Delta(i) */
static int64_t fit_weight(int i, int split) {
  if (i < split) {
    return (int64_t)i * (split - i);
  }
  if (i == split) {
    return 0;
  }
  return (int64_t)(i - split) * (WRC_TR_WINDOW - i);
}

int64_t wrc_tr_fit_sum(const int angle[WRC_TR_WINDOW], int split) {
  int64_t sum = 0;
  for (int i = 1; i < WRC_TR_WINDOW; i++) {
    sum += fit_weight(i, split) * wrap16((int64_t)angle[i] - angle[i - 1]);
  }
  return sum;
}

int64_t wrc_tr_fit_raw(const int angle[WRC_TR_WINDOW], int split) {
  return shr(-wrc_tr_fit_sum(angle, split) * wrc_tr_fit_gain(split), 12);
}

/* second differences of the block angles that no marked block touches */
int wrc_tr_window_noise(const int angle[WRC_TR_WINDOW], uint32_t marked) {
  int noise = 0;
  for (int i = 2; i < WRC_TR_WINDOW; i++) {
    if ((marked >> (i - 1)) & 3) {
      continue;
    }
    int difference = wrap16((int64_t)angle[i] - angle[i - 1]) - wrap16((int64_t)angle[i - 1] - angle[i - 2]);
    noise += difference < 0 ? -difference : difference;
  }
  return noise;
}

/* m_s, where a marked block 0 has its step before the window */
static int window_step(uint32_t marked) {
  int step = 0;
  for (int i = 1; i < WRC_TR_WINDOW; i++) {
    if ((marked >> i) & 1) {
      step = i;
    }
  }
  return step;
}

int wrc_tr_window_split(const int angle[WRC_TR_WINDOW], uint32_t marked) {
  int step = window_step(marked);
  return step > 0 && wrc_tr_window_noise(angle, marked) < WRC_TR_QUIET_LIMIT ? step : 0;
}

/* G(m), the weight of the second segment in 2^-12, rounded half up in integers */
int wrc_tr_phase_gain(int split) {
  return (int)((2LL * 4096 * (WRC_TR_WINDOW - split) + WRC_TR_WINDOW) / (2 * WRC_TR_WINDOW));
}

int wrc_tr_split_phase(int za, int zb, int split) {
  int64_t d = wrap16((int64_t)zb - za);
  return (int)mod(za + shr(d * wrc_tr_phase_gain(split) + 2048, 12), 65536);
}

/* the window's 22 block values, ahead of the delay line */
static void estimator_take(wrc_tr_model_t *m, int64_t index, const tr_input_t *word, const wrc_tr_cfg_t *cfg) {
  if (wrc_sb_flag(word->sb, WRC_SB_SOS)) {
    m->est_active = 1;
    m->est_start = index;
    m->est_skip = cfg->zps_skip & 3;
    m->est_erased = 0;
    m->est_marked = 0;
    m->est_marks = 0;
  }
  if (!m->est_active) {
    return;
  }
  int64_t block = index - m->est_start - m->est_skip;
  if (wrc_sb_flag(word->sb, WRC_SB_EOS) && block < WRC_TR_WINDOW - 1) {
    m->est_active = 0;
    return;
  }
  if (block < 0 || block >= WRC_TR_WINDOW) {
    return;
  }
  int x[WRC_LANES];
  for (int i = 0; i < WRC_LANES; i++) {
    x[i] = word->erase[i] ? 0 : word->data[i];
    m->est_erased |= word->erase[i];
  }
  m->est_i[block] = x[0] - x[2];
  m->est_q[block] = x[3] - x[1];
  if (word->afe_step) {
    m->est_marks++;
    m->est_marked |= 1u << block;
  }
  if (block < WRC_TR_WINDOW - 1) {
    return;
  }

  int z[WRC_TR_WINDOW];
  for (int i = 0; i < WRC_TR_WINDOW; i++) {
    z[i] = wrc_tr_cordic(m->est_i[i], m->est_q[i], 32);
  }

  int split = wrc_tr_window_split(z, m->est_marked);
  int si = 0;
  int sq = 0;
  int si_second = 0;
  int sq_second = 0;
  for (int i = 0; i < WRC_TR_WINDOW; i++) {
    si += m->est_i[i];
    sq += m->est_q[i];
    if (i >= split) {
      si_second += m->est_i[i];
      sq_second += m->est_q[i];
    }
  }
  m->estimate.valid = 1;
  m->estimate.erased = m->est_erased;
  m->estimate.r = m->est_start + m->est_skip + 14;
  m->estimate.zc = wrc_tr_cordic(si, sq, 2);
  m->estimate.za = wrc_tr_cordic(si - si_second, sq - sq_second, 2);
  m->estimate.zb = wrc_tr_cordic(si_second, sq_second, 2);
  m->estimate.split = split;
  m->estimate.step = window_step(m->est_marked);
  m->estimate.noise = wrc_tr_window_noise(z, m->est_marked);
  m->estimate.marks = m->est_marks;
  m->estimate.skip = m->est_skip;
  m->estimate.fit = wrc_tr_fit_raw(z, split);
  m->est_active = 0;
}

/* a gain {m, s} on the taken accumulator, with the normalization in the same product */
static int64_t gain(int64_t h, int rt, int e, int field) {
  int mantissa = (field >> 5) & 15;
  int shift = field & 31;
  int unused = 0;
  if (mantissa == 0) {
    return 0;
  }
  return clamp(shr(h * rt * mantissa * 4096, e - 6 + shift), -(1LL << 31), (1LL << 31) - 1, &unused);
}

/* stage a: acquisition error of cycle k */
static void acquisition_error(wrc_tr_model_t *m, int64_t k) {
  const tr_cycle_t *c = &m->cycles[k & TR_MASK];
  int64_t le_p = 0;
  int64_t le_i = 0;
  if (c->mode == MODE_ACQ) {
    const tr_cycle_t *before = &m->cycles[(k - 1) & TR_MASK];
    int64_t e = 0;
    for (int j = 0; j < c->n; j++) {
      if (c->count + j >= c->acq_bits) {
        break;
      }
      int y_prev;
      int p_prev;
      int erase_prev;
      if (j == 0) {
        if (before->mode != MODE_ACQ) {
          continue;
        }
        y_prev = before->y[before->n - 1];
        p_prev = before->label[before->n - 1];
        erase_prev = before->erase[before->n - 1];
      } else {
        y_prev = c->y[j - 1];
        p_prev = c->label[j - 1];
        erase_prev = c->erase[j - 1];
      }
      if (erase_prev || c->erase[j]) {
        continue;
      }
      e += (int64_t)c->y[j] * p_prev - (int64_t)y_prev * c->label[j];
    }
    int kp = c->gain_p & 31;
    int ki = c->gain_i & 31;
    le_p = kp ? shr(e * (1LL << 17), kp) : 0;
    le_i = ki ? shr(e * (1LL << 17), ki) : 0;
  }
  m->le_p[k & TR_MASK] = le_p;
  m->le_i[k & TR_MASK] = le_i;
}

/* tracking errors of cycle j, from the h taken in its nco step */
static void tracking_error(const wrc_tr_model_t *m, int64_t j, int64_t *le_p, int64_t *le_i) {
  const tr_cycle_t *c = &m->cycles[j & TR_MASK];
  *le_p = 0;
  *le_i = 0;
  if (!c->tracking) {
    return;
  }
  *le_p = gain(m->taken[j & TR_MASK], c->norm_rt, c->norm_e, c->trk_gain_p);
  *le_i = gain(m->taken[j & TR_MASK], c->norm_rt, c->norm_e, c->trk_gain_i);
}

/* loop filter in the nco step of cycle k: p[k + 1] and I[k + 2] */
static void loop_filter(wrc_tr_model_t *m, int64_t k) {
  int64_t *p = m->p;
  int64_t *integrator = m->integrator;
  int phase_sat = 0;
  int freq_sat = 0;
  int64_t trk_p;
  int64_t trk_i;
  tracking_error(m, k - 3, &trk_p, &trk_i);
  int unused = 0;
  int64_t le_p = sat26(m->le_p[(k - 5) & TR_MASK], &unused) + sat26(trk_p, &unused);
  int64_t le_i = sat26(m->le_i[(k - 5) & TR_MASK], &unused) + sat26(trk_i, &unused);
  int64_t comp = 0;
  int c = m->cycles[(k - 5) & TR_MASK].acq_comp & 7;
  if (c && m->cycles[(k - 5) & TR_MASK].mode == MODE_ACQ) {
    comp = shr(p[k & TR_MASK], c) +
           shr(p[(k - 1) & TR_MASK] + p[(k - 2) & TR_MASK] + p[(k - 3) & TR_MASK] + p[(k - 4) & TR_MASK], c);
  }
  p[(k + 1) & TR_MASK] = clamp(le_p - comp, -TR_P_LIMIT, TR_P_LIMIT - 1, &phase_sat);
  integrator[(k + 2) & TR_MASK] = sat24(integrator[(k + 1) & TR_MASK] + le_i, &freq_sat);
  m->last_le_i = le_i;
  m->next.evt_phase_sat = phase_sat;
  m->next.evt_freq_sat = freq_sat;
}

/* normalization of the tracking error to the target: E and RT[m] */
static void normalization(int g1, int g2, int *rt, int *e) {
  int64_t sg = 4096 + 2LL * g1 * g1 + (int64_t)(64 - g2) * (64 - g2) + (int64_t)g2 * g2;
  int lead = 0;
  while ((sg >> (lead + 1)) != 0) {
    lead++;
  }
  int mantissa = (int)((sg >> (lead - 5)) & 31);
  *rt = (int)((2LL * 65536 + (2 * mantissa + 65)) / (2LL * (2 * mantissa + 65)));
  *e = lead;
}

/* the load of cycle r, applied in the nco step of cycle r - 1 */
static void load(wrc_tr_model_t *m, int64_t r) {
  const tr_estimate_t *est = &m->estimate;
  int64_t fl;
  int64_t fit = 0;
  int64_t zl = est->split > 0 ? wrc_tr_split_phase(est->za, est->zb, est->split) : est->zc;
  int use_fit = m->first_read && !est->erased;
  if (use_fit) {
    int64_t fit0 = est->fit;
    int64_t low = 256LL * (m->gains.freq_prog - m->latched.freq_clamp);
    int64_t high = 256LL * (m->gains.freq_prog + m->latched.freq_clamp);
    int clamped = 0;
    int unused = 0;
    fit = sat24(clamp(fit0, low, high, &clamped), &unused);
    fl = fit;
    m->next.fit_valid = 1;
    m->next.fit_freq = (int)shr(fit, 8);
    m->next.evt_fit_clamp = clamped;
  } else {
    fl = 256LL * m->gains.freq_init;
  }
  int64_t adv = shr(7 * -fl, 13);
  int64_t zr = mod(zl + adv, 65536);
  int64_t u = mod(-zr, 65536);
  int64_t v = u - 8192;
  int64_t f = mod(v, 16384);
  m->phi = shr(f * (TR_ONE + shr(fl, 4)), 14);
  m->q = (int)mod(-shr(v, 14), 4);
  m->p[r & TR_MASK] = 0;
  if (use_fit) {
    /* the update of this step already formed I[r + 1], which follows the loaded I[r] */
    int unused2 = 0;
    m->integrator[r & TR_MASK] = fit;
    m->integrator[(r + 1) & TR_MASK] = sat24(fit + m->last_le_i, &unused2);
  }
  m->loaded = 1;
  m->load_r = r;
  m->next.load_valid = 1;
  m->next.load_fit = use_fit;
  m->next.load_first_read = m->first_read;
  m->next.load_split = est->split;
  m->next.load_phase = (int)zl;
  m->next.load_step = est->step;
  m->next.load_noise = est->noise;
  m->next.load_marks = est->marks;
  m->next.load_skip = est->skip;
}

/* a gain field {m, s} with its shift lowered by `less`, down to 0 */
static int lower_shift(int field, int less) {
  int shift = (field & 31) - less;
  return (field & ~31) | (shift < 0 ? 0 : shift);
}

/* tracking gear of a tracking cycle: pull-in, first or second */
static void tracking_gear(wrc_tr_model_t *m, tr_cycle_t *c) {
  int done = m->tracking_cycles;
  c->tracking = 1;
  if (m->first_read && done < TR_PULL_IN_CYCLES) {
    c->trk_gain_p = lower_shift(m->gains.trk_kp1, 1);
    c->trk_gain_i = lower_shift(m->gains.trk_ki1, 2);
  } else if (done < m->latched.trk_gear) {
    c->trk_gain_p = m->gains.trk_kp1;
    c->trk_gain_i = m->gains.trk_ki1;
  } else {
    c->trk_gain_p = m->gains.trk_kp2;
    c->trk_gain_i = m->gains.trk_ki2;
  }
  if (m->tracking_cycles < TR_TRACKING_COUNT_MAX) {
    m->tracking_cycles++;
  }
}

static void nco(wrc_tr_model_t *m, int64_t k, const wrc_tr_zone_t zone[WRC_ZONES], const wrc_tr_cfg_t *cfg) {
  const tr_input_t *word = &m->input[k & TR_MASK];
  tr_cycle_t *c = &m->cycles[k & TR_MASK];
  memset(c, 0, sizeof(*c));
  c->sb = word->sb;
  int sos = wrc_sb_flag(word->sb, WRC_SB_SOS);
  int eos = wrc_sb_flag(word->sb, WRC_SB_EOS);

  if (sos) {
    m->open = 1;
    m->start = k;
    m->count = 0;
    m->gains = zone[wrc_sb_zone(word->sb)];
    m->latched = *cfg;
    m->seq = wrc_sb_seq(word->sb);
    m->first_read = cfg->fit_en && !m->gains.freq_learned;
    m->tracking_cycles = 0;
    m->erased = 0;
    m->loaded = 0;
    normalization(m->gains.g1, m->gains.g2, &m->norm_rt, &m->norm_e);
    /* the commit replaces the integrator update of this step */
    m->integrator[(k + 2) & TR_MASK] = 256LL * m->gains.freq_init;
    m->next.evt_freq_sat = 0;
  }
  if (m->open) {
    for (int i = 0; i < WRC_LANES; i++) {
      m->erased |= word->erase[i];
    }
  }

  /* mode of the cycle */
  int64_t r = m->load_r;
  if (!m->open || eos) {
    c->mode = MODE_IDLE;
  } else if (!m->loaded) {
    c->mode = MODE_WAIT;
  } else if (m->count < m->latched.acq_bits) {
    c->mode = MODE_ACQ;
    int first = k < r + m->latched.acq_gear;
    c->gain_p = first ? m->gains.acq_kp1 : m->gains.acq_kp2;
    c->gain_i = first ? m->gains.acq_ki1 : m->gains.acq_ki2;
    if (m->first_read && m->latched.trk_en) {
      tracking_gear(m, c);
    }
  } else if (m->latched.trk_en) {
    c->mode = MODE_TRK;
    tracking_gear(m, c);
  } else {
    c->mode = MODE_IDLE;
  }
  c->count = m->count;
  c->acq_bits = m->latched.acq_bits;
  c->acq_comp = m->latched.acq_comp;
  c->norm_rt = m->norm_rt;
  c->norm_e = m->norm_e;

  if (eos && m->open) {
    int64_t f = shr(m->integrator[(k + 1) & TR_MASK], 8);
    int64_t low = (int64_t)m->gains.freq_prog - m->latched.freq_clamp;
    int64_t high = (int64_t)m->gains.freq_prog + m->latched.freq_clamp;
    int unused = 0;
    int64_t freq = clamp(clamp(f, low, high, &unused), -32768, 32767, &unused);
    if (!m->erased) {
      m->next.wb.valid = 1;
      m->next.wb.seq = m->seq;
      m->next.wb.freq = (int)freq;
      m->next.evt_wb_clamp = freq != f;
    }
    m->open = 0;
  }

  /* instants */
  int64_t psi = m->phi + m->p[k & TR_MASK];
  int q = m->q;
  int64_t w = TR_ONE + shr(m->integrator[k & TR_MASK], 4);
  int64_t x[6];
  for (int j = 0; j < 6; j++) {
    x[j] = psi + j * w;
  }
  int n = 3 + (x[3] < TR_CYCLE) + (x[4] < TR_CYCLE);
  c->n = n;

  const tr_input_t *before = &m->input[(k - 1) & TR_MASK];
  const tr_input_t *after = &m->input[(k + 1) & TR_MASK];
  int samples[8];
  int erased[8];
  for (int i = 0; i < 2; i++) {
    samples[i] = before->data[2 + i];
    erased[i] = before->erase[2 + i];
    samples[6 + i] = after->data[i];
    erased[6 + i] = after->erase[i];
  }
  for (int i = 0; i < 4; i++) {
    samples[2 + i] = word->data[i];
    erased[2 + i] = word->erase[i];
  }
  int trk_en = m->latched.trk_en;
  for (int j = 0; j < n; j++) {
    int b = (int)shr(x[j], 24);
    int mu = (int)(mod(shr(x[j], 16), 256));
    int t[4];
    int erase = 0;
    for (int i = 0; i < 4; i++) {
      t[i] = samples[b - 1 + i + 2];
      erase |= erased[b - 1 + i + 2];
    }
    c->y[j] = wrc_tr_interpolate(t, mu);
    c->erase[j] = erase;
    c->index[j] = b;
    c->mu[j] = mu;
    c->label[j] = ((q + j) & 3) < 2 ? 1 : -1;
    c->track[j] = (c->mode == MODE_ACQ || c->mode == MODE_TRK) && trk_en &&
                  (c->count + j >= c->acq_bits || m->first_read);
  }

  m->phi = x[n] - TR_CYCLE;
  m->q = (q + n) & 3;
  m->count = m->count + n > 255 ? 255 : m->count + n;

  /* the load of the next cycle, unless the sector closed first */
  if (m->open && m->estimate.valid && m->estimate.r == k + 1 && m->estimate.r >= m->start) {
    load(m, k + 1);
  }
  if (m->estimate.valid && m->estimate.r <= k + 1) {
    m->estimate.valid = 0;
  }
}

void wrc_tr_step(wrc_tr_model_t *m, const wrc_word_t *fe, const wrc_te_t *te, const wrc_tr_zone_t zone[WRC_ZONES],
                 const wrc_tr_cfg_t *cfg, wrc_tr_out_t *out) {
  *out = m->next;
  memset(&m->next, 0, sizeof(m->next));

  /* the record of this cycle, for the sector committed before this edge */
  int64_t add = te->valid && (te->seq & 7) == m->seq ? wrc_signed((uint32_t)te->error, 24) : 0;

  int unused = 0;
  if (fe->valid) {
    int64_t index = m->words++;
    tr_input_t *word = &m->input[index & TR_MASK];
    for (int i = 0; i < WRC_LANES; i++) {
      word->data[i] = fe->data[i];
      word->erase[i] = fe->erase[i] != 0;
    }
    word->afe_step = fe->afe_step != 0;
    word->sb = fe->sb;

    estimator_take(m, index, word, cfg);
    if (index >= WRC_TR_NCO_DELAY) {
      int64_t k = index - WRC_TR_NCO_DELAY;
      m->taken[k & TR_MASK] = m->h;
      loop_filter(m, k);
      nco(m, k, zone, cfg);
    }
    if (index >= WRC_TR_NCO_DELAY + 4) {
      acquisition_error(m, index - WRC_TR_NCO_DELAY - 4);
    }
    m->h = sat24(add, &unused);

    /* output register of the word that left stage f3 */
    if (index >= WRC_TR_NCO_DELAY + 3) {
      int64_t k = index - WRC_TR_NCO_DELAY - 3;
      const tr_cycle_t *c = &m->cycles[k & TR_MASK];
      wrc_word_t *o = &m->next.word;
      o->valid = 1;
      o->count = c->n;
      for (int j = 0; j < c->n; j++) {
        o->data[j] = c->y[j];
        o->erase[j] = c->erase[j];
        o->track[j] = c->track[j];
        m->next.index[j] = c->index[j];
        m->next.mu[j] = c->mu[j];
      }
      o->sb = c->sb;
    }
  } else {
    m->h = sat24(m->h + add, &unused);
  }
  m->cycle++;
}
