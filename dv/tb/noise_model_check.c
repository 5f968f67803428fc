#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "channel.h"
#include "wrc_model.h"

static int failures;

static void check(int ok, const char *what) {
  printf("%s %s\n", ok ? "ok  " : "FAIL", what);
  failures += !ok;
}

static uint64_t rng_state = 0x9e3779b97f4a7c15ULL;

static double uniform(void) {
  rng_state = rng_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return ((rng_state >> 11) + 0.5) / 9007199254740992.0;
}

static double gauss(void) { return sqrt(-2.0 * log(uniform())) * cos(2.0 * M_PI * uniform()); }

/* noise of pattern c: e[k] = w + p1 e[k-1] + p2 e[k-2], w of standard deviation sigma */
static const double true_p1[8] = {0.45, 0.30, 0.20, 0.10, 0.35, -0.10, 0.25, 0.15};
static const double true_p2[8] = {-0.10, 0.05, 0.15, -0.20, 0.00, 0.10, -0.05, 0.20};
static const double true_sigma[8] = {4.0, 5.0, 6.0, 4.5, 5.5, 7.0, 3.5, 6.5};

static double noise_scale = 1.0;
static int sector_zone = 1;
static wrc_ns_gear_t sector_gear = {4, 4, 0, 0};

typedef struct {
  int length;
  int state;
  int g1;
  int g2;
  uint8_t *bits;            /* from -4 */
  int *y;                   /* from -4 */
} sector_data_t;

static void make_sector(sector_data_t *d, int length, int g1, int g2) {
  d->length = length;
  d->g1 = g1;
  d->g2 = g2;
  d->bits = calloc((size_t)length + 4, 1);
  d->y = calloc((size_t)length + 4, sizeof(int));
  double e1 = 0.0;
  double e2 = 0.0;
  for (int k = -4; k < length; k++) {
    d->bits[k + 4] = uniform() < 0.5;
  }
  d->state = d->bits[3] | d->bits[2] << 1 | d->bits[1] << 2 | d->bits[0] << 3;
  for (int k = -2; k < length; k++) {
    int a0 = d->bits[k + 4];
    int a1 = d->bits[k + 3];
    int a2 = d->bits[k + 2];
    int c = a0 | a1 << 1 | a2 << 2;
    double e = noise_scale * true_sigma[c] * gauss() + true_p1[c] * e1 + true_p2[c] * e2;
    double level = 32.0 * ((2 * a0 - 1) + g1 / 64.0 * (2 * a1 - 1) + g2 / 64.0 * (2 * a2 - 1));
    double y = floor(level + e + 0.5);
    d->y[k + 4] = y > 127 ? 127 : y < -127 ? -127 : (int)y;
    e2 = e1;
    e1 = d->y[k + 4] - level;
  }
  d->y[2] = d->y[2];
}

static void free_sector(sector_data_t *d) {
  free(d->bits);
  free(d->y);
}

static void add_reference(wrc_dns_t *acc, const sector_data_t *d) {
  double *sample = calloc((size_t)d->length + 4, sizeof(double));
  uint8_t *erased = calloc((size_t)d->length + 4, 1);
  for (int k = 0; k < d->length + 4; k++) {
    sample[k] = d->y[k];
  }
  wrc_dns_add(acc, sample + 4, erased + 4, d->bits + 4, 0, d->length, d->g1, d->g2);
  free(sample);
  free(erased);
}

/* fr_ word w of a sector laid out as run_sector writes it: eight head words, the codeword, 16 tail words */
static wrc_word_t sector_word(const sector_data_t *d, int seq, int w, int abort) {
  int cw_words = (d->length + 3) / 4;
  int words = 8 + cw_words + 16;
  wrc_word_t word;
  memset(&word, 0, sizeof(word));
  word.valid = 1;
  word.sb = wrc_sb_sector(seq, sector_zone, 7);
  if (w == 0) {
    word.sb |= 1u << WRC_SB_SOS;
    word.desc = (uint64_t)(d->g1 & 0xff) | (uint64_t)(d->g2 & 0xff) << 8 | (uint64_t)d->length << 16 |
                (uint64_t)d->state << 32;
  }
  if (w == 8) word.sb |= 1u << WRC_SB_CWS;
  if (w == 8 + cw_words - 1) word.sb |= 1u << WRC_SB_CWE;
  if (w == words - 1) word.sb |= 1u << WRC_SB_EOS | (uint32_t)abort << WRC_SB_ABORT;
  for (int i = 0; i < 4; i++) {
    int b = 4 * w + i - 32;
    word.data[i] = b >= -4 && b < d->length ? d->y[b + 4] : 0;
  }
  return word;
}

/* one sector through the bit-exact model: fr_ words, then its decisions on ns_ */
static int run_sector(wrc_ns_model_t *m, const sector_data_t *d, int seq, const wrc_ns_coef_t *coef,
                      const wrc_ns_cfg_t *cfg, int abort, wrc_ns_out_t *result) {
  wrc_ns_coef_t zone[WRC_ZONES];
  wrc_ns_gear_t gear[WRC_ZONES];
  for (int z = 0; z < WRC_ZONES; z++) {
    zone[z] = *coef;
    gear[z] = sector_gear;
  }
  int cw_words = (d->length + 3) / 4;
  int words = 8 + cw_words + 16;
  wrc_ns_beat_t idle = {0, 0, 0, 0, 0};
  wrc_word_t none;
  memset(&none, 0, sizeof(none));
  wrc_ns_out_t out;
  int got = 0;
  for (int w = 0; w < words; w++) {
    wrc_word_t word = sector_word(d, seq, w, abort);
    wrc_ns_step(m, &word, &idle, 0, zone, gear, cfg, 0, &out);
  }
  int beats = (d->length + 3) / 4;
  for (int n = 0; n < beats + 20; n++) {
    wrc_ns_beat_t beat = {0, 0, 0, 0, 0};
    if (n < beats) {
      beat.valid = 1;
      beat.first = n == 0;
      beat.last = n == beats - 1;
      for (int i = 0; i < 4; i++) {
        int b = 4 * n + i;
        if (b < d->length) {
          beat.keep |= 1 << i;
          beat.dec |= d->bits[b + 4] << i;
        }
      }
    }
    wrc_ns_step(m, &none, &beat, 0, zone, gear, cfg, 0, &out);
    if (out.evt_done || out.evt_discard) {
      *result = out;
      got = n - (beats - 1);
    }
  }
  return got;
}

/*
 * One sector with a sector start of pulse_seq in one cycle: at fr_ word
 * pulse_word, or pulse_after cycles after the ns_last beat. Returns the
 * outputs that carried the sector's status.
 */
static wrc_ns_out_t run_with_start(wrc_ns_model_t *m, const sector_data_t *d, int seq, const wrc_ns_cfg_t *cfg,
                                   int pulse_word, int pulse_after, int pulse_seq) {
  wrc_ns_coef_t zone[WRC_ZONES];
  wrc_ns_gear_t gear[WRC_ZONES];
  for (int z = 0; z < WRC_ZONES; z++) {
    memset(&zone[z], 0, sizeof(zone[z]));
    for (int c = 0; c < WRC_NS_PATTERNS; c++) zone[z].var[c] = 56;
    gear[z] = sector_gear;
  }
  int cw_words = (d->length + 3) / 4;
  int words = 8 + cw_words + 16;
  wrc_ns_beat_t idle = {0, 0, 0, 0, 0};
  wrc_word_t none;
  memset(&none, 0, sizeof(none));
  wrc_ns_out_t out;
  wrc_ns_out_t result;
  memset(&result, 0, sizeof(result));
  for (int w = 0; w < words; w++) {
    wrc_word_t word = sector_word(d, seq, w, 0);
    if (w == pulse_word) wrc_ns_sector_start(m, pulse_seq);
    wrc_ns_step(m, &word, &idle, 0, zone, gear, cfg, 0, &out);
  }
  int beats = (d->length + 3) / 4;
  for (int n = 0; n < beats + 20; n++) {
    wrc_ns_beat_t beat = {0, 0, 0, 0, 0};
    if (n < beats) {
      beat.valid = 1;
      beat.first = n == 0;
      beat.last = n == beats - 1;
      for (int i = 0; i < 4; i++) {
        int b = 4 * n + i;
        if (b < d->length) {
          beat.keep |= 1 << i;
          beat.dec |= d->bits[b + 4] << i;
        }
      }
    }
    if (pulse_after >= 0 && n == beats - 1 + pulse_after) wrc_ns_sector_start(m, pulse_seq);
    wrc_ns_step(m, &none, &beat, 0, zone, gear, cfg, 0, &out);
    if (out.evt_done || out.evt_discard) result = out;
  }
  return result;
}

/*
 * One sector whose zone fields change in the two cycles after its sos word,
 * as two noise records of the zone decided in the sos cycle and the cycle
 * after make them: fields[0] in the sos cycle, fields[1] in the next and
 * fields[2] from then on, each with its gear.
 */
static wrc_ns_out_t run_changing(wrc_ns_model_t *m, const sector_data_t *d, int seq, const wrc_ns_coef_t fields[3],
                                 const wrc_ns_gear_t gears[3], const wrc_ns_cfg_t *cfg) {
  wrc_ns_coef_t zone[3][WRC_ZONES];
  wrc_ns_gear_t gear[3][WRC_ZONES];
  for (int i = 0; i < 3; i++) {
    for (int z = 0; z < WRC_ZONES; z++) {
      zone[i][z] = fields[i];
      gear[i][z] = gears[i];
    }
  }
  int cw_words = (d->length + 3) / 4;
  int words = 8 + cw_words + 16;
  wrc_ns_beat_t idle = {0, 0, 0, 0, 0};
  wrc_word_t none;
  memset(&none, 0, sizeof(none));
  wrc_ns_out_t out;
  wrc_ns_out_t result;
  memset(&result, 0, sizeof(result));
  for (int w = 0; w < words; w++) {
    wrc_word_t word = sector_word(d, seq, w, 0);
    int i = w < 2 ? w : 2;
    wrc_ns_step(m, &word, &idle, 0, zone[i], gear[i], cfg, 0, &out);
  }
  int beats = (d->length + 3) / 4;
  for (int n = 0; n < beats + 20; n++) {
    wrc_ns_beat_t beat = {0, 0, 0, 0, 0};
    if (n < beats) {
      beat.valid = 1;
      beat.first = n == 0;
      beat.last = n == beats - 1;
      for (int i = 0; i < 4; i++) {
        int b = 4 * n + i;
        if (b < d->length) {
          beat.keep |= 1 << i;
          beat.dec |= d->bits[b + 4] << i;
        }
      }
    }
    wrc_ns_step(m, &none, &beat, 0, zone[2], gear[2], cfg, 0, &out);
    if (out.evt_done || out.evt_discard) result = out;
  }
  return result;
}

int main(void) {
  setvbuf(stdout, NULL, _IOLBF, 0);

  /* constant tables of the chapter */
  int bad = 0;
  for (int v = 0; v < 128; v++) bad += wrc_ns_vcode(wrc_ns_variance_state(v)) != v;
  check(bad == 0, "a committed variance code comes back unchanged for every code from 0 to 127");
  bad = 0;
  for (int p = -512; p < 512; p++) bad += wrc_ns_code(256 * (int64_t)p) != p;
  check(bad == 0, "a committed predictor code comes back unchanged");
  bad = 0;
  for (int f = 0; f < 32; f++) {
    uint64_t x = (uint64_t)(64 + 2 * f) << 20;
    int expected = (int)lround(32.0 * log2(1.0 + (2.0 * f + 1.0) / 64.0));
    bad += wrc_ns_log(x) - 32 * 26 != expected;
  }
  check(bad == 0, "the log table is round(32 log2(1 + (2f + 1) / 64))");
  double worst = 0.0;
  for (uint64_t x = 1; x < (1ULL << 36); x = x * 3 + 1) {
    double error = fabs(wrc_ns_log(x) / 32.0 - log2((double)x));
    worst = error > worst ? error : worst;
  }
  printf("     log error at most %.4f octave\n", worst);
  check(worst < 0.04, "the log stays within 1/25 octave of log2 above 1");

  /* the double-precision estimate recovers a known predictor */
  wrc_dns_t acc;
  wrc_dns_clear(&acc);
  sector_data_t big;
  make_sector(&big, 400000, 56, 16);
  add_reference(&acc, &big);
  wrc_dns_result_t result;
  wrc_dns_solve(&acc, &result);
  double worst_p = 0.0;
  double worst_v = 0.0;
  for (int c = 0; c < 8; c++) {
    worst_p = fmax(worst_p, fabs(result.p1[c] - true_p1[c]));
    worst_p = fmax(worst_p, fabs(result.p2[c] - true_p2[c]));
    worst_v = fmax(worst_v, fabs(8.0 * log2(result.variance[c] / (true_sigma[c] * true_sigma[c] + 1.0 / 12.0))));
  }
  printf("     least squares: worst predictor error %.4f, worst variance error %.3f codes\n", worst_p, worst_v);
  check(worst_p < 0.02 && worst_v < 0.25, "the double-precision estimate recovers the predictors and variances");
  free_sector(&big);

  /* the bit-exact statistics converge from wrong values, fed back as by write-back */
  wrc_ns_model_t *m = wrc_ns_new();
  wrc_ns_cfg_t cfg = {0, 8, 0};
  wrc_ns_coef_t coef;
  wrc_ns_coef_t zones[WRC_ZONES];
  for (int c = 0; c < 8; c++) {
    coef.p1[c] = c & 1 ? 200 : -200;
    coef.p2[c] = c & 2 ? 150 : -150;
    coef.var[c] = c & 4 ? 90 : 20;
  }
  wrc_dns_clear(&acc);
  int delay_ok = 1;
  wrc_ns_out_t out;
  wrc_ns_coef_t last = coef;
  for (int s = 0; s < 24; s++) {
    sector_data_t d;
    make_sector(&d, 36864, 56, 16);
    int delay = run_sector(m, &d, s & 7, &coef, &cfg, 0, &out);
    delay_ok &= delay == 12 && out.evt_done && out.wb.valid && out.stat.bits == d.length;
    if (s >= 12) add_reference(&acc, &d);
    last = coef;
    coef = out.wb.coef;
    free_sector(&d);
  }
  check(delay_ok, "every report comes 12 cycles after ns_last with its record and every bit used");
  wrc_ns_coef_t reference;
  wrc_dns_solve(&acc, &result);
  wrc_dns_codes(&result, &reference);
  int dp = 0;
  int dv = 0;
  for (int c = 0; c < 8; c++) {
    dp = abs(coef.p1[c] - reference.p1[c]) > dp ? abs(coef.p1[c] - reference.p1[c]) : dp;
    dp = abs(coef.p2[c] - reference.p2[c]) > dp ? abs(coef.p2[c] - reference.p2[c]) : dp;
    dv = abs(coef.var[c] - reference.var[c]) > dv ? abs(coef.var[c] - reference.var[c]) : dv;
    printf("     pattern %d: p1 %d (least squares %d), p2 %d (%d), var %d (%d)\n", c, coef.p1[c], reference.p1[c],
           coef.p2[c], reference.p2[c], coef.var[c], reference.var[c]);
  }
  (void)last;
  printf("     after 24 sectors of 36,864 bits: worst distance %d predictor and %d variance codes\n", dp, dv);
  check(dp <= 8 && dv <= 2, "the bit-exact statistics settle within 8 predictor and 2 variance codes of least squares");

  /* an aborted sector is discarded, a frozen one reports without a record */
  sector_data_t d;
  make_sector(&d, 4096, 56, 16);
  run_sector(m, &d, 3, &coef, &cfg, 1, &out);
  check(out.evt_discard && !out.evt_done && !out.wb.valid && !out.stat.valid, "an aborted sector is discarded");
  wrc_ns_cfg_t frozen = cfg;
  frozen.freeze = 1;
  run_sector(m, &d, 4, &coef, &frozen, 0, &out);
  int same = 1;
  for (int c = 0; c < 8; c++) same &= out.stat.mse[c] == (uint32_t)wrc_ns_variance_state(coef.var[c]);
  check(out.evt_done && !out.wb.valid && out.stat.valid && same, "a frozen sector reports its committed variances");
  free_sector(&d);
  check(wrc_ns_error(m) == NULL, "the model accepted every input");
  wrc_ns_free(m);

  /* the gear at the commit picks the step: coarse and fine steps swapped with the gear give one record */
  static const wrc_ns_gear_t gears[3] = {{2, 5, 1, 0}, {5, 2, 0, 0}, {2, 5, 0, 0}};
  wrc_ns_coef_t geared[3];
  make_sector(&d, 4096, 56, 16);
  for (int g = 0; g < 3; g++) {
    m = wrc_ns_new();
    sector_gear = gears[g];
    run_sector(m, &d, 1, &coef, &cfg, 0, &out);
    geared[g] = out.wb.coef;
    check(out.wb.valid && out.coarse == gears[g].coarse, gears[g].coarse ? "a coarse-gear sector sends its record"
                                                                          : "a fine-gear sector sends its record");
    wrc_ns_free(m);
  }
  check(!memcmp(&geared[0], &geared[1], sizeof(geared[0])) && memcmp(&geared[0], &geared[2], sizeof(geared[0])),
        "a sector adapts with the coarse step in the coarse gear and with the fine step otherwise");
  free_sector(&d);
  sector_gear = (wrc_ns_gear_t){4, 4, 0, 0};

  /*
   * Record withholding on a fresh model: the estimate of each zone is tracked
   * here from the reported SNRs by the chapter's rule, and every sector's
   * record must be sent or withheld as that estimate says.
   */
  m = wrc_ns_new();
  static const struct {
    int zone;
    double scale;
    int margin;
    int freeze;
    int abort;
    int epoch;
  } plan[] = {
      {0, 1.0, 4, 0, 0, 0}, {0, 1.0, 4, 0, 0, 0}, {0, 1.5, 4, 0, 0, 0}, {2, 1.5, 4, 0, 0, 0},
      {0, 1.5, 4, 0, 0, 0}, {0, 1.5, 4, 0, 0, 0}, {0, 1.0, 4, 0, 0, 0}, {0, 2.0, 0, 0, 0, 0},
      {0, 2.0, 4, 1, 0, 0}, {0, 1.0, 4, 0, 1, 0}, {0, 2.0, 15, 0, 0, 0}, {0, 2.0, 2, 0, 0, 0},
      {0, 1.0, 4, 0, 0, 0}, {2, 1.0, 1, 0, 0, 0}, {0, 1.0, 4, 0, 0, 0}, {0, 2.0, 4, 0, 0, 1},
      {0, 2.0, 4, 0, 0, 1}, {0, 1.0, 4, 0, 0, 1}, {2, 2.0, 4, 0, 0, 3}, {0, 2.0, 4, 0, 0, 1},
      {0, 1.0, 4, 0, 1, 2}, {0, 2.0, 4, 0, 0, 2},
  };
  int estimate[WRC_ZONES] = {0, 0, 0, 0};
  int estimate_epoch[WRC_ZONES] = {0, 0, 0, 0};
  int known[WRC_ZONES] = {0, 0, 0, 0};
  int wrong = 0;
  int withheld = 0;
  int sent = 0;
  int fresh = 0;
  for (unsigned i = 0; i < sizeof(plan) / sizeof(plan[0]); i++) {
    wrc_ns_cfg_t rule = {plan[i].freeze, 8, plan[i].margin};
    int z = plan[i].zone;
    noise_scale = plan[i].scale;
    sector_zone = z;
    sector_gear.epoch = plan[i].epoch;
    make_sector(&d, 2048, 56, 16);
    int delay = run_sector(m, &d, (int)i & 7, &coef, &rule, plan[i].abort, &out);
    int snr = out.stat.snr;
    int holds = known[z] && estimate_epoch[z] == plan[i].epoch;
    int below = rule.snr_margin != 0 && snr < estimate[z] - 8 * rule.snr_margin;
    int held = !plan[i].abort && !plan[i].freeze && holds && below;
    int record = !plan[i].abort && !plan[i].freeze && !held;
    int ok = delay == 12 && out.wb.valid == record && out.stat.valid == !plan[i].abort &&
             out.evt_withheld == held && (plan[i].abort || out.stat.zone == z);
    printf("     sector %u zone %d epoch %d: snr %d/16 dB, estimate %s%d/16 dB of epoch %d, margin %d, record %s%s\n",
           i, z, plan[i].epoch, snr, known[z] ? "" : "unknown ", estimate[z], estimate_epoch[z], rule.snr_margin,
           plan[i].abort ? "none (aborted)" : plan[i].freeze ? "none (frozen)" : held ? "withheld" : "sent",
           ok ? "" : ", model differs");
    wrong += !ok;
    withheld += held;
    sent += record;
    fresh += record && known[z] && !holds && below;
    if (!plan[i].abort && out.stat.bits > 0) {
      estimate[z] = holds ? estimate[z] + (int)floor((snr - estimate[z]) / 4.0) : snr;
      estimate_epoch[z] = plan[i].epoch;
      known[z] = 1;
    }
    free_sector(&d);
  }
  sector_gear.epoch = 0;
  check(fresh >= 1, "a record that an estimate of an earlier epoch would withhold is sent");
  check(wrong == 0 && withheld >= 3 && sent >= 6,
        "records are withheld below the zone's estimate by the margin, and the estimate follows every status");
  check(wrc_ns_error(m) == NULL, "the model accepted every input");
  wrc_ns_free(m);

  /*
   * A sector loses its statistics when a later sector of the same slot has
   * completed the slot word that a beat needs before that beat: beat n needs
   * word 1 + n / 8, and the later sector completes word j with its fr_ word
   * 8j + 7 and every word with its eos word. The later sector writes after
   * the first sector's last word and before its decisions.
   */
  static const struct {
    int slot;
    int words;              /* words of the later sector before the decisions, -1 for all */
    int lost;
    const char *what;
  } overwrite_plan[] = {
      {0, 15, 0, "a later sector in the same slot that has not completed word 1"},
      {0, 16, 1, "a later sector in the same slot that has completed word 1"},
      {1, -1, 0, "a later sector in another slot"},
      {2, -1, 1, "a later sector in the same slot that has ended"},
  };
  noise_scale = 1.0;
  sector_zone = 0;
  for (int z = 0; z < WRC_ZONES; z++) zones[z] = coef;
  wrc_ns_cfg_t plain = {0, 8, 0};
  wrc_ns_gear_t plain_gear[WRC_ZONES] = {{4, 4, 0, 0}, {4, 4, 0, 0}, {4, 4, 0, 0}, {4, 4, 0, 0}};
  for (unsigned i = 0; i < sizeof(overwrite_plan) / sizeof(overwrite_plan[0]); i++) {
    m = wrc_ns_new();
    sector_data_t first;
    sector_data_t later;
    make_sector(&first, 512, 56, 16);
    make_sector(&later, 512, 56, 16);
    wrc_ns_beat_t idle = {0, 0, 0, 0, 0};
    wrc_word_t none;
    memset(&none, 0, sizeof(none));
    int total = 8 + 128 + 16;
    int own = overwrite_plan[i].slot == 1 ? 0 : overwrite_plan[i].slot;
    for (int w = 0; w < total; w++) {
      wrc_word_t word = sector_word(&first, 1, w, 0);
      wrc_ns_slot(m, own);
      wrc_ns_step(m, &word, &idle, 0, zones, plain_gear, &plain, 0, &out);
    }
    int later_words = overwrite_plan[i].words < 0 ? total : overwrite_plan[i].words;
    for (int w = 0; w < later_words; w++) {
      wrc_word_t word = sector_word(&later, 2, w, 0);
      wrc_ns_slot(m, overwrite_plan[i].slot);
      wrc_ns_step(m, &word, &idle, 0, zones, plain_gear, &plain, 0, &out);
    }
    int presented = 0;
    int discarded = 0;
    int unwritten = 0;
    for (int n = 0; n < 128 + 20; n++) {
      wrc_ns_beat_t beat = {n < 128, 0, n < 128 ? 15 : 0, n == 0, n == 127};
      for (int b = 0; b < 4 && n < 128; b++) beat.dec |= first.bits[4 * n + b + 4] << b;
      wrc_ns_step(m, &none, &beat, 0, zones, plain_gear, &plain, 0, &out);
      presented += out.stat.valid;
      discarded += out.evt_discard && !out.stat.valid && !out.wb.valid;
      unwritten += out.lost_unwritten;
    }
    int ok = overwrite_plan[i].lost ? discarded == 1 && presented == 0 : presented == 1 && discarded == 0;
    ok = ok && unwritten == 0;
    char text[160];
    snprintf(text, sizeof(text), "%s: the first sector is %s", overwrite_plan[i].what,
             overwrite_plan[i].lost ? "discarded" : "reported");
    check(ok && wrc_ns_error(m) == NULL, text);
    free_sector(&first);
    free_sector(&later);
    wrc_ns_free(m);
  }

  /*
   * A later sector of the same slot that ends after two words, as a sector
   * whose gate falls just after codeword bit 0 does, counts as having written
   * every word. The first sector is lost at its first beat after that end,
   * although the word the beat needs was not written again, and the model
   * says so.
   */
  {
    m = wrc_ns_new();
    sector_data_t first;
    sector_data_t later;
    make_sector(&first, 512, 56, 16);
    make_sector(&later, 512, 56, 16);
    wrc_ns_beat_t idle = {0, 0, 0, 0, 0};
    wrc_word_t none;
    memset(&none, 0, sizeof(none));
    int total = 8 + 128 + 16;
    for (int w = 0; w < total; w++) {
      wrc_word_t word = sector_word(&first, 1, w, 0);
      wrc_ns_slot(m, 2);
      wrc_ns_step(m, &word, &idle, 0, zones, plain_gear, &plain, 0, &out);
    }
    int presented = 0;
    int discarded = 0;
    int unwritten = 0;
    for (int n = 0; n < 128 + 20; n++) {
      if (n == 64) {
        for (int w = 0; w < 10; w++) {
          wrc_word_t word = sector_word(&later, 2, w, 0);
          if (w == 9) word.sb |= 1u << WRC_SB_EOS | 1u << WRC_SB_ABORT;
          wrc_ns_slot(m, 2);
          wrc_ns_step(m, &word, &idle, 0, zones, plain_gear, &plain, 0, &out);
        }
      }
      wrc_ns_beat_t beat = {n < 128, 0, n < 128 ? 15 : 0, n == 0, n == 127};
      for (int b = 0; b < 4 && n < 128; b++) beat.dec |= first.bits[4 * n + b + 4] << b;
      wrc_ns_step(m, &none, &beat, 0, zones, plain_gear, &plain, 0, &out);
      presented += out.stat.valid;
      discarded += out.evt_discard && !out.stat.valid && !out.wb.valid;
      unwritten += out.lost && out.lost_unwritten;
    }
    check(presented == 0 && discarded == 1 && unwritten == 1 && wrc_ns_error(m) == NULL,
          "a later sector of the same slot that ends after two words: the first sector is discarded at its next "
          "beat, whose word was not written again");
    free_sector(&first);
    free_sector(&later);
    wrc_ns_free(m);
  }

  /* the count of sector starts given at the sos word comes back with the record, and not with a frozen one */
  {
    m = wrc_ns_new();
    sector_data_t d;
    make_sector(&d, 512, 56, 16);
    wrc_ns_out_t result;
    memset(&result, 0, sizeof(result));
    wrc_ns_start(m, 5);
    run_sector(m, &d, 3, &coef, &plain, 0, &result);
    int sent = result.wb.valid && result.wb.seq == 3 && result.wb.start == 5;
    wrc_ns_cfg_t frozen = {1, 8, 0};
    memset(&result, 0, sizeof(result));
    wrc_ns_start(m, 6);
    run_sector(m, &d, 4, &coef, &frozen, 0, &result);
    check(sent && result.stat.valid && !result.wb.valid && result.wb.start == 0 && wrc_ns_error(m) == NULL,
          "a record carries the count of starts of its seq given at its sos word");
    free_sector(&d);
    wrc_ns_free(m);
  }

  /*
   * A sector start with the seq of a taken sector, from the take to t + 11,
   * drops its record with evt_reused and leaves the status. A start before
   * the take (between the sos and cws words), in t + 12, or with another seq
   * leaves the record, and a frozen sector has none to drop.
   */
  {
    static const struct {
      int word;             /* fr_ word of the start, or -1 */
      int after;            /* cycles after the ns_last beat, or -1 */
      int seq;
      int freeze;
      int dropped;
      const char *what;
    } reuse_plan[] = {
        {20, -1, 5, 0, 1, "a start with the sector's seq after its take drops the record"},
        {-1, 0, 5, 0, 1, "a start with the sector's seq in the cycle of the ns_last beat drops the record"},
        {-1, 11, 5, 0, 1, "a start with the sector's seq in t + 11 drops the record"},
        {-1, 12, 5, 0, 0, "a start with the sector's seq in t + 12 leaves the record to the register block"},
        {3, -1, 5, 0, 0, "a start with the sector's seq before its take is not seen"},
        {20, -1, 6, 0, 0, "a start with another seq leaves the record"},
        {20, -1, 5, 1, 0, "a frozen sector has no record to drop"},
    };
    sector_data_t d;
    make_sector(&d, 512, 56, 16);
    for (unsigned i = 0; i < sizeof(reuse_plan) / sizeof(reuse_plan[0]); i++) {
      m = wrc_ns_new();
      wrc_ns_cfg_t cfg = {reuse_plan[i].freeze, 8, 0};
      wrc_ns_out_t r = run_with_start(m, &d, 5, &cfg, reuse_plan[i].word, reuse_plan[i].after, reuse_plan[i].seq);
      int record = !reuse_plan[i].dropped && !reuse_plan[i].freeze;
      check(r.stat.valid && r.evt_done && r.stat.seq == 5 && r.wb.valid == record &&
                r.evt_reused == reuse_plan[i].dropped && wrc_ns_error(m) == NULL,
            reuse_plan[i].what);
      wrc_ns_free(m);
    }
    free_sector(&d);
  }

  /*
   * The register fields of the zone are committed two cycles after the sos
   * word: two records of the zone decided in the sos cycle and the cycle after
   * change the coefficients twice and end the coarse gear, and the sector must
   * adapt from the values and the gear of the second cycle after its sos word.
   * The fields held at those values throughout give the expected record.
   */
  {
    wrc_ns_coef_t fields[3];
    for (int i = 0; i < 3; i++) {
      for (int c = 0; c < WRC_NS_PATTERNS; c++) {
        fields[i].p1[c] = 40 * i + (c & 1 ? 60 : -60);
        fields[i].p2[c] = -30 * i + (c & 2 ? 20 : -20);
        fields[i].var[c] = 40 + 12 * i + c;
      }
    }
    static const wrc_ns_gear_t gears[3] = {{2, 5, 1, 0}, {2, 5, 1, 0}, {2, 5, 0, 0}};
    wrc_ns_cfg_t cfg = {0, 8, 0};
    sector_data_t d;
    make_sector(&d, 2048, 56, 16);
    m = wrc_ns_new();
    wrc_ns_out_t changing = run_changing(m, &d, 2, fields, gears, &cfg);
    int accepted = wrc_ns_error(m) == NULL;
    wrc_ns_free(m);
    wrc_ns_out_t held[3];
    for (int i = 0; i < 3; i++) {
      const wrc_ns_coef_t same[3] = {fields[i], fields[i], fields[i]};
      const wrc_ns_gear_t gear[3] = {gears[i], gears[i], gears[i]};
      m = wrc_ns_new();
      held[i] = run_changing(m, &d, 2, same, gear, &cfg);
      accepted &= wrc_ns_error(m) == NULL;
      wrc_ns_free(m);
    }
    int distinct = memcmp(&held[0].wb.coef, &held[2].wb.coef, sizeof(held[0].wb.coef)) &&
                   memcmp(&held[1].wb.coef, &held[2].wb.coef, sizeof(held[1].wb.coef));
    int same_record = !memcmp(&changing.wb.coef, &held[2].wb.coef, sizeof(changing.wb.coef));
    int same_status = !memcmp(changing.stat.mse, held[2].stat.mse, sizeof(changing.stat.mse));
    printf("     commit: pattern 0 p1 %d, with the fields of the sos cycle %d, of s + 1 %d, of s + 2 %d\n",
           changing.wb.coef.p1[0], held[0].wb.coef.p1[0], held[1].wb.coef.p1[0], held[2].wb.coef.p1[0]);
    check(accepted && distinct && changing.wb.valid && same_record && same_status && !changing.coarse,
          "a sector commits its zone's coefficients and gear two cycles after its sos word, past two records "
          "decided in the sos cycle and the cycle after");
    free_sector(&d);
  }

  printf("noise model check: %s\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
