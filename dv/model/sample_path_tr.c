#include <stdlib.h>
#include <string.h>

#include "wrc_model.h"

#define TR_RING 64
#define TR_MASK (TR_RING - 1)
#define TR_ONE (1LL << 24)
#define TR_CYCLE (1LL << 26)
#define TR_P_LIMIT (1LL << 23)
#define TR_LOADS 8

enum { MODE_IDLE, MODE_WAIT, MODE_ACQ, MODE_TRK };

typedef struct {
  int data[WRC_LANES];
  int erase[WRC_LANES];
  uint32_t sb;
} tr_input_t;

typedef struct {
  int n;
  int y[WRC_TR_LANES];
  int erase[WRC_TR_LANES];
  int label[WRC_TR_LANES];
  int index[WRC_TR_LANES];
  int mu[WRC_TR_LANES];
  int count;                /* instant counter N of the cycle */
  int mode;
  int gain_p;               /* gain fields of the sector for this cycle */
  int gain_i;
  int acq_bits;
  int acq_comp;
  int trk_en;
  uint32_t sb;
} tr_cycle_t;

typedef struct {
  int valid;
  int refine;               /* integrator refinement from window c, not a load */
  int64_t r;
  int64_t psi;
  int q;
  int64_t estimate;
} tr_load_t;

typedef struct {
  int valid;
  int64_t error;
  int seq;
} tr_pending_t;

struct wrc_tr_model {
  int64_t cycle;
  int64_t words;

  tr_input_t input[TR_RING];
  tr_cycle_t cycles[TR_RING];
  int64_t p[TR_RING];
  int64_t integrator[TR_RING];
  int64_t le_p[TR_RING];
  int64_t le_i[TR_RING];
  int64_t taken[TR_RING];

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
  int tracking_cycles;
  tr_load_t load;           /* load of the open sector, once it happened */

  /* zero-phase start on the inputs */
  int zps_active;
  int zps_refine;
  int64_t zps_start;
  int zps_skip;
  int zps_i[3];
  int zps_q[3];
  int zps_a;
  tr_load_t loads[TR_LOADS];

  /* tracking detector */
  int64_t h;
  tr_pending_t pending[TR_RING];
  int prev_y3;
  int prev_a[2];            /* levels of lanes 2 and 3 of the previous eq word */
  int64_t prev_level3;      /* ideal level that word formed for its lane 3 */
  int g1;
  int g2;

  /* registered outputs */
  wrc_tr_out_t next;
};

void wrc_tr_zone_reset_values(wrc_tr_zone_t *zone) {
  memset(zone, 0, sizeof(*zone));
  zone->acq_kp1 = 3;
  zone->acq_kp2 = 4;
  zone->trk_kp1 = (8 << 5) | 9;
  zone->trk_kp2 = (8 << 5) | 11;
  zone->trk_ki1 = (8 << 5) | 15;
  zone->trk_ki2 = (8 << 5) | 19;
}

void wrc_tr_cfg_reset_values(wrc_tr_cfg_t *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->zps_skip = 1;
  cfg->freq_preset = 1;
  cfg->acq_bits = 94;
  cfg->acq_gear = 10;
  cfg->acq_comp = 2;
  cfg->trk_en = 1;
  cfg->trk_gear = 512;
  cfg->freq_refine = 1;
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

int wrc_tr_integrator(const wrc_tr_model_t *m) { return (int)m->integrator[(m->words - 12) & TR_MASK]; }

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

int wrc_tr_cordic(int i_sum, int q_sum) {
  int64_t x;
  int64_t y;
  int64_t z;
  if (q_sum >= 0) {
    x = 8LL * q_sum;
    y = -8LL * i_sum;
    z = 16384;
  } else {
    x = -8LL * q_sum;
    y = 8LL * i_sum;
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

static void add_load(wrc_tr_model_t *m, const tr_load_t *load) {
  for (int i = 0; i < TR_LOADS; i++) {
    if (!m->loads[i].valid) {
      m->loads[i] = *load;
      return;
    }
  }
  m->loads[0] = *load;
}

/* windows a and b give the load, window c the refinement */
static void zps_finish(wrc_tr_model_t *m) {
  int za = wrc_tr_cordic(m->zps_i[0], m->zps_q[0]);
  int zb = wrc_tr_cordic(m->zps_i[1], m->zps_q[1]);
  int d = wrap16((int64_t)zb - za);
  int64_t zr = mod((int64_t)za + shr(d, 1), 65536);
  int64_t u = mod(-zr, 65536);
  int64_t v = u - 8192;
  int e = wrap16((int64_t)za - zb);
  int unused = 0;
  tr_load_t load;
  memset(&load, 0, sizeof(load));
  load.valid = 1;
  load.r = m->zps_start + m->zps_skip + 4;
  load.psi = 1024 * mod(v, 16384);
  load.q = (int)mod(-shr(v, 14), 4);
  load.estimate = sat24(1024LL * e, &unused);
  add_load(m, &load);
  m->zps_a = za;
}

static void zps_refine(wrc_tr_model_t *m) {
  int zc = wrc_tr_cordic(m->zps_i[2], m->zps_q[2]);
  tr_load_t load;
  memset(&load, 0, sizeof(load));
  load.valid = 1;
  load.refine = 1;
  load.r = m->zps_start + m->zps_skip + 16;
  load.estimate = 256LL * wrap16((int64_t)m->zps_a - zc);
  add_load(m, &load);
}

static const tr_load_t *find_load(const wrc_tr_model_t *m, int64_t r, int refine) {
  for (int i = 0; i < TR_LOADS; i++) {
    if (m->loads[i].valid && m->loads[i].r == r && m->loads[i].refine == refine) {
      return &m->loads[i];
    }
  }
  return NULL;
}

static void zps_take(wrc_tr_model_t *m, int64_t index, const tr_input_t *word, const wrc_tr_cfg_t *cfg) {
  if (wrc_sb_flag(word->sb, WRC_SB_SOS)) {
    m->zps_active = 1;
    m->zps_refine = 1;
    m->zps_start = index;
    m->zps_skip = cfg->zps_skip & 3;
    memset(m->zps_i, 0, sizeof(m->zps_i));
    memset(m->zps_q, 0, sizeof(m->zps_q));
  }
  if (!m->zps_active) {
    return;
  }
  int64_t offset = index - m->zps_start - m->zps_skip;

  /* an eos before the load cycle cancels both, one before r2 the refinement */
  if (wrc_sb_flag(word->sb, WRC_SB_EOS) && offset < 4) {
    m->zps_active = 0;
    return;
  }
  if (wrc_sb_flag(word->sb, WRC_SB_EOS) && offset < 16) {
    m->zps_refine = 0;
    if (offset >= 8) {
      m->zps_active = 0;
      return;
    }
  }
  int window = offset >= 0 && offset < 4 ? 0 : offset >= 4 && offset < 8 ? 1 : offset >= 16 && offset < 20 ? 2 : -1;
  if (window < 0) {
    return;
  }
  m->zps_i[window] += word->data[0] - word->data[2];
  m->zps_q[window] += word->data[3] - word->data[1];
  if (offset == 7) {
    zps_finish(m);
    m->zps_active = m->zps_refine;
  } else if (offset == 19) {
    zps_refine(m);
    m->zps_active = 0;
  }
}

static int64_t gain(int64_t error, int field) {
  int mantissa = (field >> 5) & 15;
  int shift = field & 31;
  int unused = 0;
  if (mantissa == 0) {
    return 0;
  }
  return clamp(shr(error * mantissa * 4096, shift), -(1LL << 31), (1LL << 31) - 1, &unused);
}

/* stage a: loop error of cycle k */
static void detector(wrc_tr_model_t *m, int64_t k) {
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
  } else if (c->mode == MODE_TRK && c->trk_en) {
    int64_t hk = m->taken[(k + 15) & TR_MASK];
    le_p = gain(hk, c->gain_p);
    le_i = gain(hk, c->gain_i);
  }
  m->le_p[k & TR_MASK] = le_p;
  m->le_i[k & TR_MASK] = le_i;
}

/* stage g: correction of cycle k + 6 and integrator of cycle k + 7 */
static void loop_filter(wrc_tr_model_t *m, int64_t k, int freeze) {
  int64_t *p = m->p;
  int64_t *integrator = m->integrator;
  int phase_sat = 0;
  int freq_sat = 0;
  if (freeze) {
    p[(k + 6) & TR_MASK] = 0;
    integrator[(k + 7) & TR_MASK] = integrator[(k + 6) & TR_MASK];
  } else {
    int64_t comp = 0;
    int c = m->cycles[k & TR_MASK].acq_comp & 7;
    if (c && m->cycles[k & TR_MASK].mode == MODE_ACQ) {
      comp = shr(p[(k + 5) & TR_MASK], c) +
             shr(p[(k + 4) & TR_MASK] + p[(k + 3) & TR_MASK] + p[(k + 2) & TR_MASK] + p[(k + 1) & TR_MASK], c);
    }
    p[(k + 6) & TR_MASK] = clamp(m->le_p[k & TR_MASK] - comp, -TR_P_LIMIT, TR_P_LIMIT - 1, &phase_sat);
    integrator[(k + 7) & TR_MASK] = sat24(integrator[(k + 6) & TR_MASK] + m->le_i[k & TR_MASK], &freq_sat);
  }

  /* the zps presets replace the update that makes their cycle's integrator */
  const tr_load_t *refine = find_load(m, k + 7, 1);
  if (refine && m->latched.freq_refine) {
    integrator[(k + 7) & TR_MASK] = refine->estimate;
    freq_sat = 0;
  }
  const tr_load_t *load = find_load(m, k + 7, 0);
  if (load && m->latched.freq_preset) {
    integrator[(k + 7) & TR_MASK] = load->estimate;
    freq_sat = 0;
  }
  m->next.evt_phase_sat = phase_sat;
  m->next.evt_freq_sat = freq_sat;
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
    m->tracking_cycles = 0;
    memset(&m->load, 0, sizeof(m->load));
    /* commit replaces the integrator update of this step */
    m->integrator[(k + 2) & TR_MASK] = 256LL * wrc_signed((uint32_t)zone[wrc_sb_zone(word->sb)].freq_init, 16);
    m->next.evt_freq_sat = 0;
  }

  /* a load applies in the load cycle even when that cycle carries eos */
  const tr_load_t *load = NULL;
  if (m->open) {
    load = find_load(m, k, 0);
    if (load && load->r >= m->start) {
      m->load = *load;
    } else {
      load = NULL;
    }
  }
  for (int i = 0; i < TR_LOADS; i++) {
    if (m->loads[i].valid && m->loads[i].r <= k) {
      m->loads[i].valid = 0;
    }
  }

  /* mode of the cycle */
  if (!m->open || eos) {
    c->mode = MODE_IDLE;
  } else if (!m->load.valid) {
    c->mode = MODE_WAIT;
  } else if (m->count < m->latched.acq_bits) {
    c->mode = MODE_ACQ;
    int first = k < m->load.r + m->latched.acq_gear;
    c->gain_p = first ? m->gains.acq_kp1 : m->gains.acq_kp2;
    c->gain_i = first ? m->gains.acq_ki1 : m->gains.acq_ki2;
  } else {
    c->mode = MODE_TRK;
    int first = m->tracking_cycles < m->latched.trk_gear;
    c->gain_p = first ? m->gains.trk_kp1 : m->gains.trk_kp2;
    c->gain_i = first ? m->gains.trk_ki1 : m->gains.trk_ki2;
    m->tracking_cycles++;
  }
  c->count = m->count;
  c->acq_bits = m->latched.acq_bits;
  c->acq_comp = m->latched.acq_comp;
  c->trk_en = m->latched.trk_en;

  if (eos && m->open) {
    m->next.wb.valid = 1;
    m->next.wb.seq = m->seq;
    m->next.wb.freq = (int)shr(m->integrator[(k + 1) & TR_MASK], 8);
    m->open = 0;
  }

  /* instants */
  int64_t psi = m->phi + m->p[k & TR_MASK];
  int q = m->q;
  if (load) {
    m->p[k & TR_MASK] = 0;
    psi = load->psi;
    q = load->q;
  }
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
  }

  m->phi = x[n] - TR_CYCLE;
  m->q = (q + n) & 3;
  m->count = m->count + n > 255 ? 255 : m->count + n;
}

static void eq_error(wrc_tr_model_t *m, const wrc_word_t *eq) {
  if (wrc_sb_flag(eq->sb, WRC_SB_SOS)) {
    m->g1 = wrc_desc_g1(eq->desc);
    m->g2 = wrc_desc_g2(eq->desc);
  }
  int a[6];
  int y[5];
  a[0] = m->prev_a[0];
  a[1] = m->prev_a[1];
  y[0] = m->prev_y3;
  for (int i = 0; i < WRC_LANES; i++) {
    a[2 + i] = eq->dec[i] ? 1 : -1;
    y[1 + i] = eq->data[i];
  }

  /* level[0] is l[-1], kept from the previous word with the target it had */
  int64_t level[5];
  level[0] = m->prev_level3;
  for (int i = 1; i < 5; i++) {
    level[i] = 64LL * a[i + 1] + (int64_t)m->g1 * a[i] + (int64_t)m->g2 * a[i - 1];
  }
  int64_t d = 0;
  for (int i = 1; i < 5; i++) {
    if (y[i] == WRC_ERASED || y[i - 1] == WRC_ERASED) {
      continue;
    }
    d += (int64_t)y[i] * level[i - 1] - (int64_t)y[i - 1] * level[i];
  }
  tr_pending_t *slot = &m->pending[(m->cycle + 3) & TR_MASK];
  slot->valid = 1;
  slot->error = d;
  slot->seq = wrc_sb_seq(eq->sb);
  m->prev_a[0] = a[4];
  m->prev_a[1] = a[5];
  m->prev_level3 = level[4];
  m->prev_y3 = eq->data[3];
}

void wrc_tr_step(wrc_tr_model_t *m, const wrc_word_t *fe, const wrc_word_t *eq, int freeze,
                 const wrc_tr_zone_t zone[WRC_ZONES], const wrc_tr_cfg_t *cfg, wrc_tr_out_t *out) {
  *out = m->next;
  memset(&m->next, 0, sizeof(m->next));

  /* tracking error due at the end of this cycle */
  tr_pending_t due = m->pending[m->cycle & TR_MASK];
  memset(&m->pending[m->cycle & TR_MASK], 0, sizeof(tr_pending_t));
  int64_t add = due.valid && due.seq == m->seq ? due.error : 0;
  if (eq->valid) {
    eq_error(m, eq);
  }

  int unused = 0;
  if (fe->valid) {
    int64_t index = m->words++;
    tr_input_t *word = &m->input[index & TR_MASK];
    for (int i = 0; i < WRC_LANES; i++) {
      word->data[i] = fe->data[i];
      word->erase[i] = fe->erase[i] != 0;
    }
    word->sb = fe->sb;

    zps_take(m, index, word, cfg);
    loop_filter(m, index - 17, freeze);
    if (index >= WRC_TR_NCO_DELAY) {
      nco(m, index - WRC_TR_NCO_DELAY, zone, cfg);
    }
    if (index >= 16) {
      detector(m, index - 16);
    }
    m->taken[index & TR_MASK] = m->h;
    m->h = sat24(add, &unused);

    /* output register of the word that left stage f3 */
    if (index >= 15) {
      int64_t k = index - 15;
      const tr_cycle_t *c = &m->cycles[k & TR_MASK];
      wrc_word_t *o = &m->next.word;
      o->valid = 1;
      o->count = c->n;
      for (int j = 0; j < c->n; j++) {
        o->data[j] = c->y[j];
        o->erase[j] = c->erase[j];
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
