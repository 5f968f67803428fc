#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "double_model.h"
#include "metrics.h"
#include "sova_model.h"

static int failures;

static void expect(const char *what, int ok, const char *detail) {
  printf("%-58s %s%s%s\n", what, ok ? "ok" : "MISMATCH", detail ? "  " : "", detail ? detail : "");
  if (!ok) failures++;
}

static double gauss(unsigned *state) {
  double u1 = (rand_r(state) + 1.0) / (RAND_MAX + 2.0);
  double u2 = (rand_r(state) + 1.0) / (RAND_MAX + 2.0);
  return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

static int clip_sample(double v) {
  long r = lround(v);
  if (r > 127) r = 127;
  if (r < -127) r = -127;
  return (int)r;
}

/* runs one window through a fresh engine and collects the emitted bits */
static void run_window(const wrc_sova_table_t *table, const int *y, const int *prior, int bits,
                       int known, int state, int *llr, int *dec, wrc_sova_engine_t *engine) {
  wrc_sova_init(engine);
  int got = 0;
  for (int n = 0; n < bits / 2 + WRC_SOVA_DELAY; n++) {
    wrc_sova_in_t in;
    wrc_sova_out_t out;
    memset(&in, 0, sizeof(in));
    if (n < bits / 2) {
      in.valid = 1;
      in.first = n == 0;
      in.last = n == bits / 2 - 1;
      in.known = known;
      in.state = state;
      in.history[0] = y[-2];
      in.history[1] = y[-1];
      in.sample[0] = y[2 * n];
      in.sample[1] = y[2 * n + 1];
      in.prior[0] = prior ? prior[2 * n] : 0;
      in.prior[1] = prior ? prior[2 * n + 1] : 0;
      in.emit = 3;
      in.table = table;
    }
    wrc_sova_step(engine, &in, &out);
    if (out.valid) {
      for (int i = 0; i < 2; i++) {
        llr[got] = out.llr[i];
        dec[got] = out.dec[i];
        got++;
      }
    }
  }
}

int main(void) {
  char text[200];

  /* rom values named in the chapter */
  snprintf(text, sizeof(text), "S(0) %d S(127) %d L(127) %d", wrc_sova_rom_s(0), wrc_sova_rom_s(127),
           wrc_sova_rom_l(127));
  expect("rom end points", wrc_sova_rom_s(0) == 5793 && wrc_sova_rom_s(127) == 24 &&
                               wrc_sova_rom_l(127) == 22, text);
  int tie = 0;
  for (int v = 0; v < 128; v++) {
    double s = 4096.0 * sqrt(2.0) * pow(2.0, -v / 16.0);
    double l = v * log(2.0) / 4.0;
    if (fabs(s - floor(s) - 0.5) < 1e-6 || fabs(l - floor(l) - 0.5) < 1e-6) tie++;
  }
  expect("no rom entry near a rounding tie", tie == 0, NULL);

  /* table fields against the real-valued quantities, random coefficients */
  unsigned seed = 3;
  int worst_d = 0;
  int pack_ok = 1;
  for (int trial = 0; trial < 2000; trial++) {
    wrc_np_coef_t coef;
    for (int c = 0; c < 8; c++) {
      coef.p1[c] = (rand_r(&seed) % 1024) - 512;
      coef.p2[c] = (rand_r(&seed) % 1024) - 512;
      coef.var[c] = rand_r(&seed) % 128;
    }
    int g1 = (rand_r(&seed) % 256) - 128;
    int g2 = (rand_r(&seed) % 256) - 128;
    wrc_sova_table_t table;
    wrc_sova_table_t back;
    uint32_t words[WRC_SOVA_TABLE_WORDS];
    wrc_sova_derive(&coef, g1, g2, &table);
    wrc_sova_pack(&table, words);
    wrc_sova_unpack(words, &back);
    if (memcmp(&table, &back, sizeof(table)) != 0) pack_ok = 0;
    for (int q = 0; q < 32; q++) {
      int c = q & 7;
      double ideal[3];
      for (int i = 0; i < 3; i++) {
        int bits = (q >> i) & 7;
        ideal[i] = 32.0 * ((bits & 1 ? 1 : -1) + g1 / 64.0 * (bits & 2 ? 1 : -1) +
                           g2 / 64.0 * (bits & 4 ? 1 : -1));
      }
      double real = table.s[c] *
                    (ideal[0] - coef.p1[c] / 256.0 * ideal[1] - coef.p2[c] / 256.0 * ideal[2]);
      int error = abs((int)lround(real) - table.d[q]);
      if (error > worst_d) worst_d = error;
    }
  }
  snprintf(text, sizeof(text), "worst |D - real| %d", worst_d);
  expect("derived ideal levels within 2 lsb of the real value", worst_d <= 2, text);
  expect("table pack and unpack keep every field", pack_ok, NULL);

  /* branch metric against 4 (w^2/(2 var) + ln(var)/2) for plain coefficients */
  {
    wrc_np_coef_t coef;
    wrc_np_coef_reset(&coef);
    wrc_sova_table_t table;
    wrc_sova_derive(&coef, 40, 10, &table);
    double var = pow(2.0, 56.0 / 8.0);
    int worst = 0;
    for (int y0 = -127; y0 <= 127; y0 += 3) {
      int metric[32];
      wrc_sova_branch(&table, y0, 20, -50, 0, metric);
      for (int q = 0; q < 32; q++) {
        double level = 32.0 * ((q & 1 ? 1 : -1) + 40 / 64.0 * (q & 2 ? 1 : -1) +
                               10 / 64.0 * (q & 4 ? 1 : -1));
        double w = y0 - level;
        double real = 4.0 * (w * w / (2.0 * var) + log(var) / 2.0);
        if (real > 255.0) real = 255.0;
        int error = abs((int)lround(real) - metric[q]);
        if (error > worst) worst = error;
      }
    }
    snprintf(text, sizeof(text), "worst error %d quarter nats", worst);
    expect("branch metric within 2 of the real-valued metric", worst <= 2, text);
    int metric[32];
    wrc_sova_branch(&table, -128, 20, -50, 7, metric);
    int ok = 1;
    for (int q = 0; q < 32; q++) ok &= metric[q] == ((q & 1) ? 14 : 0);
    expect("erased sample leaves only the prior term", ok, NULL);
    wrc_sova_branch(&table, 30, -128, -50, -5, metric);
    ok = 1;
    for (int q = 0; q < 32; q++) ok &= metric[q] == ((q & 1) ? 0 : 10);
    expect("erased history sample leaves only the prior term", ok, NULL);
  }

  /* noiseless windows decode exactly, with llrs of the right sign */
  {
    int g1 = 48;
    int g2 = 12;
    wrc_np_coef_t coef;
    wrc_np_coef_reset(&coef);
    wrc_sova_table_t table;
    wrc_sova_derive(&coef, g1, g2, &table);
    int bits = 576;
    int *a = malloc((bits + 8) * sizeof(int));
    int *ybuf = malloc((bits + 8) * sizeof(int));
    int *llr = malloc(bits * sizeof(int));
    int *dec = malloc(bits * sizeof(int));
    wrc_sova_engine_t *engine = malloc(sizeof(*engine));
    for (int i = 0; i < bits + 8; i++) a[i] = rand_r(&seed) & 1;
    for (int i = 2; i < bits + 8; i++) {
      double v = 32.0 * ((a[i] ? 1 : -1) + g1 / 64.0 * (a[i - 1] ? 1 : -1) +
                         g2 / 64.0 * (a[i - 2] ? 1 : -1));
      ybuf[i] = clip_sample(v);
    }
    int *y = ybuf + 6;
    int state = a[5] | a[4] << 1 | a[3] << 2 | a[2] << 3;
    run_window(&table, y, NULL, bits, 1, state, llr, dec, engine);
    int errors = 0;
    int weak = 0;
    for (int i = 0; i < bits - 64; i++) {
      errors += dec[i] != a[i + 6];
      weak += (dec[i] ? -llr[i] : llr[i]) < 8;
    }
    snprintf(text, sizeof(text), "%d decision errors, %d llrs below 8", errors, weak);
    expect("noiseless window from a known state", errors == 0 && weak == 0, text);

    run_window(&table, y, NULL, bits, 0, 0, llr, dec, engine);
    errors = 0;
    for (int i = 64; i < bits - 64; i++) errors += dec[i] != a[i + 6];
    snprintf(text, sizeof(text), "%d decision errors past the warm-up", errors);
    expect("noiseless window after a warm-up", errors == 0, text);

    /* maximum-magnitude priors against maximum-error samples (design review R6) */
    int *prior = malloc(bits * sizeof(int));
    int *yworst = malloc((bits + 2) * sizeof(int)) ;
    for (int i = 0; i < bits + 2; i++) yworst[i] = (rand_r(&seed) & 1) ? 127 : -127;
    for (int i = 0; i < bits; i++) prior[i] = (rand_r(&seed) & 1) ? 31 : -32;
    run_window(&table, yworst + 2, prior, bits, 0, 0, llr, dec, engine);
    snprintf(text, sizeof(text), "spread %d, candidate gap %d, faults %d, largest branch %d",
             engine->max_spread, engine->max_candidate_gap, engine->compare_faults,
             engine->max_branch);
    expect("spread <= 1020 and candidate gap <= 1530 under worst priors",
           engine->max_spread <= 1020 && engine->max_candidate_gap <= 1530 &&
               engine->compare_faults == 0 && engine->max_branch == 255,
           text);
    free(prior);
    free(yworst);
    free(a);
    free(ybuf);
    free(llr);
    free(dec);
    free(engine);
  }

  /* noisy windows: raw ber close to the double-precision detector */
  {
    int g1 = 48;
    int g2 = 12;
    double sigma = 11.0;
    int length = 512 * 40;
    int tail = 64;
    wrc_np_coef_t coef;
    wrc_np_coef_reset(&coef);
    int code = (int)lround(8.0 * log2(sigma * sigma));
    for (int c = 0; c < 8; c++) coef.var[c] = code;
    wrc_sova_table_t table;
    wrc_sova_derive(&coef, g1, g2, &table);
    int *a = malloc((length + tail + 6) * sizeof(int));
    int *yint = malloc((length + tail + 6) * sizeof(int));
    double *ydbl = malloc((length + tail + 6) * sizeof(double));
    uint8_t *erased = calloc(length + tail + 6, 1);
    for (int i = 0; i < length + tail + 6; i++) a[i] = rand_r(&seed) & 1;
    for (int i = 2; i < length + tail + 6; i++) {
      double v = 32.0 * ((a[i] ? 1 : -1) + g1 / 64.0 * (a[i - 1] ? 1 : -1) +
                         g2 / 64.0 * (a[i - 2] ? 1 : -1)) + sigma * gauss(&seed);
      yint[i] = clip_sample(v);
      ydbl[i] = yint[i];
    }
    int *y = yint + 6;
    int state = a[5] | a[4] << 1 | a[3] << 2 | a[2] << 3;
    int *llr = malloc(640 * sizeof(int));
    int *dec = malloc(640 * sizeof(int));
    wrc_sova_engine_t *engine = malloc(sizeof(*engine));
    uint8_t *fixed_dec = malloc(length);
    int8_t *fixed_llr = malloc(length);
    int consistent = 1;
    for (int w = 0; w < length / 512; w++) {
      int p0 = w == 0 ? 0 : 512 * w - 64;
      int p1 = 512 * w + 512 + 64;
      int hist[2 + 640 + 2];
      for (int i = 0; i < p1 - p0 + 2; i++) hist[i] = (w == 0 || i >= 2) ? y[p0 - 2 + i] : -128;
      run_window(&table, hist + 2, NULL, p1 - p0, w == 0, state, llr, dec, engine);
      for (int b = 512 * w; b < 512 * w + 512; b++) {
        fixed_dec[b] = (uint8_t)dec[b - p0];
        fixed_llr[b] = (int8_t)llr[b - p0];
        if ((llr[b - p0] < 0) != (dec[b - p0] == 1) && llr[b - p0] != 0) consistent = 0;
      }
    }
    wrc_ber_t fixed = {0, 0};
    uint8_t *truth = malloc(length);
    for (int i = 0; i < length; i++) truth[i] = (uint8_t)a[i + 6];
    wrc_ber_add(&fixed, truth, fixed_dec, length);

    wrc_dsova_cfg_t cfg;
    wrc_dsova_default(&cfg, g1 / 64.0, g2 / 64.0, pow(2.0, code / 8.0));
    double *dllr = malloc(length * sizeof(double));
    uint8_t *ddec = malloc(length);
    wrc_dsova_codeword(&cfg, ydbl + 6, erased + 6, NULL, length, state, dllr, ddec);
    wrc_ber_t real = {0, 0};
    wrc_ber_add(&real, truth, ddec, length);
    double mi_fixed = wrc_mi_int6(fixed_llr, truth, length);
    wrc_mi_t mi;
    wrc_mi_init(&mi, 2048, 40.0);
    for (int i = 0; i < length; i++) wrc_mi_add(&mi, dllr[i], truth[i]);
    snprintf(text, sizeof(text), "fixed ber %.2e mi %.4f, double ber %.2e mi %.4f",
             wrc_ber_value(&fixed), mi_fixed, wrc_ber_value(&real), wrc_mi_value(&mi));
    expect("noisy windows: fixed-point ber within 30% of double", 
           wrc_ber_value(&fixed) <= 1.3 * wrc_ber_value(&real) + 2e-4 && wrc_ber_value(&real) > 1e-4,
           text);
    expect("llr sign agrees with the decision", consistent, NULL);
    wrc_mi_free(&mi);
    free(a);
    free(yint);
    free(ydbl);
    free(erased);
    free(llr);
    free(dec);
    free(engine);
    free(fixed_dec);
    free(fixed_llr);
    free(truth);
    free(dllr);
    free(ddec);
  }

  printf("sova model self-test: %s (%d mismatches)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
