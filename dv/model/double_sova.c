#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "double_model.h"

#define STATES WRC_DM_STATES
#define SPAN   WRC_DM_SPAN
#define DELAY  23

void wrc_dsova_default(wrc_dsova_cfg_t *cfg, double g1, double g2, double variance) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->g1 = g1;
  cfg->g2 = g2;
  cfg->level = 32.0;
  for (int c = 0; c < WRC_DM_PATTERNS; c++) cfg->variance[c] = variance;
  cfg->window_bits = 512;
  cfg->warm_bits = 64;
  cfg->tail_bits = 64;
}

static double ideal(const wrc_dsova_cfg_t *cfg, int bits3) {
  double a0 = (bits3 & 1) ? 1.0 : -1.0;
  double a1 = (bits3 & 2) ? 1.0 : -1.0;
  double a2 = (bits3 & 4) ? 1.0 : -1.0;
  return cfg->level * (a0 + cfg->g1 * a1 + cfg->g2 * a2);
}

/* negative log-likelihood in nats of bit k on branch pattern q */
static void branch(const wrc_dsova_cfg_t *cfg, double y0, double y1, double y2, int erased,
                   double prior, double metric[32]) {
  for (int q = 0; q < 32; q++) {
    int c = q & 7;
    double channel = 0.0;
    if (!erased) {
      double e0 = y0 - ideal(cfg, q & 7);
      double e1 = y1 - ideal(cfg, (q >> 1) & 7);
      double e2 = y2 - ideal(cfg, (q >> 2) & 7);
      double w = e0 - cfg->p1[c] * e1 - cfg->p2[c] * e2;
      channel = w * w / (2.0 * cfg->variance[c]) + 0.5 * log(cfg->variance[c]);
    }
    metric[q] = channel + ((q & 1) ? 0.5 * prior : -0.5 * prior);
  }
}

typedef struct {
  double metric[STATES];
  int valid[STATES];
  uint8_t dec[STATES][SPAN];
  double rel[STATES][SPAN];
} exchange_t;

/* the register-exchange sova of the engine chapter, in real arithmetic */
static void run_window(const wrc_dsova_cfg_t *cfg, const double *y, const uint8_t *erased,
                       const double *prior, int p0, int p1, int lo, int hi, int known, int state,
                       double *llr, uint8_t *decision) {
  exchange_t *now = calloc(1, sizeof(exchange_t));
  exchange_t *next = calloc(1, sizeof(exchange_t));
  for (int s = 0; s < STATES; s++) {
    now->valid[s] = !known || s == state;
    now->dec[s][0] = s & 1;
    now->dec[s][1] = (s >> 1) & 1;
    for (int n = 0; n < SPAN; n++) now->rel[s][n] = INFINITY;
  }
  int pairs = (p1 - p0) / 2;
  for (int n = 0; n < pairs + DELAY; n++) {
    int k = p0 + 2 * n;
    int live = n < pairs;
    double bm0[32];
    double bm1[32];
    if (live) {
      int e0 = erased[k] || erased[k - 1] || erased[k - 2];
      int e1 = erased[k + 1] || erased[k] || erased[k - 1];
      branch(cfg, y[k], y[k - 1], y[k - 2], e0, prior[k], bm0);
      branch(cfg, y[k + 1], y[k], y[k - 1], e1, prior[k + 1], bm1);
    } else {
      for (int q = 0; q < 32; q++) bm0[q] = bm1[q] = 0.0;
    }
    for (int s = 0; s < STATES; s++) {
      double cand[4];
      int pred[4];
      int cvalid[4];
      int any = 0;
      for (int j = 0; j < 4; j++) {
        pred[j] = 4 * j + (s >> 2);
        cand[j] = now->metric[pred[j]] + bm0[8 * j + (s >> 1)] + bm1[16 * (j & 1) + s];
        cvalid[j] = now->valid[pred[j]];
        any |= cvalid[j];
      }
      int w = -1;
      for (int j = 0; j < 4; j++) {
        if (any && !cvalid[j]) continue;
        if (w < 0 || cand[j] < cand[w]) w = j;
      }
      next->metric[s] = cand[w];
      next->valid[s] = any;
      const uint8_t *wd = now->dec[pred[w]];
      const double *wr = now->rel[pred[w]];
      next->dec[s][0] = s & 1;
      next->dec[s][1] = (s >> 1) & 1;
      next->rel[s][0] = INFINITY;
      next->rel[s][1] = INFINITY;
      for (int m = 2; m < SPAN; m++) {
        int d = wd[m - 2];
        double r = wr[m - 2];
        for (int j = 0; j < 4; j++) {
          if (j == w || !cvalid[j]) continue;
          double delta = cand[j] - cand[w];
          if (now->dec[pred[j]][m - 2] != d && delta < r) r = delta;
        }
        next->dec[s][m] = (uint8_t)d;
        next->rel[s][m] = r;
      }
    }
    exchange_t *swap = now;
    now = next;
    next = swap;

    /* bits of the pair that entered DELAY updates ago */
    int out_pair = n - DELAY;
    if (out_pair < 0 || out_pair >= pairs) continue;
    int best = -1;
    for (int s = 0; s < STATES; s++) {
      if (!now->valid[s]) continue;
      if (best < 0 || now->metric[s] < now->metric[best]) best = s;
    }
    for (int j = 0; j < 2; j++) {
      int bit = p0 + 2 * out_pair + j;
      if (bit < lo || bit >= hi) continue;
      int d = now->dec[best][SPAN - 1 - j];
      double r = now->rel[best][SPAN - 1 - j];
      double app = d ? -r : r;
      decision[bit] = (uint8_t)d;
      llr[bit] = app - prior[bit];
    }
  }
  free(now);
  free(next);
}

void wrc_dsova_codeword(const wrc_dsova_cfg_t *cfg, const double *sample, const uint8_t *erased,
                        const double *prior, int length, int start_state, double *llr,
                        uint8_t *decision) {
  int pad = 2 + cfg->warm_bits;
  int total = pad + length + cfg->tail_bits + 4;
  double *y = calloc((size_t)total, sizeof(double));
  uint8_t *gone = malloc((size_t)total);
  double *pr = calloc((size_t)total, sizeof(double));
  memset(gone, 1, (size_t)total);
  for (int b = -2; b < length + cfg->tail_bits; b++) {
    y[pad + b] = sample[b];
    gone[pad + b] = erased[b] ? 1 : 0;
  }
  if (prior)
    for (int b = 0; b < length; b++) pr[pad + b] = prior[b];
  double *out = calloc((size_t)total, sizeof(double));
  uint8_t *dec = calloc((size_t)total, 1);

  for (int lo = 0; lo < length; lo += cfg->window_bits) {
    int hi = lo + cfg->window_bits < length ? lo + cfg->window_bits : length;
    int p0 = lo == 0 ? 0 : lo - cfg->warm_bits;
    int p1 = hi + cfg->tail_bits;
    if (p1 & 1) p1++;
    /* later windows start from an erased history */
    double saved[2] = {y[pad + p0 - 2], y[pad + p0 - 1]};
    uint8_t saved_gone[2] = {gone[pad + p0 - 2], gone[pad + p0 - 1]};
    if (lo > 0) gone[pad + p0 - 2] = gone[pad + p0 - 1] = 1;
    run_window(cfg, y + pad, gone + pad, pr + pad, p0, p1, lo, hi, lo == 0, start_state,
               out + pad, dec + pad);
    y[pad + p0 - 2] = saved[0];
    y[pad + p0 - 1] = saved[1];
    gone[pad + p0 - 2] = saved_gone[0];
    gone[pad + p0 - 1] = saved_gone[1];
  }
  for (int b = 0; b < length; b++) {
    llr[b] = out[pad + b];
    decision[b] = dec[pad + b];
  }
  free(y);
  free(gone);
  free(pr);
  free(out);
  free(dec);
}
