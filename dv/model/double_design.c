#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "double_model.h"

/* solves a x = b in place by gaussian elimination with partial pivoting */
static int solve(double *a, double *b, int n) {
  for (int col = 0; col < n; col++) {
    int pivot = col;
    for (int r = col + 1; r < n; r++)
      if (fabs(a[r * n + col]) > fabs(a[pivot * n + col])) pivot = r;
    if (fabs(a[pivot * n + col]) < 1e-12) return -1;
    if (pivot != col) {
      for (int c = 0; c < n; c++) {
        double t = a[col * n + c];
        a[col * n + c] = a[pivot * n + c];
        a[pivot * n + c] = t;
      }
      double t = b[col];
      b[col] = b[pivot];
      b[pivot] = t;
    }
    for (int r = 0; r < n; r++) {
      if (r == col) continue;
      double f = a[r * n + col] / a[col * n + col];
      for (int c = col; c < n; c++) a[r * n + c] -= f * a[col * n + c];
      b[r] -= f * b[col];
    }
  }
  for (int r = 0; r < n; r++) b[r] /= a[r * n + r];
  return 0;
}

/*
 * least-squares taps and monic target for the channel sampled at the bit
 * centres, scaled so that the 2T preamble has the amplitude the agc keeps
 */
int wrc_dchain_design(wrc_dchain_cfg_t *cfg, double pw50, double noise_sigma, unsigned seed) {
  const int taps = WRC_DM_TAPS;
  const int unknowns = taps + 2;
  const int bits = 20000;
  double amplitude_unit = 0.0;
  for (int k = 0; k < 4; k++) {
    double r = 0.0;
    for (int j = -40; j <= 40; j++) {
      int phase = ((k - j) % 4 + 4) % 4;
      double a = phase < 2 ? 1.0 : -1.0;
      r += a * wrc_channel_bit_response(pw50, (double)j);
    }
    amplitude_unit += r * r;
  }
  /* (x0 - x2)^2 + (x1 - x3)^2 = 4 A^2 for a sampled sinusoid */
  double preamble = sqrt(amplitude_unit / 2.0);
  double target_amplitude = sqrt(cfg->agc_ref / 4.0);
  double gain = target_amplitude / preamble;

  int *a = malloc((size_t)bits * sizeof(int));
  double *x = malloc((size_t)bits * sizeof(double));
  for (int i = 0; i < bits; i++) {
    seed = seed * 1103515245u + 12345u;
    a[i] = (seed >> 16) & 1 ? 1 : -1;
  }
  for (int i = 0; i < bits; i++) {
    double r = 0.0;
    for (int j = -12; j <= 12; j++) {
      int k = i - j;
      if (k >= 0 && k < bits) r += a[k] * wrc_channel_bit_response(pw50, (double)j);
    }
    seed = seed * 1103515245u + 12345u;
    double u1 = ((seed >> 8) + 1.0) / 16777217.0;
    seed = seed * 1103515245u + 12345u;
    double u2 = ((seed >> 8) + 1.0) / 16777217.0;
    double noise = noise_sigma * sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
    x[i] = gain * (r + noise);
  }

  /* e = sum c_j x[n+8-j] - 32 g1 a[n-1] - 32 g2 a[n-2] - 32 a[n] */
  double *normal = calloc((size_t)(unknowns * unknowns), sizeof(double));
  double *right = calloc((size_t)unknowns, sizeof(double));
  double row[WRC_DM_TAPS + 2];
  for (int n = 20; n < bits - 20; n++) {
    for (int j = 0; j < taps; j++) row[j] = x[n + 8 - j];
    row[taps] = -32.0 * a[n - 1];
    row[taps + 1] = -32.0 * a[n - 2];
    double want = 32.0 * a[n];
    for (int r = 0; r < unknowns; r++) {
      right[r] += row[r] * want;
      for (int c = 0; c < unknowns; c++) normal[r * unknowns + c] += row[r] * row[c];
    }
  }
  int status = solve(normal, right, unknowns);
  if (status == 0) {
    for (int j = 0; j < taps; j++) {
      long code = lround(right[j] * 1024.0);
      cfg->taps[j] = (int)(code > 2047 ? 2047 : code < -2048 ? -2048 : code);
    }
    long g1 = lround(right[taps] * 64.0);
    long g2 = lround(right[taps + 1] * 64.0);
    cfg->g1 = (int)(g1 > 127 ? 127 : g1 < -128 ? -128 : g1);
    cfg->g2 = (int)(g2 > 127 ? 127 : g2 < -128 ? -128 : g2);
  }
  free(a);
  free(x);
  free(normal);
  free(right);
  return status;
}
