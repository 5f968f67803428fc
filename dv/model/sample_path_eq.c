#include <stdlib.h>
#include <string.h>

#include "wrc_model.h"

/* samples kept: the current word and the four before it */
#define EQ_HISTORY 20
#define EQ_PIPE 8

struct wrc_eq_model {
  wrc_eq_set_t set;
  int x[EQ_HISTORY];
  int erased[EQ_HISTORY];
  int position;
  int d1;
  int d2;
  int started;

  wrc_eq_out_t pipe[EQ_PIPE];
  int64_t cycle;
  int freeze_before;
  wrc_eq_wb_t wb_next;
};

void wrc_eq_set_reset_values(wrc_eq_set_t *set) {
  memset(set, 0, sizeof(*set));
  set->taps[WRC_EQ_CURSOR] = 1024;
  set->g1 = 64;
  set->g2 = 0;
}

wrc_eq_model_t *wrc_eq_new(void) {
  wrc_eq_model_t *m = malloc(sizeof(*m));
  if (m) {
    wrc_eq_reset(m);
  }
  return m;
}

void wrc_eq_free(wrc_eq_model_t *m) { free(m); }

void wrc_eq_reset(wrc_eq_model_t *m) { memset(m, 0, sizeof(*m)); }

static int floor_shift(int64_t value, int shift) {
  /* arithmetic shift right, floor for negative values */
  return (int)(value >= 0 ? value >> shift : -((-value + (1LL << shift) - 1) >> shift));
}

int wrc_eq_filter(const int taps[WRC_EQ_TAPS], const int x[WRC_EQ_TAPS], int *saturated) {
  int64_t acc = 0;
  for (int j = 0; j < WRC_EQ_TAPS; j++) {
    acc += (int64_t)taps[j] * x[j];
  }
  int y = floor_shift(acc + 512, 10);
  *saturated = y > WRC_EQ_MAX || y < -WRC_EQ_MAX;
  if (y > WRC_EQ_MAX) {
    y = WRC_EQ_MAX;
  }
  if (y < -WRC_EQ_MAX) {
    y = -WRC_EQ_MAX;
  }
  return y;
}

int wrc_eq_decide(int y, int d1, int d2, int g1, int g2, int *error) {
  int s1 = 2 * d1 - 1;
  int s2 = 2 * d2 - 1;
  int d;
  if (y == WRC_ERASED) {
    d = 0;
  } else {
    d = 2 * y - s1 * g1 - s2 * g2 >= 0;
  }
  *error = 2 * y - 64 * (2 * d - 1) - s1 * g1 - s2 * g2;
  return d;
}

static int wrap11(int value) {
  value &= (1 << WRC_EQ_ERROR_W) - 1;
  return value >= (1 << (WRC_EQ_ERROR_W - 1)) ? value - (1 << WRC_EQ_ERROR_W) : value;
}

void wrc_eq_step(wrc_eq_model_t *m, const wrc_word_t *al, const wrc_eq_set_t zone[WRC_ZONES],
                 int freeze, wrc_eq_out_t *out) {
  wrc_eq_out_t produced;
  memset(&produced, 0, sizeof(produced));

  if (al->valid) {
    int sos = wrc_sb_flag(al->sb, WRC_SB_SOS);
    if (sos) {
      m->set = zone[wrc_sb_zone(al->sb)];
      memset(m->x, 0, sizeof(m->x));
      memset(m->erased, 0, sizeof(m->erased));
      m->position = 0;
      m->d1 = 0;
      m->d2 = 0;
    }

    /* shift in one word */
    memmove(m->x, m->x + WRC_LANES, (EQ_HISTORY - WRC_LANES) * sizeof(int));
    memmove(m->erased, m->erased + WRC_LANES, (EQ_HISTORY - WRC_LANES) * sizeof(int));
    for (int i = 0; i < WRC_LANES; i++) {
      m->erased[EQ_HISTORY - WRC_LANES + i] = al->erase[i] != 0;
      m->x[EQ_HISTORY - WRC_LANES + i] = al->erase[i] ? 0 : al->data[i];
    }

    /* the newest sample, position + 3, sits at EQ_HISTORY - 1 */
    wrc_word_t *word = &produced.word;
    word->valid = 1;
    for (int i = 0; i < WRC_LANES; i++) {
      int m_pos = m->position + i;
      int n = m_pos - 8;
      int y;
      int saturated = 0;
      if (n < 0) {
        y = WRC_ERASED;
      } else {
        int base = EQ_HISTORY - 1 - (m->position + 3 - n);
        if (m->erased[base]) {
          y = WRC_ERASED;
        } else {
          int span[WRC_EQ_TAPS];
          for (int j = 0; j < WRC_EQ_TAPS; j++) {
            span[j] = m->x[base + 8 - j];
          }
          y = wrc_eq_filter(m->set.taps, span, &saturated);
        }
      }
      int error;
      int d = wrc_eq_decide(y, m->d1, m->d2, m->set.g1, m->set.g2, &error);
      m->d2 = m->d1;
      m->d1 = d;
      word->data[i] = y;
      word->dec[i] = d;
      word->error[i] = y == WRC_ERASED ? 0 : wrap11(error);
      if (saturated) {
        produced.saturation = 1;
      }
    }
    uint32_t keep = (1u << WRC_SB_SOS) | (1u << WRC_SB_EOS) |
                    (((1u << WRC_SEQ_W) - 1) << WRC_SB_SEQ_LSB) |
                    (((1u << WRC_ZONE_W) - 1) << WRC_SB_ZONE_LSB) |
                    (((1u << WRC_TAG_W) - 1) << WRC_SB_TAG_LSB);
    word->sb = al->sb & keep;
    word->desc = ((uint64_t)(m->set.g1 & 0xff) << WRC_DESC_G1_LSB) |
                 ((uint64_t)(m->set.g2 & 0xff) << WRC_DESC_G2_LSB);
    m->position += WRC_LANES;
  }

  /* write-back the cycle after the eos word */
  wrc_eq_wb_t wb = m->wb_next;
  memset(&m->wb_next, 0, sizeof(m->wb_next));
  if (al->valid && wrc_sb_flag(al->sb, WRC_SB_EOS)) {
    m->wb_next.valid = 1;
    m->wb_next.seq = wrc_sb_seq(al->sb);
    m->wb_next.set = m->set;
  }

  /* fixed latency */
  int slot = (int)(m->cycle % WRC_EQ_LATENCY);
  *out = m->pipe[slot];
  m->pipe[slot] = produced;
  if (m->freeze_before) {
    memset(out->word.error, 0, sizeof(out->word.error));
  }
  m->freeze_before = freeze != 0;
  out->wb = wb;
  m->cycle++;
}

void wrc_eq_peek(const wrc_eq_model_t *m, wrc_eq_out_t *out) {
  *out = m->pipe[m->cycle % WRC_EQ_LATENCY];
  if (m->freeze_before) {
    memset(out->word.error, 0, sizeof(out->word.error));
  }
  out->wb = m->wb_next;
}
