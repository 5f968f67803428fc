#include <limits.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "wrc_model.h"

#define NS_QUEUE 32
#define NS_DELAY 12
#define NS_PENDING 4
#define NS_Q_MIN (-131072)
#define NS_Q_MAX 131071
#define NS_V_MAX 16777215
#define NS_BLOCK_BITS 64

/* a taken sector: its committed values and its codeword samples */
typedef struct {
  int seq;
  int zone;
  int g1;
  int g2;
  int state;
  wrc_ns_coef_t coef;
  wrc_ns_cfg_t cfg;
  int step;                 /* predictor step of the zone's gear at the commit */
  int coarse;
  int epoch;
  int history[2];           /* y[-2], y[-1] */
  int *y;
  int samples;
  int alloc;
  int storing;              /* between the cws and the cwe word */
  int closed;               /* its last fr_ word has arrived */
  int aborted;
  int slot;                 /* of the sample buffer, or -1 when not known */
  int64_t id;               /* order of its sos word */
  int start;                /* starts of its seq counted at its own sector start */
  int overwritten;          /* words of its slot completed since by later sectors, all once one has ended */
  int written;              /* words of its slot that later sectors really completed */
  int lost;
  int lost_unwritten;
  int reused;               /* a sector start has taken its seq since it was taken */
} ns_sector_t;

/* the state of one run of decisions */
typedef struct {
  int active;
  int beat;
  int64_t bit;
  int a[4];                 /* a[k-1] .. a[k-4] */
  int y[2];                 /* y[k-1], y[k-2] */
  int e[2];                 /* E(k-1), E(k-2) */
  int64_t state_q1[WRC_NS_PATTERNS][3];
  int64_t state_q2[WRC_NS_PATTERNS][3];
  int64_t state_v[WRC_NS_PATTERNS][3];
  int n[WRC_NS_PATTERNS];
  int s1[WRC_NS_PATTERNS];
  int s2[WRC_NS_PATTERNS];
  int64_t x[WRC_NS_PATTERNS];
  int block_bits;
  uint64_t se;
  uint64_t si;
  int used;
} ns_run_t;

typedef struct {
  int64_t cycle;
  int zone;
  int seq;
  int margin;
  int epoch;
  int reused;
  wrc_ns_out_t out;
} ns_pending_t;

struct wrc_ns_model {
  int64_t cycle;
  ns_sector_t *queue[NS_QUEUE];
  int head;
  int count;
  ns_sector_t *open;        /* sector between its sos and cws words */
  int open_dropped;
  ns_sector_t *committing;  /* sector whose register fields are taken two cycles after its sos word */
  int64_t commit_cycle;
  ns_sector_t *filling;     /* taken sector whose fr_ words still arrive */
  int previous_lanes[2];
  ns_run_t run;
  ns_pending_t pending[NS_PENDING];
  int pending_count;
  int estimate[WRC_ZONES];  /* running snr estimate of each zone, 1/16 dB */
  int estimate_epoch[WRC_ZONES];
  int known[WRC_ZONES];

  /* the sector whose words the sample buffer is writing */
  int next_slot;
  int next_start;
  int start_pulse;          /* sos_pulse of this step and its seq */
  int start_seq;
  int64_t sectors;
  int writing_slot;
  int64_t writing_id;
  int writing_words;
  int writing;
  int errors;
  char error[160];
};

static const int mantissa[8] = {256, 279, 304, 332, 362, 395, 431, 470};
static const int log_table[32] = {1,  2,  3,  5,  6,  7,  9,  10, 11, 12, 13, 14, 15, 16, 17, 18,
                                  19, 20, 21, 22, 23, 24, 25, 25, 26, 27, 28, 29, 29, 30, 31, 32};

static int64_t floor_shift(int64_t value, int shift) {
  return value >= 0 ? value >> shift : -((-value + ((int64_t)1 << shift) - 1) >> shift);
}

static int64_t clamp64(int64_t value, int64_t low, int64_t high) {
  return value < low ? low : value > high ? high : value;
}

static int sgn(int64_t value) { return value > 0 ? 1 : value < 0 ? -1 : 0; }

int wrc_ns_log(uint64_t x) {
  if (x == 0) {
    return 0;
  }
  int m = 63 - __builtin_clzll(x);
  int f = m >= 5 ? (int)((x >> (m - 5)) & 31) : (int)((x << (5 - m)) & 31);
  return 32 * m + log_table[f];
}

int wrc_ns_code(int64_t q) { return (int)clamp64(floor_shift(q + 128, 8), -512, 511); }

int wrc_ns_vcode(int64_t v) { return (int)clamp64(floor_shift(wrc_ns_log((uint64_t)v) - 254, 2), 0, 127); }

int64_t wrc_ns_variance_state(int code) { return (int64_t)mantissa[code & 7] << ((code & 127) >> 3); }

static void fail(wrc_ns_model_t *m, const char *what) {
  m->errors++;
  if (m->errors == 1) {
    snprintf(m->error, sizeof(m->error), "cycle %lld: %s", (long long)m->cycle, what);
  }
}

wrc_ns_model_t *wrc_ns_new(void) {
  wrc_ns_model_t *m = calloc(1, sizeof(*m));
  m->next_slot = -1;
  return m;
}

void wrc_ns_slot(wrc_ns_model_t *m, int slot) { m->next_slot = slot; }

void wrc_ns_start(wrc_ns_model_t *m, int start) { m->next_start = start; }

void wrc_ns_sector_start(wrc_ns_model_t *m, int seq) {
  m->start_pulse = 1;
  m->start_seq = seq & 7;
}

static void free_sector(ns_sector_t *s) {
  if (s) {
    free(s->y);
    free(s);
  }
}

void wrc_ns_reset(wrc_ns_model_t *m) {
  for (int i = 0; i < m->count; i++) {
    free_sector(m->queue[(m->head + i) % NS_QUEUE]);
  }
  if (m->open) {
    free_sector(m->open);
  }
  int64_t cycle = m->cycle;
  int errors = m->errors;
  char error[sizeof(m->error)];
  memcpy(error, m->error, sizeof(error));
  memset(m, 0, sizeof(*m));
  m->cycle = cycle;
  m->errors = errors;
  memcpy(m->error, error, sizeof(error));
  m->next_slot = -1;
}

void wrc_ns_free(wrc_ns_model_t *m) {
  if (m) {
    wrc_ns_reset(m);
    free(m);
  }
}

const char *wrc_ns_error(const wrc_ns_model_t *m) { return m->errors ? m->error : NULL; }

/* ---- fr_ side ---- */

/*
 * Slot words completed by the sector being written: word j by its fr_ word
 * 8j + 7, and every word by its eos word, whatever its length. Every earlier
 * sector of that slot still queued has lost them.
 */
static void overwrite(wrc_ns_model_t *m, uint32_t sb) {
  if (!m->writing || m->writing_slot < 0) {
    return;
  }
  m->writing_words++;
  int lines = m->writing_words / 8;
  int written = lines;
  if (wrc_sb_flag(sb, WRC_SB_EOS)) {
    lines = INT_MAX;
    written = (m->writing_words + 7) / 8;
    m->writing = 0;
  }
  for (int i = 0; i < m->count; i++) {
    ns_sector_t *q = m->queue[(m->head + i) % NS_QUEUE];
    if (q->slot == m->writing_slot && q->id < m->writing_id && q->overwritten < lines) {
      q->overwritten = lines;
    }
    if (q->slot == m->writing_slot && q->id < m->writing_id && q->written < written) {
      q->written = written;
    }
  }
}

static void store_sample(ns_sector_t *s, int value) {
  if (s->samples == s->alloc) {
    s->alloc = s->alloc ? 2 * s->alloc : 4096;
    s->y = realloc(s->y, (size_t)s->alloc * sizeof(int));
  }
  s->y[s->samples++] = value;
}

static void drop_open(wrc_ns_model_t *m) {
  if (m->committing == m->open) {
    m->committing = NULL;
  }
  free_sector(m->open);
  m->open = NULL;
}

/* the zone's register fields and the settings of the commit cycle */
static void commit(wrc_ns_model_t *m, const wrc_ns_coef_t zone[WRC_ZONES], const wrc_ns_gear_t gear[WRC_ZONES],
                   const wrc_ns_cfg_t *cfg) {
  ns_sector_t *s = m->committing;
  if (!s || m->cycle != m->commit_cycle) {
    return;
  }
  s->coef = zone[s->zone];
  s->cfg = *cfg;
  const wrc_ns_gear_t *g = &gear[s->zone];
  s->coarse = g->coarse != 0;
  s->step = (s->coarse ? g->coarse_step : g->fine_step) & 7;
  s->epoch = g->epoch & 7;
  m->committing = NULL;
}

static void fr_word(wrc_ns_model_t *m, const wrc_word_t *w, int pool_event) {
  uint32_t sb = w->valid ? w->sb : 0;
  if (wrc_sb_flag(sb, WRC_SB_SOS)) {
    if (m->open) {
      drop_open(m);
    }
    ns_sector_t *s = calloc(1, sizeof(*s));
    s->seq = wrc_sb_seq(sb);
    s->zone = wrc_sb_zone(sb);
    s->g1 = wrc_desc_g1(w->desc);
    s->g2 = wrc_desc_g2(w->desc);
    s->state = wrc_desc_state(w->desc);
    s->slot = m->next_slot;
    s->start = m->next_start;
    s->id = ++m->sectors;
    m->writing_slot = m->next_slot;
    m->writing_id = s->id;
    m->writing_words = 0;
    m->writing = 1;
    m->open = s;
    m->open_dropped = 0;
    m->committing = s;
    m->commit_cycle = m->cycle + 2;
  }

  /* a pool drop from the sos cycle to the cycle before cws */
  if (m->open && pool_event && !wrc_sb_flag(sb, WRC_SB_CWS)) {
    m->open_dropped = 1;
  }
  if (!w->valid) {
    return;
  }
  overwrite(m, sb);

  /* the sector is taken at its cws word */
  if (wrc_sb_flag(sb, WRC_SB_CWS) && m->open) {
    ns_sector_t *s = m->open;
    if (m->open_dropped) {
      drop_open(m);
    } else if (m->count == NS_QUEUE) {
      fail(m, "a sector was taken while 32 were queued");
      drop_open(m);
    } else {
      m->open = NULL;
      s->history[0] = m->previous_lanes[0];
      s->history[1] = m->previous_lanes[1];
      s->storing = 1;
      m->queue[(m->head + m->count) % NS_QUEUE] = s;
      m->count++;
      m->filling = s;
    }
  }
  ns_sector_t *f = m->filling;
  if (f && f->storing) {
    for (int i = 0; i < WRC_LANES; i++) {
      store_sample(f, w->data[i]);
    }
    if (wrc_sb_flag(sb, WRC_SB_CWE)) {
      f->storing = 0;
    }
  }
  if (f && wrc_sb_flag(sb, WRC_SB_EOS)) {
    f->closed = 1;
    f->aborted = wrc_sb_flag(sb, WRC_SB_ABORT);
    f->storing = 0;
    m->filling = NULL;
  }
  m->previous_lanes[0] = w->data[2];
  m->previous_lanes[1] = w->data[3];
}

/* ---- ns_ side ---- */

static int ideal(const int a0, const int a1, const int a2, int g1, int g2) {
  return 64 * (2 * a0 - 1) + g1 * (2 * a1 - 1) + g2 * (2 * a2 - 1);
}

static void start_run(wrc_ns_model_t *m, const ns_sector_t *s) {
  ns_run_t *r = &m->run;
  memset(r, 0, sizeof(*r));
  r->active = 1;
  for (int j = 0; j < 4; j++) {
    r->a[j] = (s->state >> j) & 1;
  }
  r->y[0] = s->history[1];
  r->y[1] = s->history[0];
  r->e[0] = 2 * r->y[0] - ideal(r->a[0], r->a[1], r->a[2], s->g1, s->g2);
  r->e[1] = 2 * r->y[1] - ideal(r->a[1], r->a[2], r->a[3], s->g1, s->g2);
  for (int c = 0; c < WRC_NS_PATTERNS; c++) {
    for (int j = 0; j < 3; j++) {
      r->state_q1[c][j] = 256 * (int64_t)s->coef.p1[c];
      r->state_q2[c][j] = 256 * (int64_t)s->coef.p2[c];
      r->state_v[c][j] = wrc_ns_variance_state(s->coef.var[c]);
    }
  }
}

/* index 0 holds the state after the latest block, 1 the one before, 2 the one before that */
static void end_block(ns_run_t *r, const ns_sector_t *s) {
  int step = s->step;
  int shift = (s->cfg.var_shift & 15) < 7 ? 7 : (s->cfg.var_shift & 15);
  for (int c = 0; c < WRC_NS_PATTERNS; c++) {
    int64_t q1 = r->state_q1[c][0];
    int64_t q2 = r->state_q2[c][0];
    int64_t v = r->state_v[c][0];
    if (!s->cfg.freeze && r->n[c] > 0) {
      q1 = clamp64(q1 + (int64_t)r->s1[c] * ((int64_t)1 << step), NS_Q_MIN, NS_Q_MAX);
      q2 = clamp64(q2 + (int64_t)r->s2[c] * ((int64_t)1 << step), NS_Q_MIN, NS_Q_MAX);
      v = clamp64(v + floor_shift(64 * r->x[c] - (int64_t)r->n[c] * r->state_v[c][1], shift), 0, NS_V_MAX);
    }
    for (int j = 2; j > 0; j--) {
      r->state_q1[c][j] = r->state_q1[c][j - 1];
      r->state_q2[c][j] = r->state_q2[c][j - 1];
      r->state_v[c][j] = r->state_v[c][j - 1];
    }
    r->state_q1[c][0] = q1;
    r->state_q2[c][0] = q2;
    r->state_v[c][0] = v;
    r->n[c] = 0;
    r->s1[c] = 0;
    r->s2[c] = 0;
    r->x[c] = 0;
  }
  r->block_bits = 0;
}

static void run_bit(ns_run_t *r, const ns_sector_t *s, int keep, int decision) {
  int64_t k = r->bit++;
  int y = k < s->samples ? s->y[k] : WRC_ERASED;
  int a0 = decision & 1;
  int i0 = ideal(a0, r->a[0], r->a[1], s->g1, s->g2);
  int e0 = 2 * y - i0;
  int c = a0 | r->a[0] << 1 | r->a[1] << 2;
  int used = keep && y != WRC_ERASED && r->y[0] != WRC_ERASED && r->y[1] != WRC_ERASED;
  if (used) {
    /* predictor codes of this block come from the state two blocks back */
    int p1 = wrc_ns_code(r->state_q1[c][1]);
    int p2 = wrc_ns_code(r->state_q2[c][1]);
    int64_t w = 256 * (int64_t)e0 - (int64_t)p1 * r->e[0] - (int64_t)p2 * r->e[1];
    int64_t rounded = clamp64(floor_shift(w + 128, 8), -1023, 1023);
    r->n[c]++;
    r->s1[c] += sgn(w) * sgn(r->e[0]);
    r->s2[c] += sgn(w) * sgn(r->e[1]);
    r->x[c] += rounded * rounded;
    r->se += (uint64_t)((int64_t)e0 * e0);
    r->si += (uint64_t)((int64_t)i0 * i0);
    r->used++;
  }
  r->a[3] = r->a[2];
  r->a[2] = r->a[1];
  r->a[1] = r->a[0];
  r->a[0] = a0;
  r->y[1] = r->y[0];
  r->y[0] = y;
  r->e[1] = r->e[0];
  r->e[0] = e0;
  r->block_bits++;
}

static void finish_run(wrc_ns_model_t *m, ns_sector_t *s) {
  ns_run_t *r = &m->run;
  ns_pending_t *p = NULL;
  if (m->pending_count == NS_PENDING) {
    fail(m, "more than four results wait for their cycle");
  } else {
    p = &m->pending[m->pending_count++];
    memset(p, 0, sizeof(*p));
    p->cycle = m->cycle + NS_DELAY;
    p->zone = s->zone;
    p->seq = s->seq;
    p->reused = s->reused;
    p->margin = s->cfg.snr_margin & 15;
    p->epoch = s->epoch;
  }
  if (!s->closed) {
    fail(m, "a run ended before the last fr_ word of its sector");
  }
  if (p && (s->aborted || s->lost)) {
    p->out.evt_discard = 1;
    p->out.lost = s->lost && !s->aborted;
    p->out.lost_unwritten = p->out.lost && s->lost_unwritten;
  } else if (p) {
    wrc_ns_out_t *o = &p->out;
    if (!s->cfg.freeze) {
      o->wb.valid = 1;
      o->wb.seq = s->seq;
      o->wb.start = s->start;
    }
    o->stat.valid = 1;
    o->stat.seq = s->seq;
    o->stat.zone = s->zone;
    o->evt_done = 1;
    o->coarse = s->coarse;
    for (int c = 0; c < WRC_NS_PATTERNS; c++) {
      o->wb.coef.p1[c] = wrc_ns_code(r->state_q1[c][0]);
      o->wb.coef.p2[c] = wrc_ns_code(r->state_q2[c][0]);
      o->wb.coef.var[c] = wrc_ns_vcode(r->state_v[c][0]);
      o->stat.mse[c] = (uint32_t)r->state_v[c][0];
    }
    if (r->used > 0) {
      int64_t difference = (int64_t)wrc_ns_log(r->si & 0xfffffffffULL) - wrc_ns_log(r->se & 0xfffffffffULL);
      o->stat.snr = (int)floor_shift(1541 * difference + 512, 10);
    }
    o->stat.bits = r->used;
    if (!o->wb.valid) {
      memset(&o->wb, 0, sizeof(o->wb));
    }
  }
  r->active = 0;
}

static void ns_beat(wrc_ns_model_t *m, const wrc_ns_beat_t *beat) {
  if (!beat->valid) {
    return;
  }
  ns_run_t *r = &m->run;
  if (beat->first) {
    if (r->active) {
      fail(m, "ns_first inside a run");
    }
    if (m->count == 0) {
      fail(m, "ns_first without a taken sector");
      return;
    }
    start_run(m, m->queue[m->head]);
  } else if (!r->active) {
    fail(m, "ns beat outside a run");
    return;
  }
  ns_sector_t *s = m->queue[m->head];
  for (int i = 0; i < WRC_LANES; i++) {
    run_bit(r, s, (beat->keep >> i) & 1, (beat->dec >> i) & 1);
  }
  if (beat->last || r->block_bits == NS_BLOCK_BITS) {
    end_block(r, s);
  }
  if (beat->last) {
    finish_run(m, s);
    if (m->filling == s) {
      m->filling = NULL;
    }
    free_sector(s);
    m->queue[m->head] = NULL;
    m->head = (m->head + 1) % NS_QUEUE;
    m->count--;
  }
}

/*
 * A record well below its zone's running snr estimate is withheld, and every
 * status moves the estimate. An estimate of another epoch does not hold, so
 * the first sector after a restart starts the estimate again.
 */
static void present(wrc_ns_model_t *m, const ns_pending_t *p, wrc_ns_out_t *out) {
  *out = p->out;
  if (!out->stat.valid) {
    return;
  }
  int z = p->zone & 3;
  int snr = wrc_signed((uint32_t)out->stat.snr, 16);
  int holds = m->known[z] && m->estimate_epoch[z] == p->epoch;
  int below = p->margin != 0 && snr < m->estimate[z] - 8 * p->margin;
  if (out->wb.valid && holds && below) {
    memset(&out->wb, 0, sizeof(out->wb));
    out->withheld = 1;
    out->evt_withheld = 1;
  }

  /* a record whose seq a later sector start has taken by t + 11 never leaves */
  if (out->wb.valid && p->reused) {
    memset(&out->wb, 0, sizeof(out->wb));
    out->evt_reused = 1;
  }
  out->fresh = out->wb.valid && m->known[z] && !holds && below;
  if (out->stat.bits > 0) {
    int moved = m->estimate[z] + (int)floor_shift(snr - m->estimate[z], 2);
    m->estimate[z] = holds ? wrc_signed((uint32_t)moved, 16) : snr;
    m->estimate_epoch[z] = p->epoch;
    m->known[z] = 1;
  }
}

/* beat n needs slot word 1 + n / 8, which a later sector must not have completed before this cycle */
static void lose_line(wrc_ns_model_t *m, const wrc_ns_beat_t *beat) {
  if (!beat->valid || m->count == 0 || (!beat->first && !m->run.active)) {
    return;
  }
  ns_sector_t *s = m->queue[m->head];
  int64_t n = beat->first ? 0 : m->run.bit / WRC_LANES;
  if (s->slot >= 0 && s->overwritten > 1 + n / 8 && !s->lost) {
    s->lost = 1;
    s->lost_unwritten = s->written <= 1 + n / 8;
  }
}

void wrc_ns_step(wrc_ns_model_t *m, const wrc_word_t *fr, const wrc_ns_beat_t *beat, int pool_event,
                 const wrc_ns_coef_t zone[WRC_ZONES], const wrc_ns_gear_t gear[WRC_ZONES], const wrc_ns_cfg_t *cfg,
                 int reset, wrc_ns_out_t *out) {
  memset(out, 0, sizeof(*out));
  if (reset) {
    wrc_ns_reset(m);
    m->cycle++;
    return;
  }
  for (int i = 0; i < m->pending_count; i++) {
    if (m->pending[i].cycle == m->cycle) {
      present(m, &m->pending[i], out);
      memmove(&m->pending[i], &m->pending[i + 1], (size_t)(m->pending_count - i - 1) * sizeof(ns_pending_t));
      m->pending_count--;
      break;
    }
  }
  lose_line(m, beat);
  commit(m, zone, gear, cfg);
  fr_word(m, fr, pool_event);
  ns_beat(m, beat);

  /* a sector start marks the taken sectors of its seq, from the take cycle to t + 11 */
  if (m->start_pulse) {
    for (int i = 0; i < m->count; i++) {
      ns_sector_t *q = m->queue[(m->head + i) % NS_QUEUE];
      q->reused |= q->seq == m->start_seq;
    }
    for (int i = 0; i < m->pending_count; i++) {
      m->pending[i].reused |= m->pending[i].seq == m->start_seq;
    }
    m->start_pulse = 0;
  }
  m->cycle++;
}
