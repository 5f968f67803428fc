#include <stdlib.h>
#include <string.h>

#include "wrc_model.h"

/* samples kept by position: the filter span and the look-ahead of the newest word */
#define EQ_HISTORY 64
#define EQ_MASK (EQ_HISTORY - 1)
#define EQ_SLOTS 16
#define EQ_SLOT_MASK (EQ_SLOTS - 1)
#define EQ_UPDATE_DELAY 9
#define EQ_TAP_MAX ((1 << 23) - 1)
#define EQ_TARGET_MAX ((1 << 19) - 1)
#define EQ_CODE_MAX ((1 << 11) - 1)
#define EQ_TARGET_CODE_MAX 127
#define EQ_RECORD_DELAY 2
#define EQ_RING 4

/* what one input word leaves for later cycles */
typedef struct {
  int present;
  wrc_eq_out_t out;         /* eq_ word, te_ and dd_ records */
  int seq;
  int eos;
  int sum_taps[WRC_EQ_TAPS];
  int sum_g1;
  int sum_g2;
} eq_slot_t;

struct wrc_eq_model {
  int64_t cycle;

  /* sample history by position */
  int64_t position;
  int x[EQ_HISTORY];
  int erased[EQ_HISTORY];
  int track[EQ_HISTORY];
  int dec[EQ_HISTORY];

  /* the last position of the previous word */
  int last_y;
  int last_level;
  int last_ok;

  /* working set with its fraction bits, the taps held a cycle earlier, and what the commit latched */
  int64_t work_taps[WRC_EQ_TAPS];
  int64_t earlier_taps[WRC_EQ_TAPS];
  int64_t work_g1;
  int target_sum;
  int committed_g1;
  int committed_g2;
  int tap_shift;
  int target_shift;
  int adapt_taps;
  int adapt_target;
  int seq;

  eq_slot_t slot[EQ_SLOTS];
  wrc_eq_wb_t record[EQ_RING];
  int64_t record_due[EQ_RING];
  int limit_next;
};

void wrc_eq_set_reset_values(wrc_eq_set_t *set) {
  memset(set, 0, sizeof(*set));
  set->taps[WRC_EQ_CURSOR] = 1024;
  set->g1 = 64;
  set->g2 = 0;
  set->tap_shift = 14;
  set->target_shift = 13;
}

wrc_eq_model_t *wrc_eq_new(void) {
  wrc_eq_model_t *m = malloc(sizeof(*m));
  if (m) {
    memset(m, 0, sizeof(*m));
    wrc_eq_reset(m);
  }
  return m;
}

void wrc_eq_free(wrc_eq_model_t *m) { free(m); }

void wrc_eq_reset(wrc_eq_model_t *m) {
  int64_t cycle = m->cycle;
  memset(m, 0, sizeof(*m));
  m->cycle = cycle;
  for (int n = 0; n < EQ_HISTORY; n++) {
    m->erased[n] = 1;
  }
  for (int i = 0; i < EQ_RING; i++) {
    m->record_due[i] = -1;
  }
}

static int64_t floor_shift(int64_t value, int shift) {
  if (shift <= 0) {
    return value;
  }
  if (shift > 62) {
    return value < 0 ? -1 : 0;
  }
  return value >= 0 ? value >> shift : -((-value + (1LL << shift) - 1) >> shift);
}

static int64_t clamp(int64_t value, int64_t limit, int *clamped) {
  if (value > limit) {
    *clamped = 1;
    return limit;
  }
  if (value < -limit - 1) {
    *clamped = 1;
    return -limit - 1;
  }
  return value;
}

static int sign(int value) { return (value > 0) - (value < 0); }

/* g2 follows g1 so that g1 + g2 keeps the committed sum */
static int second_target_code(int sum, int g1, int *clamped) {
  int limited = 0;
  int g2 = (int)clamp((int64_t)sum - g1, EQ_TARGET_CODE_MAX, &limited);
  if (clamped) {
    *clamped = limited;
  }
  return g2;
}

int wrc_eq_filter(const int taps[WRC_EQ_TAPS], const int x[WRC_EQ_TAPS], int *saturated) {
  int64_t acc = 0;
  for (int j = 0; j < WRC_EQ_TAPS; j++) {
    acc += (int64_t)taps[j] * x[j];
  }
  int64_t y = floor_shift(acc + 512, 10);
  *saturated = y > WRC_EQ_MAX || y < -WRC_EQ_MAX;
  if (y > WRC_EQ_MAX) {
    y = WRC_EQ_MAX;
  }
  if (y < -WRC_EQ_MAX) {
    y = -WRC_EQ_MAX;
  }
  return (int)y;
}

int wrc_eq_decide(int y, int d1, int d2, int g1, int g2) {
  if (y == WRC_ERASED) {
    return 0;
  }
  int s1 = 2 * d1 - 1;
  int s2 = 2 * d2 - 1;
  return 2 * y - s1 * g1 - s2 * g2 >= 0;
}

void wrc_eq_codes(const wrc_eq_model_t *m, wrc_eq_set_t *set) {
  for (int j = 0; j < WRC_EQ_TAPS; j++) {
    set->taps[j] = (int)floor_shift(m->work_taps[j], 12);
  }
  set->g1 = (int)floor_shift(m->work_g1, 12);
  set->g2 = second_target_code(m->target_sum, set->g1, NULL);
}

/* the update of a word, at the end of its update cycle, with the leakage of the taps held a cycle earlier */
static void apply_update(wrc_eq_model_t *m, const eq_slot_t *slot, int *clamped) {
  if (m->adapt_taps) {
    for (int j = 0; j < WRC_EQ_TAPS; j++) {
      if (j >= WRC_EQ_CURSOR - 1 && j <= WRC_EQ_CURSOR + 1) {
        continue;
      }
      int64_t step = floor_shift((int64_t)slot->sum_taps[j] * 4096, m->tap_shift);
      int64_t leak = floor_shift(m->earlier_taps[j], m->tap_shift);
      m->work_taps[j] = clamp(m->work_taps[j] - step - leak, EQ_TAP_MAX, clamped);
    }
  }
  if (m->adapt_target) {
    int64_t step = floor_shift((int64_t)(slot->sum_g1 - slot->sum_g2) * 4096, m->target_shift + 1);
    m->work_g1 = clamp(m->work_g1 + step, EQ_TARGET_MAX, clamped);
    int g2_clamped;
    second_target_code(m->target_sum, (int)floor_shift(m->work_g1, 12), &g2_clamped);
    *clamped |= g2_clamped;
  }
}

static void commit(wrc_eq_model_t *m, const wrc_eq_set_t *zone, const wrc_eq_cfg_t *cfg, int seq) {
  for (int j = 0; j < WRC_EQ_TAPS; j++) {
    m->work_taps[j] = 4096LL * zone->taps[j];
  }
  m->work_g1 = 4096LL * zone->g1;
  m->target_sum = zone->g1 + zone->g2;
  m->committed_g1 = zone->g1;
  m->committed_g2 = zone->g2;
  m->tap_shift = zone->tap_shift;
  m->target_shift = zone->target_shift;
  m->adapt_taps = cfg->adapt_taps != 0;
  m->adapt_target = cfg->adapt_target != 0;
  m->seq = seq;
}

/* filter, detector, loop errors and lms sums of one word, with the working set of the next cycle */
static void take_word(wrc_eq_model_t *m, const wrc_word_t *tr, eq_slot_t *slot) {
  memset(slot, 0, sizeof(*slot));
  slot->present = 1;
  wrc_eq_set_t set;
  wrc_eq_codes(m, &set);

  int count = tr->count < 0 ? 0 : tr->count > WRC_TR_LANES ? WRC_TR_LANES : tr->count;
  wrc_word_t *word = &slot->out.word;
  word->valid = 1;
  word->count = count;
  uint32_t keep = (1u << WRC_SB_SOS) | (1u << WRC_SB_EOS) | (((1u << WRC_SEQ_W) - 1) << WRC_SB_SEQ_LSB) |
                  (((1u << WRC_ZONE_W) - 1) << WRC_SB_ZONE_LSB) | (((1u << WRC_TAG_W) - 1) << WRC_SB_TAG_LSB);
  word->sb = tr->sb & keep;
  word->desc = ((uint64_t)(m->committed_g1 & 0xff) << WRC_DESC_G1_LSB) |
               ((uint64_t)(m->committed_g2 & 0xff) << WRC_DESC_G2_LSB);
  slot->seq = wrc_sb_seq(tr->sb);
  slot->eos = wrc_sb_flag(tr->sb, WRC_SB_EOS);

  int64_t te = 0;
  int te_count = 0;
  int dc = 0;
  int agc = 0;
  for (int i = 0; i < count; i++) {
    int64_t n = m->position++;
    m->x[n & EQ_MASK] = tr->erase[i] ? 0 : tr->data[i];
    m->erased[n & EQ_MASK] = tr->erase[i] != 0;
    m->track[n & EQ_MASK] = tr->track[i] != 0;

    /* output position m = n - 8 */
    int64_t p = n - 8;
    int span[WRC_EQ_TAPS];
    for (int j = 0; j < WRC_EQ_TAPS; j++) {
      span[j] = m->x[(p + 8 - j) & EQ_MASK];
    }
    int saturated = 0;
    int y = m->erased[p & EQ_MASK] ? WRC_ERASED : wrc_eq_filter(set.taps, span, &saturated);
    if (saturated && !m->erased[p & EQ_MASK]) {
      slot->out.saturation = 1;
    }
    int d1 = m->dec[(p - 1) & EQ_MASK];
    int d2 = m->dec[(p - 2) & EQ_MASK];
    int d = wrc_eq_decide(y, d1, d2, set.g1, set.g2);
    m->dec[p & EQ_MASK] = d;
    word->data[i] = y;
    word->dec[i] = d;

    int a0 = 2 * d - 1;
    int a1 = 2 * d1 - 1;
    int a2 = 2 * d2 - 1;
    int level = 64 * a0 + set.g1 * a1 + set.g2 * a2;
    int diff = 2 * y - level;
    int ok = m->track[p & EQ_MASK];
    for (int64_t q = p - 7; q <= p + 8; q++) {
      if (m->erased[q & EQ_MASK]) {
        ok = 0;
      }
    }

    if (ok) {
      dc += diff;
      agc += -sign(level) * diff;
      int u = sign(diff);
      for (int j = 0; j < WRC_EQ_TAPS; j++) {
        slot->sum_taps[j] += u * span[j];
      }
      slot->sum_g1 += u * a1;
      slot->sum_g2 += u * a2;
    }
    if (ok && m->last_ok) {
      te += (int64_t)y * m->last_level - (int64_t)m->last_y * level;
      te_count++;
    }
    m->last_y = y;
    m->last_level = level;
    m->last_ok = ok;
  }

  slot->out.te.valid = 1;
  slot->out.te.seq = slot->seq;
  slot->out.te.error = (int)te;
  slot->out.te.count = te_count;
  slot->out.dd.valid = 1;
  slot->out.dd.seq = slot->seq;
  slot->out.dd.dc_error = dc;
  slot->out.dd.agc_error = agc;
}

void wrc_eq_step(wrc_eq_model_t *m, const wrc_word_t *tr, const wrc_eq_set_t zone[WRC_ZONES],
                 const wrc_eq_cfg_t *cfg, wrc_eq_out_t *out) {
  memset(out, 0, sizeof(*out));
  wrc_eq_peek(m, out);
  m->record[m->cycle % EQ_RING].valid = 0;
  m->limit_next = 0;
  int64_t held[WRC_EQ_TAPS];
  memcpy(held, m->work_taps, sizeof(held));

  /* end of the cycle: the update of the word nine cycles back, its record, then the commit */
  eq_slot_t *due = &m->slot[(m->cycle - EQ_UPDATE_DELAY) & EQ_SLOT_MASK];
  int commit_now = tr->valid && wrc_sb_flag(tr->sb, WRC_SB_SOS);
  if (due->present) {
    int same = due->seq == m->seq;
    if (!cfg->freeze && !commit_now && same) {
      int clamped = 0;
      apply_update(m, due, &clamped);
      m->limit_next = clamped;
    }
    if (due->eos && same && !commit_now) {
      /* the record rounds to the nearest code */
      int slot_index = (int)((m->cycle + EQ_RECORD_DELAY) % EQ_RING);
      wrc_eq_wb_t *record = &m->record[slot_index];
      memset(record, 0, sizeof(*record));
      record->valid = 1;
      record->seq = due->seq;
      int ignored = 0;
      for (int j = 0; j < WRC_EQ_TAPS; j++) {
        record->set.taps[j] = (int)clamp(floor_shift(m->work_taps[j] + 2048, 12), EQ_CODE_MAX, &ignored);
      }
      record->set.g1 = (int)clamp(floor_shift(m->work_g1 + 2048, 12), EQ_TARGET_CODE_MAX, &ignored);
      record->set.g2 = second_target_code(m->target_sum, record->set.g1, NULL);
      m->record_due[slot_index] = m->cycle + EQ_RECORD_DELAY;
    }
  }
  if (commit_now) {
    commit(m, &zone[wrc_sb_zone(tr->sb)], cfg, wrc_sb_seq(tr->sb));
  }
  memcpy(m->earlier_taps, held, sizeof(held));

  eq_slot_t *slot = &m->slot[m->cycle & EQ_SLOT_MASK];
  memset(slot, 0, sizeof(*slot));
  if (tr->valid) {
    take_word(m, tr, slot);
  }
  m->cycle++;
}

/* outputs of the coming cycle, which depend on no input of that cycle */
void wrc_eq_peek(const wrc_eq_model_t *m, wrc_eq_out_t *out) {
  memset(out, 0, sizeof(*out));
  const eq_slot_t *word = &m->slot[(m->cycle - WRC_EQ_LATENCY) & EQ_SLOT_MASK];
  const eq_slot_t *record = &m->slot[(m->cycle - WRC_EQ_RECORD_LATENCY) & EQ_SLOT_MASK];
  if (m->cycle >= WRC_EQ_LATENCY && word->present) {
    out->word = word->out.word;
    out->saturation = word->out.saturation;
  }
  if (m->cycle >= WRC_EQ_RECORD_LATENCY && record->present) {
    out->te = record->out.te;
    out->dd = record->out.dd;
  }
  const wrc_eq_wb_t *written_back = &m->record[m->cycle % EQ_RING];
  if (written_back->valid && m->record_due[m->cycle % EQ_RING] == m->cycle) {
    out->wb = *written_back;
  }
  out->adapt_limit = m->limit_next;
}
