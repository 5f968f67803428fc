#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "metrics.h"

static int failures;

static void expect_near(const char *what, double seen, double expected, double tolerance) {
  int ok = fabs(seen - expected) <= tolerance;
  printf("%-44s expected %.5f seen %.5f %s\n", what, expected, seen, ok ? "ok" : "MISMATCH");
  if (!ok) failures++;
}

static double gauss(unsigned *state) {
  double u1 = (rand_r(state) + 1.0) / (RAND_MAX + 2.0);
  double u2 = (rand_r(state) + 1.0) / (RAND_MAX + 2.0);
  return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

/* consistent gaussian llr: mean sigma^2/2, variance sigma^2 */
static double j_function(double sigma) {
  double sum = 0.0;
  double step = 1e-3;
  for (double z = -10.0; z <= 10.0; z += step) {
    double l = sigma * sigma / 2.0 + sigma * z;
    sum += exp(-z * z / 2.0) / sqrt(2.0 * M_PI) * log2(1.0 + exp(-l)) * step;
  }
  return 1.0 - sum;
}

int main(void) {
  unsigned seed = 11;
  const size_t n = 1000000;

  uint8_t *bits = malloc(n);
  int8_t *llr6 = malloc(n);
  wrc_mi_t mi;
  wrc_mi_init(&mi, 2048, 40.0);
  for (size_t i = 0; i < n; i++) {
    bits[i] = rand_r(&seed) & 1;
    double x = bits[i] ? -1.0 : 1.0;
    double llr = x * (2.0 + 2.0 * gauss(&seed));
    wrc_mi_add(&mi, llr, bits[i]);
    llr6[i] = bits[i] ? -31 : 31;
  }
  expect_near("histogram mi, consistent sigma 2", wrc_mi_value(&mi), j_function(2.0), 0.005);
  expect_near("6-bit mi, perfect llrs", wrc_mi_int6(llr6, bits, n), 1.0, 1e-3);
  wrc_mi_free(&mi);

  for (size_t i = 0; i < n; i++) llr6[i] = (int8_t)((rand_r(&seed) % 63) - 31);
  expect_near("6-bit mi, llrs independent of bits", wrc_mi_int6(llr6, bits, n), 0.0, 1e-3);

  /* 0.5% of the bits with the wrong sign at full magnitude */
  for (size_t i = 0; i < n; i++) {
    int wrong = rand_r(&seed) % 200 == 0;
    llr6[i] = (int8_t)(((bits[i] != 0) ^ wrong) ? -31 : 31);
  }
  double p = 0.005;
  double bsc = 1.0 + p * log2(p) + (1.0 - p) * log2(1.0 - p);
  expect_near("6-bit mi, binary symmetric p 0.005", wrc_mi_int6(llr6, bits, n), bsc, 2e-3);

  uint8_t dec[8] = {0, 1, 1, 0, 1, 0, 0, 0};
  uint8_t ref[8] = {0, 1, 0, 0, 1, 1, 0, 0};
  wrc_ber_t ber = {0, 0};
  wrc_ber_add(&ber, ref, dec, 8);
  expect_near("ber of 2 errors in 8 bits", wrc_ber_value(&ber), 0.25, 1e-12);

  double snr[3] = {10.0, 11.0, 12.0};
  double rate[3] = {1e-2, 1e-3, 1e-4};
  expect_near("snr at ber 1e-3 on a grid point", wrc_snr_at_ber(snr, rate, 3, 1e-3), 11.0, 1e-9);
  expect_near("snr at ber 3.162e-4, half way in log", wrc_snr_at_ber(snr, rate, 3, pow(10.0, -3.5)), 11.5, 1e-9);
  double missing = wrc_snr_at_ber(snr, rate, 3, 1e-6);
  printf("%-44s expected nan seen %f %s\n", "snr at a ber outside the sweep", missing, isnan(missing) ? "ok" : "MISMATCH");
  if (!isnan(missing)) failures++;

  wrc_slip_t slip;
  wrc_slip_reset(&slip);
  double track[7] = {0.02, 0.1, -0.3, 0.45, 0.7, 1.1, 0.9};
  for (int i = 0; i < 7; i++) wrc_slip_add(&slip, track[i]);
  expect_near("slips in a track that moves one bit", (double)slip.slips, 1.0, 0.0);

  wrc_stat_t stat = {0, 0.0, 0.0, 0.0};
  wrc_stat_add(&stat, 3.0);
  wrc_stat_add(&stat, -4.0);
  expect_near("rms of 3 and -4", wrc_stat_rms(&stat), sqrt(12.5), 1e-12);

  free(bits);
  free(llr6);
  printf("metrics self-test: %s (%d mismatches)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
