#include <math.h>
#include <string.h>

#include "noise_model.h"

void wrc_dns_clear(wrc_dns_t *acc) { memset(acc, 0, sizeof(*acc)); }

static double ideal(const uint8_t *bits, int k, double g1, double g2) {
  double a0 = bits[k] ? 1.0 : -1.0;
  double a1 = bits[k - 1] ? 1.0 : -1.0;
  double a2 = bits[k - 2] ? 1.0 : -1.0;
  return 32.0 * (a0 + g1 / 64.0 * a1 + g2 / 64.0 * a2);
}

/*
 * bits and samples are indexed from -4, so that the two bits before the
 * first one (from the known start state) give its pattern and levels
 */
void wrc_dns_add(wrc_dns_t *acc, const double *sample, const uint8_t *erased, const uint8_t *bits, int from,
                 int to, int g1, int g2) {
  for (int k = from; k < to; k++) {
    if (erased[k] || erased[k - 1] || erased[k - 2]) {
      continue;
    }
    double e0 = sample[k] - ideal(bits, k, g1, g2);
    double e1 = sample[k - 1] - ideal(bits, k - 1, g1, g2);
    double e2 = sample[k - 2] - ideal(bits, k - 2, g1, g2);
    int c = bits[k] | bits[k - 1] << 1 | bits[k - 2] << 2;
    wrc_dns_pattern_t *p = &acc->pattern[c];
    p->count++;
    p->r11 += e1 * e1;
    p->r12 += e1 * e2;
    p->r22 += e2 * e2;
    p->r01 += e0 * e1;
    p->r02 += e0 * e2;
    p->r00 += e0 * e0;
  }
}

/* least-squares predictor and the variance of what it leaves */
int wrc_dns_solve(const wrc_dns_t *acc, wrc_dns_result_t *out) {
  int ok = 1;
  for (int c = 0; c < WRC_NS_PATTERNS; c++) {
    const wrc_dns_pattern_t *p = &acc->pattern[c];
    double det = p->r11 * p->r22 - p->r12 * p->r12;
    out->count[c] = p->count;
    if (p->count < 16 || fabs(det) < 1e-9 * (p->r11 * p->r22 + 1e-30)) {
      out->p1[c] = 0.0;
      out->p2[c] = 0.0;
      out->variance[c] = p->count ? p->r00 / (double)p->count : 0.0;
      out->mse[c] = out->variance[c];
      ok = 0;
      continue;
    }
    double p1 = (p->r01 * p->r22 - p->r02 * p->r12) / det;
    double p2 = (p->r02 * p->r11 - p->r01 * p->r12) / det;
    double w2 = p->r00 - 2.0 * (p1 * p->r01 + p2 * p->r02) + p1 * p1 * p->r11 + 2.0 * p1 * p2 * p->r12 +
                p2 * p2 * p->r22;
    out->p1[c] = p1;
    out->p2[c] = p2;
    out->variance[c] = w2 / (double)p->count;
    out->mse[c] = p->r00 / (double)p->count;
  }
  return ok;
}

static int clamp(long v, int lo, int hi) { return v < lo ? lo : v > hi ? hi : (int)v; }

/* zone codes: predictors with eight fraction bits, variance as 2^(code / 8) */
void wrc_dns_codes(const wrc_dns_result_t *in, wrc_ns_coef_t *codes) {
  for (int c = 0; c < WRC_NS_PATTERNS; c++) {
    codes->p1[c] = clamp(lround(256.0 * in->p1[c]), -512, 511);
    codes->p2[c] = clamp(lround(256.0 * in->p2[c]), -512, 511);
    double v = in->variance[c] > 0.0 ? 8.0 * log2(in->variance[c]) : 0.0;
    codes->var[c] = clamp(lround(v), 0, 127);
  }
}
