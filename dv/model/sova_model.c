#include "sova_model.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#define METRIC_MASK 4095
#define REL_MAX 127
#define BRANCH_MAX 255
#define LLR_MAX 31

static int64_t shift_floor(int64_t value, int bits) {
  return value >= 0 ? value >> bits : -((-value + ((int64_t)1 << bits) - 1) >> bits);
}

void wrc_np_coef_reset(wrc_np_coef_t *coef) {
  for (int c = 0; c < WRC_SOVA_PATTERNS; c++) {
    coef->p1[c] = 0;
    coef->p2[c] = 0;
    coef->var[c] = 56;
  }
}

int wrc_sova_rom_s(int code) {
  return (int)lround(4096.0 * sqrt(2.0) * pow(2.0, -(double)code / 16.0));
}

int wrc_sova_rom_l(int code) { return (int)lround((double)code * log(2.0) / 4.0); }

/* ideal level of three bits in half samples, bit 0 the most recent */
static int ideal_half(int bits, int g1, int g2) {
  int a0 = (bits & 1) ? 1 : -1;
  int a1 = (bits & 2) ? 1 : -1;
  int a2 = (bits & 4) ? 1 : -1;
  return 64 * a0 + g1 * a1 + g2 * a2;
}

void wrc_sova_derive(const wrc_np_coef_t *coef, int g1, int g2, wrc_sova_table_t *table) {
  for (int c = 0; c < WRC_SOVA_PATTERNS; c++) {
    int s = wrc_sova_rom_s(coef->var[c] & 127);
    table->s[c] = s;
    table->b1[c] = (int)shift_floor((int64_t)s * coef->p1[c] + 128, 8);
    table->b2[c] = (int)shift_floor((int64_t)s * coef->p2[c] + 128, 8);
    table->l[c] = wrc_sova_rom_l(coef->var[c] & 127);
  }
  for (int q = 0; q < WRC_SOVA_BRANCHES; q++) {
    int c = q & 7;
    int64_t e = 256 * (int64_t)ideal_half(q & 7, g1, g2) -
                (int64_t)coef->p1[c] * ideal_half((q >> 1) & 7, g1, g2) -
                (int64_t)coef->p2[c] * ideal_half((q >> 2) & 7, g1, g2);
    table->d[q] = (int)shift_floor((int64_t)table->s[c] * e + 256, 9);
  }
}

static void put_field(uint32_t *words, int lsb, int width, int64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit & 31);
    if ((value >> i) & 1)
      words[bit >> 5] |= mask;
    else
      words[bit >> 5] &= ~mask;
  }
}

static int64_t get_field(const uint32_t *words, int lsb, int width, int is_signed) {
  int64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= (int64_t)((words[bit >> 5] >> (bit & 31)) & 1) << i;
  }
  if (is_signed && (value >> (width - 1)) & 1) value -= (int64_t)1 << width;
  return value;
}

void wrc_sova_pack(const wrc_sova_table_t *table, uint32_t words[WRC_SOVA_TABLE_WORDS]) {
  memset(words, 0, WRC_SOVA_TABLE_WORDS * sizeof(uint32_t));
  for (int c = 0; c < WRC_SOVA_PATTERNS; c++) {
    put_field(words, 48 * c, 13, table->s[c]);
    put_field(words, 48 * c + 13, 15, table->b1[c]);
    put_field(words, 48 * c + 28, 15, table->b2[c]);
    put_field(words, 48 * c + 43, 5, table->l[c]);
  }
  for (int q = 0; q < WRC_SOVA_BRANCHES; q++) put_field(words, 384 + 24 * q, 24, table->d[q]);
}

void wrc_sova_unpack(const uint32_t words[WRC_SOVA_TABLE_WORDS], wrc_sova_table_t *table) {
  for (int c = 0; c < WRC_SOVA_PATTERNS; c++) {
    table->s[c] = (int)get_field(words, 48 * c, 13, 0);
    table->b1[c] = (int)get_field(words, 48 * c + 13, 15, 1);
    table->b2[c] = (int)get_field(words, 48 * c + 28, 15, 1);
    table->l[c] = (int)get_field(words, 48 * c + 43, 5, 0);
  }
  for (int q = 0; q < WRC_SOVA_BRANCHES; q++)
    table->d[q] = (int)get_field(words, 384 + 24 * q, 24, 1);
}

void wrc_sova_branch(const wrc_sova_table_t *table, int y0, int y1, int y2, int prior,
                     int metric[WRC_SOVA_BRANCHES]) {
  int erased = y0 == WRC_SOVA_ERASED || y1 == WRC_SOVA_ERASED || y2 == WRC_SOVA_ERASED;
  int64_t p[WRC_SOVA_PATTERNS];
  for (int c = 0; c < WRC_SOVA_PATTERNS; c++)
    p[c] = (int64_t)table->s[c] * y0 - (int64_t)table->b1[c] * y1 - (int64_t)table->b2[c] * y2;
  for (int q = 0; q < WRC_SOVA_BRANCHES; q++) {
    int c = q & 7;
    int64_t x = p[c] - table->d[q];
    int64_t magnitude = x < 0 ? -x : x;
    int64_t m = (magnitude + 128) >> 8;
    if (m > 255) m = 255;
    int s = (int)((m * m + 128) >> 8);
    int channel = erased ? 0 : s + table->l[c];
    int bit = q & 1;
    int prior_term = 0;
    if (bit && prior > 0) prior_term = 2 * prior;
    if (!bit && prior < 0) prior_term = -2 * prior;
    int b = channel + prior_term;
    metric[q] = b > BRANCH_MAX ? BRANCH_MAX : b;
  }
}

static int modulo_less(int x, int z) { return ((x - z) & METRIC_MASK) >> 11; }

void wrc_sova_init(wrc_sova_engine_t *engine) {
  memset(engine, 0, sizeof(*engine));
  for (int s = 0; s < WRC_SOVA_STATES; s++) {
    engine->valid_state[s] = 1;
    engine->dec[s][0] = s & 1;
    engine->dec[s][1] = (s >> 1) & 1;
    for (int n = 0; n < WRC_SOVA_SPAN; n++) engine->rel[s][n] = REL_MAX;
  }
  engine->last_sample[0] = WRC_SOVA_ERASED;
  engine->last_sample[1] = WRC_SOVA_ERASED;
  for (int c = 0; c < WRC_SOVA_PATTERNS; c++) engine->table.s[c] = 0;
}

int wrc_sova_llr(int rel, int dec, int prior) {
  int app = dec ? -rel : rel;
  int x = app - 2 * prior;
  int magnitude = x < 0 ? -x : x;
  int value = (magnitude + 1) >> 1;
  if (value > LLR_MAX) value = LLR_MAX;
  return x < 0 ? -value : value;
}

void wrc_sova_step(wrc_sova_engine_t *engine, const wrc_sova_in_t *in_raw, wrc_sova_out_t *out) {
  wrc_sova_in_t in = *in_raw;
  if (!in.valid) {
    memset(&in, 0, sizeof(in));
    in.sample[0] = in.sample[1] = WRC_SOVA_ERASED;
  }

  int y_minus2;
  int y_minus1;
  if (in.valid && in.first) {
    if (in.table) engine->table = *in.table;
    y_minus2 = in.history[0];
    y_minus1 = in.history[1];
    for (int s = 0; s < WRC_SOVA_STATES; s++) {
      engine->metric[s] = 0;
      engine->wide[s] = 0;
      engine->valid_state[s] = !in.known || s == (in.state & 15);
    }
    engine->known_cycles = in.known ? 2 : 0;
  } else {
    y_minus2 = engine->last_sample[0];
    y_minus1 = engine->last_sample[1];
  }

  int bm0[WRC_SOVA_BRANCHES];
  int bm1[WRC_SOVA_BRANCHES];
  wrc_sova_branch(&engine->table, in.sample[0], y_minus1, y_minus2, in.prior[0], bm0);
  wrc_sova_branch(&engine->table, in.sample[1], in.sample[0], y_minus1, in.prior[1], bm1);
  for (int q = 0; q < WRC_SOVA_BRANCHES; q++) {
    if (bm0[q] > engine->max_branch) engine->max_branch = bm0[q];
    if (bm1[q] > engine->max_branch) engine->max_branch = bm1[q];
  }
  engine->last_sample[0] = in.sample[0];
  engine->last_sample[1] = in.sample[1];

  int new_metric[WRC_SOVA_STATES];
  int new_valid[WRC_SOVA_STATES];
  int64_t new_wide[WRC_SOVA_STATES];
  uint8_t new_dec[WRC_SOVA_STATES][WRC_SOVA_SPAN];
  uint8_t new_rel[WRC_SOVA_STATES][WRC_SOVA_SPAN];
  int checking = engine->known_cycles == 0;

  for (int s = 0; s < WRC_SOVA_STATES; s++) {
    int cand[4];
    int64_t cand_wide[4];
    int pred[4];
    int cand_valid[4];
    int any_valid = 0;
    for (int j = 0; j < 4; j++) {
      int p = 4 * j + (s >> 2);
      int q0 = 8 * j + (s >> 1);
      int q1 = 16 * (j & 1) + s;
      pred[j] = p;
      cand[j] = (engine->metric[p] + bm0[q0] + bm1[q1]) & METRIC_MASK;
      cand_wide[j] = engine->wide[p] + bm0[q0] + bm1[q1];
      cand_valid[j] = engine->valid_state[p];
      any_valid |= cand_valid[j];
    }
    int winner = -1;
    for (int j = 0; j < 4 && winner < 0; j++) {
      if (any_valid && !cand_valid[j]) continue;
      int beaten = 0;
      for (int k = 0; k < 4; k++) {
        if (k == j || (any_valid && !cand_valid[k])) continue;
        if (modulo_less(cand[k], cand[j])) beaten = 1;
      }
      if (!beaten) winner = j;
    }
    if (winner < 0) {
      engine->compare_faults++;
      winner = 0;
    }

    if (checking) {
      for (int j = 0; j < 4; j++) {
        int64_t gap = cand_wide[j] - cand_wide[winner];
        if (gap < 0) gap = -gap;
        if (gap > engine->max_candidate_gap) engine->max_candidate_gap = (int)gap;
        if (cand_wide[j] < cand_wide[winner]) engine->compare_faults++;
      }
    }

    new_metric[s] = cand[winner];
    new_wide[s] = cand_wide[winner];
    new_valid[s] = any_valid;

    int delta[4];
    for (int j = 0; j < 4; j++) {
      int d = (cand[j] - cand[winner]) & METRIC_MASK;
      if (d > REL_MAX || !cand_valid[j]) d = REL_MAX;
      delta[j] = d;
    }
    const uint8_t *wd = engine->dec[pred[winner]];
    const uint8_t *wr = engine->rel[pred[winner]];
    new_dec[s][0] = s & 1;
    new_dec[s][1] = (s >> 1) & 1;
    new_rel[s][0] = REL_MAX;
    new_rel[s][1] = REL_MAX;
    for (int n = 2; n < WRC_SOVA_SPAN; n++) {
      int d = wd[n - 2];
      int r = wr[n - 2];
      for (int j = 0; j < 4; j++) {
        if (j == winner) continue;
        if (engine->dec[pred[j]][n - 2] != d && delta[j] < r) r = delta[j];
      }
      new_dec[s][n] = (uint8_t)d;
      new_rel[s][n] = (uint8_t)r;
    }
  }

  if (checking) {
    int64_t lo = INT64_MAX;
    int64_t hi = INT64_MIN;
    for (int s = 0; s < WRC_SOVA_STATES; s++) {
      if (new_wide[s] < lo) lo = new_wide[s];
      if (new_wide[s] > hi) hi = new_wide[s];
    }
    if (hi - lo > engine->max_spread) engine->max_spread = (int)(hi - lo);
  }

  memcpy(engine->metric, new_metric, sizeof(new_metric));
  memcpy(engine->wide, new_wide, sizeof(new_wide));
  memcpy(engine->valid_state, new_valid, sizeof(new_valid));
  memcpy(engine->dec, new_dec, sizeof(new_dec));
  memcpy(engine->rel, new_rel, sizeof(new_rel));
  if (engine->known_cycles > 0) engine->known_cycles--;

  /* best state among the valid ones */
  int best = 0;
  for (int s = 0; s < WRC_SOVA_STATES; s++) {
    if (!engine->valid_state[s]) continue;
    int beaten = 0;
    for (int t = 0; t < WRC_SOVA_STATES; t++) {
      if (t != s && engine->valid_state[t] && modulo_less(engine->metric[t], engine->metric[s]))
        beaten = 1;
    }
    if (!beaten) {
      best = s;
      break;
    }
  }

  /* delay line of the pairs whose bits leave the exchange now */
  engine->delay[engine->head] = in;
  engine->head = (engine->head + 1) % (WRC_SOVA_DELAY + 1);
  const wrc_sova_in_t *old = &engine->delay[engine->head];

  memset(out, 0, sizeof(*out));
  out->valid = old->valid;
  out->first = old->first;
  out->last = old->last;
  out->emit = old->emit;
  out->tag = old->tag;
  for (int i = 0; i < 2; i++) {
    int n = WRC_SOVA_SPAN - 1 - i;
    out->dec[i] = engine->dec[best][n];
    out->llr[i] = wrc_sova_llr(engine->rel[best][n], out->dec[i], old->prior[i]);
  }
}
