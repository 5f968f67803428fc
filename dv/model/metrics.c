#include "metrics.h"

#include <math.h>
#include <stdlib.h>

void wrc_ber_add(wrc_ber_t *ber, const uint8_t *ref, const uint8_t *dec, size_t n) {
  for (size_t i = 0; i < n; i++) {
    ber->errors += (ref[i] & 1) != (dec[i] & 1);
  }
  ber->bits += n;
}

double wrc_ber_value(const wrc_ber_t *ber) {
  if (ber->bits == 0) return NAN;
  return (double)ber->errors / (double)ber->bits;
}

int wrc_mi_init(wrc_mi_t *mi, int bins, double limit) {
  mi->bins = bins;
  mi->limit = limit;
  mi->total = 0;
  mi->count[0] = calloc((size_t)bins, sizeof(uint64_t));
  mi->count[1] = calloc((size_t)bins, sizeof(uint64_t));
  return mi->count[0] && mi->count[1] ? 0 : -1;
}

void wrc_mi_free(wrc_mi_t *mi) {
  free(mi->count[0]);
  free(mi->count[1]);
  mi->count[0] = mi->count[1] = NULL;
}

void wrc_mi_add(wrc_mi_t *mi, double llr, int bit) {
  double x = llr;
  if (x < -mi->limit) x = -mi->limit;
  if (x > mi->limit) x = mi->limit;
  int index = (int)floor((x + mi->limit) / (2.0 * mi->limit) * mi->bins);
  if (index < 0) index = 0;
  if (index >= mi->bins) index = mi->bins - 1;
  mi->count[bit & 1][index]++;
  mi->total++;
}

/* plug-in estimate of I(B;L) from the joint histogram */
static double mi_from_counts(const uint64_t *count0, const uint64_t *count1, int bins) {
  double n0 = 0.0;
  double n1 = 0.0;
  for (int i = 0; i < bins; i++) {
    n0 += (double)count0[i];
    n1 += (double)count1[i];
  }
  double n = n0 + n1;
  if (n == 0.0) return NAN;
  double info = 0.0;
  for (int i = 0; i < bins; i++) {
    double c0 = (double)count0[i];
    double c1 = (double)count1[i];
    double cl = c0 + c1;
    if (c0 > 0.0) info += c0 / n * log2(c0 * n / (cl * n0));
    if (c1 > 0.0) info += c1 / n * log2(c1 * n / (cl * n1));
  }
  return info;
}

double wrc_mi_value(const wrc_mi_t *mi) {
  return mi_from_counts(mi->count[0], mi->count[1], mi->bins);
}

double wrc_mi_int6(const int8_t *llr, const uint8_t *bits, size_t n) {
  uint64_t count0[64] = {0};
  uint64_t count1[64] = {0};
  for (size_t i = 0; i < n; i++) {
    int index = (llr[i] + 32) & 63;
    if (bits[i] & 1)
      count1[index]++;
    else
      count0[index]++;
  }
  return mi_from_counts(count0, count1, 64);
}

/* linear in snr against log10(ber) between the two points that bracket the target */
double wrc_snr_at_ber(const double *snr_db, const double *ber, int points, double target) {
  double lt = log10(target);
  for (int i = 0; i + 1 < points; i++) {
    double b0 = ber[i];
    double b1 = ber[i + 1];
    if (!(b0 > 0.0) || !(b1 > 0.0)) continue;
    double l0 = log10(b0);
    double l1 = log10(b1);
    if ((l0 - lt) * (l1 - lt) > 0.0) continue;
    if (l0 == l1) return 0.5 * (snr_db[i] + snr_db[i + 1]);
    return snr_db[i] + (lt - l0) * (snr_db[i + 1] - snr_db[i]) / (l1 - l0);
  }
  return NAN;
}

void wrc_stat_add(wrc_stat_t *stat, double x) {
  stat->count++;
  stat->sum += x;
  stat->sum_sq += x * x;
  if (fabs(x) > stat->max_abs) stat->max_abs = fabs(x);
}

double wrc_stat_rms(const wrc_stat_t *stat) {
  if (stat->count == 0) return NAN;
  return sqrt(stat->sum_sq / (double)stat->count);
}

double wrc_stat_mean(const wrc_stat_t *stat) {
  if (stat->count == 0) return NAN;
  return stat->sum / (double)stat->count;
}

void wrc_slip_reset(wrc_slip_t *slip) {
  slip->started = 0;
  slip->centre = 0.0;
  slip->slips = 0;
}

/* a slip is a move of more than half a bit away from the integer the error settled on */
void wrc_slip_add(wrc_slip_t *slip, double error_t) {
  if (!slip->started) {
    slip->started = 1;
    slip->centre = round(error_t);
    return;
  }
  if (fabs(error_t - slip->centre) > 0.5) {
    slip->slips++;
    slip->centre = round(error_t);
  }
}
