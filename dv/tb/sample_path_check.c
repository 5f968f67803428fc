#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "afe.h"
#include "channel.h"
#include "wrc_model.h"

static int failures;
static int checks;

static void check(int ok, const char *what, double seen, double expected) {
  checks++;
  if (!ok) {
    failures++;
    printf("FAIL %s: seen %.6g, expected %.6g\n", what, seen, expected);
  }
}

/* equalizer taps and target for the reference channel, from a least-squares fit */
static const int reference_taps[WRC_EQ_TAPS] = {0, 0, 3, -3, 2, -15, 77, -283, 590, 320, -1, -28, 10, -3, -1, 1};
static const int reference_g1 = 56;
static const int reference_g2 = 16;

static void check_interpolator(void) {
  int ramp[4] = {-30, 10, 50, 90};
  check(wrc_tr_interpolate(ramp, 0) == 10, "interpolator exact at mu 0", wrc_tr_interpolate(ramp, 0), 10);
  /* a straight line stays a straight line: t1 + 40 * mu / 256 */
  for (int mu = 0; mu < 256; mu += 17) {
    double expected = 10.0 + 40.0 * mu / 256.0;
    int y = wrc_tr_interpolate(ramp, mu);
    check(fabs(y - expected) <= 0.51, "interpolator on a ramp", y, expected);
  }
  /* a cubic is reproduced to within the coefficient rounding */
  int cubic[4];
  for (int i = 0; i < 4; i++) {
    double t = i - 1;
    cubic[i] = (int)(2.0 * t * t * t - 3.0 * t * t + 5.0 * t + 7.0);
  }
  for (int mu = 0; mu < 256; mu += 32) {
    double t = mu / 256.0;
    double expected = 2.0 * t * t * t - 3.0 * t * t + 5.0 * t + 7.0;
    int y = wrc_tr_interpolate(cubic, mu);
    check(fabs(y - expected) <= 0.75, "interpolator on a cubic", y, expected);
  }
  int high[4] = {127, 127, 127, 127};
  check(wrc_tr_interpolate(high, 200) == 127, "interpolator saturation", wrc_tr_interpolate(high, 200), 127);
}

static void check_cordic(void) {
  /* angle of (I, Q) in 2^-16 turns */
  const int vectors[][2] = {{1000, 0}, {0, 1000}, {-1000, 0}, {0, -1000}, {700, 700}, {-300, 520}, {250, -433}};
  for (size_t n = 0; n < sizeof(vectors) / sizeof(vectors[0]); n++) {
    double expected = atan2(vectors[n][1], vectors[n][0]) / (2.0 * M_PI) * 65536.0;
    if (expected < 0) {
      expected += 65536.0;
    }
    int z = wrc_tr_cordic(vectors[n][0], vectors[n][1], 8);
    double error = fabs(z - expected);
    if (error > 32768.0) {
      error = 65536.0 - error;
    }
    check(error < 40.0, "cordic angle", z, expected);
  }
}

static void check_equalizer(void) {
  int x[WRC_EQ_TAPS];
  int taps[WRC_EQ_TAPS];
  int saturated;
  memset(x, 0, sizeof(x));
  memset(taps, 0, sizeof(taps));
  taps[WRC_EQ_CURSOR] = 1024;
  x[WRC_EQ_CURSOR] = -77;
  check(wrc_eq_filter(taps, x, &saturated) == -77 && !saturated, "pass-through tap", wrc_eq_filter(taps, x, &saturated),
        -77);
  /* rounding half up: 0.5 goes to 1, -0.5 to 0 */
  taps[WRC_EQ_CURSOR] = 512;
  x[WRC_EQ_CURSOR] = 1;
  check(wrc_eq_filter(taps, x, &saturated) == 1, "rounding of +0.5", wrc_eq_filter(taps, x, &saturated), 1);
  x[WRC_EQ_CURSOR] = -1;
  check(wrc_eq_filter(taps, x, &saturated) == 0, "rounding of -0.5", wrc_eq_filter(taps, x, &saturated), 0);
  taps[WRC_EQ_CURSOR] = 2047;
  x[WRC_EQ_CURSOR] = 100;
  check(wrc_eq_filter(taps, x, &saturated) == 127 && saturated, "saturation flag", saturated, 1);
  check(wrc_eq_decide(32, 0, 0, 64, 0) == 1, "slicer tie decides 1", wrc_eq_decide(32, 0, 0, 64, 0), 1);
  check(wrc_eq_decide(WRC_ERASED, 1, 1, 0, 0) == 0, "erased sample decides 0", 0, 0);

  /* a static equalizer equals a direct convolution of the sector samples */
  wrc_eq_model_t *m = wrc_eq_new();
  wrc_eq_set_t zone[WRC_ZONES];
  for (int z = 0; z < WRC_ZONES; z++) {
    memcpy(zone[z].taps, reference_taps, sizeof(reference_taps));
    zone[z].g1 = reference_g1;
    zone[z].g2 = reference_g2;
    zone[z].tap_shift = 4;
    zone[z].target_shift = 4;
  }
  /* words of 3 to 5 samples, with the adaptation enabled but frozen */
  wrc_eq_cfg_t cfg = {1, 1, 1};
  int samples[600];
  int counts[120];
  srand(5);
  for (int i = 0; i < 600; i++) {
    samples[i] = rand() % 201 - 100;
  }
  int errors = 0;
  int words = 0;
  int fed = 0;
  int taken = 0;
  for (int cycle = 0; cycle < 120; cycle++) {
    wrc_word_t in;
    memset(&in, 0, sizeof(in));
    if (cycle < 100) {
      in.valid = 1;
      in.count = 3 + rand() % 3;
      counts[cycle] = in.count;
      in.sb = wrc_sb_sector(3, 1, 9) | (cycle == 0 ? 1u << WRC_SB_SOS : 0) | (cycle == 99 ? 1u << WRC_SB_EOS : 0);
      for (int i = 0; i < in.count; i++) {
        in.data[i] = samples[fed + i];
        in.track[i] = 1;
      }
      fed += in.count;
    }
    wrc_eq_out_t out;
    wrc_eq_step(m, &in, zone, &cfg, &out);
    if (!out.word.valid) {
      continue;
    }
    errors += out.word.count != counts[words];
    for (int i = 0; i < out.word.count; i++) {
      int position = taken + i - 8;
      int64_t acc = 0;
      for (int j = 0; j < WRC_EQ_TAPS; j++) {
        int n = position + 8 - j;
        acc += (int64_t)reference_taps[j] * (n >= 0 && n < fed ? samples[n] : 0);
      }
      int expected = position < 0 ? WRC_ERASED : (int)floor((acc + 512) / 1024.0);
      if (expected != WRC_ERASED) {
        expected = expected > 127 ? 127 : expected < -127 ? -127 : expected;
      }
      errors += out.word.data[i] != expected;
    }
    taken += out.word.count;
    words++;
  }
  check(words == 100 && errors == 0, "static equalizer equals the convolution", errors, 0);

  /* an adapting sector: held taps, the target sum and the record's cycle */
  wrc_eq_reset(m);
  for (int z = 0; z < WRC_ZONES; z++) {
    zone[z].tap_shift = 9;
  }
  cfg.freeze = 0;
  int records = 0;
  int record_cycle = -1;
  int moved = 0;
  int held = 1;
  int target_sum = 0;
  for (int cycle = 0; cycle < 120; cycle++) {
    wrc_word_t in;
    memset(&in, 0, sizeof(in));
    if (cycle < 100) {
      in.valid = 1;
      in.count = 3 + rand() % 3;
      in.sb = wrc_sb_sector(3, 1, 9) | (cycle == 0 ? 1u << WRC_SB_SOS : 0) | (cycle == 99 ? 1u << WRC_SB_EOS : 0);
      for (int i = 0; i < in.count; i++) {
        in.data[i] = rand() % 201 - 100;
        in.track[i] = 1;
      }
    }
    wrc_eq_out_t out;
    wrc_eq_step(m, &in, zone, &cfg, &out);
    if (!out.wb.valid) {
      continue;
    }
    records++;
    record_cycle = cycle;
    target_sum = out.wb.set.g1 + out.wb.set.g2;
    for (int j = 0; j < WRC_EQ_TAPS; j++) {
      if (j >= WRC_EQ_CURSOR - 1 && j <= WRC_EQ_CURSOR + 1) {
        held &= out.wb.set.taps[j] == reference_taps[j];
      } else {
        moved += out.wb.set.taps[j] != reference_taps[j];
      }
    }
  }
  check(records == 1 && record_cycle == 99 + 11, "one record, eleven cycles after the eos word", record_cycle,
        99 + 11);
  check(held, "held taps in the record", held, 1);
  check(moved > 0, "adapted taps moved", moved, 1);
  check(target_sum == reference_g1 + reference_g2, "target sum in the record", target_sum,
        reference_g1 + reference_g2);

  /*
   * Without usable positions only the leakage acts: 60 words in consecutive
   * cycles, each update taking 1/16 of the tap as held one cycle earlier.
   */
  wrc_eq_reset(m);
  for (int z = 0; z < WRC_ZONES; z++) {
    zone[z].tap_shift = 4;
  }
  int leaked = 0;
  int leak_errors = 0;
  for (int cycle = 0; cycle < 80; cycle++) {
    wrc_word_t in;
    memset(&in, 0, sizeof(in));
    if (cycle < 60) {
      in.valid = 1;
      in.count = 4;
      in.sb = wrc_sb_sector(5, 1, 9) | (cycle == 0 ? 1u << WRC_SB_SOS : 0) | (cycle == 59 ? 1u << WRC_SB_EOS : 0);
      for (int i = 0; i < in.count; i++) {
        in.data[i] = rand() % 201 - 100;
      }
    }
    wrc_eq_out_t out;
    wrc_eq_step(m, &in, zone, &cfg, &out);
    if (!out.wb.valid) {
      continue;
    }
    leaked++;
    for (int j = 0; j < WRC_EQ_TAPS; j++) {
      int64_t now = 4096LL * reference_taps[j];
      int64_t earlier = now;
      for (int update = 0; update < 60 && (j < WRC_EQ_CURSOR - 1 || j > WRC_EQ_CURSOR + 1); update++) {
        int64_t next = now - (int64_t)floor((double)earlier / 16.0);
        earlier = now;
        now = next;
      }
      int expected = (int)floor((double)(now + 2048) / 4096.0);
      leak_errors += out.wb.set.taps[j] != expected;
    }
  }
  check(leaked == 1 && leak_errors == 0, "leakage alone, record of every tap", leak_errors, 0);
  wrc_eq_free(m);
}

/* K(m) of the timing chapter's table, for m and 22 - m */
static const int chapter_gain[12] = {9473,  10894, 12605, 14665, 17137, 20068,
                                     23465, 27236, 31127, 34664, 37200, 38130};

static int64_t floor_shift(int64_t value, int shift) {
  int64_t d = 1LL << shift;
  return value >= 0 ? value / d : -((-value + d - 1) / d);
}

static int wrap_angle(int64_t value) {
  int64_t r = ((value % 65536) + 65536) % 65536;
  return (int)(r >= 32768 ? r - 65536 : r);
}

/* the split least-squares fit on block angles given directly */
static void check_fit_split(void) {
  int table_ok = 1;
  for (int split = 0; split < WRC_TR_WINDOW; split++) {
    int want = chapter_gain[split <= 11 ? split : WRC_TR_WINDOW - split];
    if (wrc_tr_fit_gain(split) != want) {
      table_ok = 0;
      printf("     K(%d) computed %d, table %d\n", split, wrc_tr_fit_gain(split), want);
    }
  }
  check(table_ok, "K(m) from its formula equals the chapter's table", table_ok, 1);

  /* a line with a step at block m: the fit returns the line's slope, whatever the step */
  srand(31);
  int line_errors = 0;
  int step_errors = 0;
  for (int split = 1; split < WRC_TR_WINDOW; split++) {
    for (int trial = 0; trial < 40; trial++) {
      int slope = rand() % 3001 - 1500;
      int start = rand() % 65536;
      int step = rand() % 65536;
      int stepped[WRC_TR_WINDOW];
      int straight[WRC_TR_WINDOW];
      for (int i = 0; i < WRC_TR_WINDOW; i++) {
        int64_t a = start + (int64_t)slope * i;
        straight[i] = (int)(((a % 65536) + 65536) % 65536);
        stepped[i] = (int)((((a + (i >= split ? step : 0)) % 65536) + 65536) % 65536);
      }
      int64_t fit = wrc_tr_fit_raw(stepped, split);
      int64_t truth = -4096LL * slope;
      /* K(m) is rounded to an integer, so the slope is exact to a part in 2 K(m) */
      int64_t error = fit > truth ? fit - truth : truth - fit;
      line_errors += error * 2 * wrc_tr_fit_gain(split) > (truth < 0 ? -truth : truth) + 2 * wrc_tr_fit_gain(split);
      step_errors += fit != wrc_tr_fit_raw(straight, split) ||
                     wrc_tr_fit_sum(stepped, split) != wrc_tr_fit_sum(straight, split);
    }
  }
  check(line_errors == 0, "a split fit of a line returns its slope for every m from 1 to 21", line_errors, 0);
  check(step_errors == 0, "the step at block m enters neither S nor the fit", step_errors, 0);

  /* without a split the fit is the unsplit least-squares slope with 9473 */
  int unsplit_errors = 0;
  for (int trial = 0; trial < 2000; trial++) {
    int angle[WRC_TR_WINDOW];
    for (int i = 0; i < WRC_TR_WINDOW; i++) {
      angle[i] = rand() % 65536;
    }
    int64_t sum = 0;
    for (int i = 1; i < WRC_TR_WINDOW; i++) {
      sum += (int64_t)i * (22 - i) * wrap_angle((int64_t)angle[i] - angle[i - 1]);
    }
    unsplit_errors += wrc_tr_fit_sum(angle, 0) != sum || wrc_tr_fit_raw(angle, 0) != floor_shift(-sum * 9473, 12);
  }
  check(unsplit_errors == 0, "without a split, S and Ifit0 equal the unsplit formula", unsplit_errors, 0);
}

/* N of the timing chapter, over the differences of two Deltas whose blocks were not marked */
static int expected_noise(const int angle[WRC_TR_WINDOW], uint32_t marked) {
  int delta[WRC_TR_WINDOW] = {0};
  for (int i = 1; i < WRC_TR_WINDOW; i++) {
    delta[i] = wrap_angle((int64_t)angle[i] - angle[i - 1]);
  }
  int noise = 0;
  for (int i = 2; i < WRC_TR_WINDOW; i++) {
    int counted = !((marked >> i) & 1) && !((marked >> (i - 1)) & 1);
    noise += counted ? abs(delta[i] - delta[i - 1]) : 0;
  }
  return noise;
}

static int expected_split(const int angle[WRC_TR_WINDOW], uint32_t marked) {
  int last = 0;
  for (int i = WRC_TR_WINDOW - 1; i > 0 && last == 0; i--) {
    last = (marked >> i) & 1 ? i : 0;
  }
  return expected_noise(angle, marked) < 16384 ? last : 0;
}

/* G(m) of the timing chapter, in floating point */
static int expected_phase_gain(int split) {
  return (int)floor(4096.0 * (WRC_TR_WINDOW - split) / WRC_TR_WINDOW + 0.5);
}

/* Zl of a window split at m, from the chapter's formula */
static int expected_split_phase(int za, int zb, int split) {
  int64_t d = wrap_angle((int64_t)zb - za);
  int64_t zl = za + floor_shift(d * expected_phase_gain(split) + 2048, 12);
  return (int)(((zl % 65536) + 65536) % 65536);
}

/* G(m) against the chapter's values, and Zl of phases given directly */
static void check_split_phase(void) {
  int gain_errors = wrc_tr_phase_gain(1) != 3910 || wrc_tr_phase_gain(11) != 2048 || wrc_tr_phase_gain(21) != 186;
  for (int split = 1; split < WRC_TR_WINDOW; split++) {
    gain_errors += wrc_tr_phase_gain(split) != expected_phase_gain(split);
  }
  check(gain_errors == 0, "G(m) is 3910, 2048 and 186 at m of 1, 11 and 21 and follows its formula", gain_errors, 0);

  srand(37);
  int phase_errors = 0;
  int wrapped = 0;
  for (int trial = 0; trial < 20000; trial++) {
    int za = rand() % 65536;
    int zb = trial % 4 == 0 ? (za + 32768 + rand() % 3 - 1) % 65536 : rand() % 65536;
    int split = 1 + rand() % 21;
    phase_errors += wrc_tr_split_phase(za, zb, split) != expected_split_phase(za, zb, split);
    wrapped += za + wrap_angle((int64_t)zb - za) < 0 || za + wrap_angle((int64_t)zb - za) >= 65536;
  }
  /* equal phases, and phases half a turn apart, where d is read as -32768 */
  for (int split = 1; split < WRC_TR_WINDOW; split++) {
    phase_errors += wrc_tr_split_phase(1000, 1000, split) != 1000;
    int half = ((1000 - 8 * expected_phase_gain(split)) % 65536 + 65536) % 65536;
    phase_errors += wrc_tr_split_phase(1000, 33768, split) != half;
  }
  check(phase_errors == 0 && wrapped > 1000, "Zl of two segment phases follows the formula, across the wrap too",
        phase_errors, 0);
}

/*
 * A 2T preamble with the phase ramp of a frequency error e, a phase step and
 * a change of amplitude at window block m, and an optional scatter of each
 * block's phase, through the timing model. Words are numbered from the
 * model's reset, the SOS word is word 30 and the window starts one word later
 * (zps_skip 1). marks lists the marked window blocks.
 */
#define SYNTH_SOS 30
#define SYNTH_LOAD (SYNTH_SOS + 1 + 14)

typedef struct {
  double slope;             /* turns a word */
  double start;
  int split;                /* block of the step */
  double step;              /* turns */
  double before;            /* amplitude before and from the step */
  double after;
  const double *scatter;
  const int *marks;
  int mark_count;
  int learned;
  int erased_block;         /* lane 1 of this window block erased, or -1 */
} synth_t;

typedef struct {
  int fit_valid;
  int fit_freq;
  int load_valid;
  int load_fit;
  int load_split;
  int load_step;
  int load_noise;
  int load_phase;
  int position;             /* first instant of the load word, 1/256 sample */
  int f;                    /* distance from lane 0 of the load word to its first bit instant, 2^-14 bit */
} synth_result_t;

static synth_t synth_line(double slope, double start, int split, double step) {
  synth_t s = {slope, start, split, step, 100.0, 100.0, NULL, NULL, 0, 0, -1};
  return s;
}

static double synth_angle(const synth_t *s, int64_t word) {
  int block = (int)(word - SYNTH_SOS - 1);
  int inside = block >= 0 && block < WRC_TR_WINDOW;
  return s->start + s->slope * (double)word + (block >= s->split ? s->step : 0.0) +
         (s->scatter && inside ? s->scatter[block] : 0.0);
}

static int synth_freq_init(const synth_t *s) { return s->learned ? (int)floor(-s->slope * 1048576.0 + 0.5) : 0; }

static void synth_data(const synth_t *s, int64_t word, int data[WRC_LANES], int erase[WRC_LANES]) {
  double theta = synth_angle(s, word);
  double amplitude = word - SYNTH_SOS - 1 >= s->split ? s->after : s->before;
  for (int lane = 0; lane < WRC_LANES; lane++) {
    data[lane] = (int)floor(amplitude * cos(2.0 * M_PI * (lane / 4.0 + theta)) + 0.5);
    erase[lane] = 0;
  }
  if (word - SYNTH_SOS - 1 == s->erased_block) {
    data[1] = 0;
    erase[1] = 1;
  }
}

static uint32_t synth_marked(const synth_t *s) {
  uint32_t marked = 0;
  for (int k = 0; k < s->mark_count; k++) {
    marked |= 1u << s->marks[k];
  }
  return marked;
}

static void synth_run(const synth_t *s, synth_result_t *res) {
  wrc_tr_model_t *m = wrc_tr_new();
  wrc_tr_zone_t zone[WRC_ZONES];
  for (int z = 0; z < WRC_ZONES; z++) {
    wrc_tr_zone_reset_values(&zone[z]);
    zone[z].freq_learned = s->learned;
    zone[z].freq_init = synth_freq_init(s);
  }
  wrc_tr_cfg_t cfg;
  wrc_tr_cfg_reset_values(&cfg);
  wrc_te_t te;
  memset(&te, 0, sizeof(te));
  memset(res, 0, sizeof(*res));
  int64_t outputs = 0;
  uint32_t marked = synth_marked(s);
  for (int64_t word = 0; word < SYNTH_LOAD + 40; word++) {
    wrc_word_t in;
    memset(&in, 0, sizeof(in));
    in.valid = 1;
    in.sb = wrc_sb_sector(1, 0, 7) | (word == SYNTH_SOS ? 1u << WRC_SB_SOS : 0);
    synth_data(s, word, in.data, in.erase);
    int block = (int)(word - SYNTH_SOS - cfg.zps_skip);
    in.afe_step = block >= 0 && block < WRC_TR_WINDOW && ((marked >> block) & 1);
    wrc_tr_out_t out;
    wrc_tr_step(m, &in, &te, zone, &cfg, &out);
    if (out.fit_valid) {
      res->fit_valid = 1;
      res->fit_freq = out.fit_freq;
    }
    if (out.load_valid) {
      res->load_valid = 1;
      res->load_fit = out.load_fit;
      res->load_split = out.load_split;
      res->load_step = out.load_step;
      res->load_noise = out.load_noise;
      res->load_phase = out.load_phase;
    }
    if (out.word.valid && outputs++ == SYNTH_LOAD) {
      res->position = 256 * out.index[0] + out.mu[0];
      double fl = res->fit_valid ? 256.0 * res->fit_freq : 256.0 * zone[0].freq_init;
      res->f = (int)floor(res->position * 64.0 / (1.0 + fl / 268435456.0) + 0.5);
    }
  }
  wrc_tr_free(m);
}

/*
 * the load of a window from the timing chapter, independent of the model
 * apart from its CORDIC: Zl, the fit, the first instant of the load word,
 * and for comparison the phases Zc and Zb advanced as Zl is
 */
typedef struct {
  int split;
  int noise;
  int fit;                  /* a first read that uses its fit */
  int fit_freq;
  int zl;
  int position;
  int zc;
  int zb;
} synth_expected_t;

static void synth_expect(const synth_t *s, synth_expected_t *e) {
  int block_i[WRC_TR_WINDOW];
  int block_q[WRC_TR_WINDOW];
  int angle[WRC_TR_WINDOW];
  int erased = 0;
  for (int i = 0; i < WRC_TR_WINDOW; i++) {
    int x[WRC_LANES];
    int erase[WRC_LANES];
    synth_data(s, SYNTH_SOS + 1 + i, x, erase);
    erased |= erase[0] | erase[1] | erase[2] | erase[3];
    block_i[i] = x[0] - x[2];
    block_q[i] = x[3] - x[1];
    angle[i] = wrc_tr_cordic(block_i[i], block_q[i], 32);
  }
  uint32_t marked = synth_marked(s);
  e->noise = expected_noise(angle, marked);
  e->split = expected_split(angle, marked);
  int si = 0;
  int sq = 0;
  int sib = 0;
  int sqb = 0;
  for (int i = 0; i < WRC_TR_WINDOW; i++) {
    si += block_i[i];
    sq += block_q[i];
    sib += i >= e->split ? block_i[i] : 0;
    sqb += i >= e->split ? block_q[i] : 0;
  }
  e->zc = wrc_tr_cordic(si, sq, 2);
  e->zb = wrc_tr_cordic(sib, sqb, 2);
  int za = wrc_tr_cordic(si - sib, sq - sqb, 2);
  e->zl = e->split > 0 ? expected_split_phase(za, e->zb, e->split) : e->zc;

  /* Ifit of the reset clamp, 3146 around a zero freq_prog */
  e->fit = !s->learned && !erased;
  int64_t fl = 256LL * synth_freq_init(s);
  if (e->fit) {
    int64_t sum = 0;
    for (int i = 1; i < WRC_TR_WINDOW; i++) {
      int64_t weight = i < e->split ? i * (e->split - i) : i == e->split ? 0 : (i - e->split) * (WRC_TR_WINDOW - i);
      sum += weight * wrap_angle((int64_t)angle[i] - angle[i - 1]);
    }
    int split = e->split;
    int64_t fit0 = floor_shift(-sum * chapter_gain[split <= 11 ? split : WRC_TR_WINDOW - split], 12);
    fl = fit0 < -256LL * 3146 ? -256LL * 3146 : fit0 > 256LL * 3146 ? 256LL * 3146 : fit0;
    e->fit_freq = (int)floor_shift(fl, 8);
  }
  int64_t zr = ((e->zl + floor_shift(-7 * fl, 13)) % 65536 + 65536) % 65536;
  int64_t v = (65536 - zr) % 65536 - 8192;
  int64_t f = ((v % 16384) + 16384) % 16384;
  int64_t phi = floor_shift(f * ((1LL << 24) + floor_shift(fl, 4)), 14);
  e->position = (int)floor_shift(phi, 16);

  /* Zc advanced as Zl is, and Zb from the second segment's centre, to show what the checks tell apart */
  int64_t adv_b = floor_shift((7 - e->split) * -fl, 13);
  e->zc = (int)(((e->zc + floor_shift(-7 * fl, 13)) % 65536 + 65536) % 65536);
  e->zb = (int)(((e->zb + adv_b) % 65536 + 65536) % 65536);
}

/* circular distance of the loaded instant from the one of phase theta at the load word, in 2^-14 bit */
static int synth_phase_error(const synth_result_t *res, double theta) {
  double u = -theta * 65536.0;
  double want = fmod(fmod(u - 8192.0, 16384.0) + 16384.0, 16384.0);
  double d = fmod(res->f - want + 3.0 * 16384.0 + 8192.0, 16384.0) - 8192.0;
  return (int)fabs(d);
}

/* circular distance of a phase zr at the load word from theta, in 2^-16 turn */
static int synth_angle_error(int zr, double theta) {
  double d = fmod(zr - theta * 65536.0 + 3.0 * 65536.0 + 32768.0, 65536.0) - 32768.0;
  return (int)fabs(d);
}

/* the model's load against the expected one, exact */
static int synth_exact(const synth_result_t *res, const synth_expected_t *e) {
  return !res->load_valid || res->load_split != e->split || res->load_noise != e->noise ||
         res->load_fit != e->fit || res->fit_valid != e->fit || (e->fit && res->fit_freq != e->fit_freq) ||
         res->load_phase != e->zl || res->position != e->position;
}

static void check_split_window(void) {
  const double slopes[2] = {0.002, -0.0015};
  const double levels[3][2] = {{100.0, 100.0}, {100.0, 60.0}, {64.0, 120.0}};
  const double step = 0.1;
  int exact_errors[3] = {0, 0, 0};
  int fit_errors = 0;
  int phase_errors[3] = {0, 0, 0};
  int same_errors = 0;
  int worst_fit = 0;
  int worst_phase[3] = {0, 0, 0};
  int worst_whole = 0;
  int worst_second = 0;
  for (int split = 1; split < WRC_TR_WINDOW; split++) {
    for (int n = 0; n < 2; n++) {
      for (int level = 0; level < 3; level++) {
        synth_t s = synth_line(slopes[n], 0.37 + 0.05 * split, split, step);
        s.before = levels[level][0];
        s.after = levels[level][1];
        int marks[2] = {split, 0};
        s.marks = marks;
        s.mark_count = 1;

        /* the block-weighted mean of the two segments, at the load word and at the window centre */
        double mean = step * (WRC_TR_WINDOW - split) / WRC_TR_WINDOW;
        synth_t line = synth_line(s.slope, s.start, WRC_TR_WINDOW, 0.0);
        double at_load = synth_angle(&line, SYNTH_LOAD) + mean;
        double at_centre = s.start + s.slope * (SYNTH_SOS + 1 + 10.5) + mean;

        /* a first read, a learned frequency and an erased window word, each split at m */
        for (int kind = 0; kind < 3; kind++) {
          s.learned = kind == 1;
          s.erased_block = kind == 2 ? 0 : -1;
          synth_result_t res;
          synth_expected_t e;
          synth_run(&s, &res);
          synth_expect(&s, &e);
          exact_errors[kind] += synth_exact(&res, &e) || e.split != split;
          int error = synth_phase_error(&res, kind == 2 ? at_centre : at_load);
          worst_phase[kind] = error > worst_phase[kind] ? error : worst_phase[kind];
          phase_errors[kind] += error > (kind == 2 ? 400 : 150);
          if (kind == 0) {
            int want_freq = (int)floor(-s.slope * 1048576.0 + 0.5);
            int fit_error = abs(res.fit_freq - want_freq);
            worst_fit = fit_error > worst_fit ? fit_error : worst_fit;
            fit_errors += !res.fit_valid || fit_error > 100;
          }
          if (kind < 2 && level > 0) {
            int whole = synth_angle_error(e.zc, at_load);
            worst_whole = whole > worst_whole ? whole : worst_whole;
          }
          if (kind == 0) {
            int second = synth_angle_error(e.zb, at_load);
            worst_second = second > worst_second ? second : worst_second;
          }
        }

        /* a marked block 0 and an earlier marked block change nothing */
        if (level == 0) {
          synth_result_t fit;
          s.learned = 0;
          s.erased_block = -1;
          synth_run(&s, &fit);
          synth_result_t more;
          int more_marks[2] = {0, split > 1 ? split - 1 : 0};
          int both[2] = {more_marks[1], split};
          s.marks = both;
          s.mark_count = 2;
          synth_run(&s, &more);
          same_errors += more.fit_freq != fit.fit_freq || more.position != fit.position ||
                         more.load_phase != fit.load_phase || more.load_split != split;
          synth_t unmarked = synth_line(s.slope, s.start, 0, 0.0);
          synth_result_t plain;
          synth_run(&unmarked, &plain);
          unmarked.marks = more_marks;
          unmarked.mark_count = 1;
          synth_run(&unmarked, &more);
          same_errors += more.fit_freq != plain.fit_freq || more.position != plain.position ||
                         more.load_phase != plain.load_phase || more.load_split != 0;
        }
      }
    }
  }
  printf("     split windows: worst fit error %d of 2^-20, worst phase error %d, %d and %d of 2^-14 bit for first "
         "reads, learned and erased windows\n",
         worst_fit, worst_phase[0], worst_phase[1], worst_phase[2]);
  printf("     split windows with a gain step: the phase of the whole window would be up to %d of 2^-16 turn off the "
         "segments' mean, that of the second segment up to %d\n",
         worst_whole, worst_second);
  check(fit_errors == 0, "a first read split at m fits the ramp for every m from 1 to 21", fit_errors, 0);
  check(exact_errors[0] == 0, "a first read split at m loads Zl and its instant as the chapter's formula",
        exact_errors[0], 0);
  check(exact_errors[1] == 0, "a learned frequency split at m loads Zl and its instant as the chapter's formula",
        exact_errors[1], 0);
  check(exact_errors[2] == 0, "an erased window split at m loads Zl and its instant without a fit", exact_errors[2],
        0);
  check(phase_errors[0] == 0 && phase_errors[1] == 0,
        "first reads and learned frequencies split at m load the block-weighted mean of the segments' phases",
        phase_errors[0] + phase_errors[1], 0);
  check(phase_errors[2] == 0, "an erased window split at m loads the mean at the window centre without an advance",
        phase_errors[2], 0);
  check(worst_whole > 400 && worst_second > 400, "the mean is told apart from the whole window and the second segment",
        worst_whole < worst_second ? worst_whole : worst_second, 400);
  check(same_errors == 0, "a marked block 0 and an earlier marked block leave the fit and load as they are",
        same_errors, 0);

  /* the same window without its marker reads the step as frequency */
  synth_t blind = synth_line(0.002, 0.37, 11, step);
  synth_result_t res;
  synth_run(&blind, &res);
  int blind_error = abs(res.fit_freq - (int)floor(-0.002 * 1048576.0 + 0.5));
  check(blind_error > 400, "an unmarked step moves the fit", blind_error, 400);
}

/* block angles on a line from start, with a step at each of the given blocks */
static void gate_line(int *angle, int slope, int start, const int *steps, const int *sizes, int count) {
  for (int i = 0; i < WRC_TR_WINDOW; i++) {
    int64_t a = start + (int64_t)slope * i;
    for (int k = 0; k < count; k++) {
      a += i >= steps[k] ? sizes[k] : 0;
    }
    angle[i] = (int)(((a % 65536) + 65536) % 65536);
  }
}

static void move_block(int *angle, int block, int by) {
  angle[block] = (int)((((int64_t)angle[block] + by) % 65536 + 65536) % 65536);
}

/* the quiet-window gate on block angles given directly */
static void check_quiet_gate(void) {
  srand(53);

  /* lines with a marked step and one block moved, so that N lands exactly on either side of 16384 */
  int edge_errors = 0;
  for (int trial = 0; trial < 400; trial++) {
    int slope = rand() % 3001 - 1500;
    int start = rand() % 65536;
    int step = 1 + rand() % 19;
    int size = rand() % 65536;
    int angle[WRC_TR_WINDOW];
    gate_line(angle, slope, start, &step, &size, 1);
    uint32_t marked = 1u << step | (trial & 1 ? 1u : 0);
    int quiet = trial & 2;
    int sign = trial & 4 ? -1 : 1;
    int noise;
    if (trial & 8) {
      /* block 21 moves the last difference alone */
      move_block(angle, 21, sign * (quiet ? 16383 : 16384));
      noise = quiet ? 16383 : 16384;
    } else {
      /* a block away from the step moves three counted differences by d, -2d and d */
      int block;
      do {
        block = 2 + rand() % 18;
      } while (block + 2 >= step && block <= step + 1);
      move_block(angle, block, sign * (quiet ? 4095 : 4096));
      noise = quiet ? 16380 : 16384;
    }
    int want = quiet ? step : 0;
    edge_errors += wrc_tr_window_noise(angle, marked) != noise || wrc_tr_window_split(angle, marked) != want ||
                   expected_noise(angle, marked) != noise;
  }
  check(edge_errors == 0, "a marked step on a line splits with N of 16383 or 16380 and not with 16384", edge_errors,
        0);

  /* the differences next to a marked block leave N, and an unmarked step enters it */
  int step_errors = 0;
  for (int trial = 0; trial < 400; trial++) {
    int slope = rand() % 3001 - 1500;
    int steps[2] = {1 + rand() % 10, 11 + rand() % 11};
    int sizes[2] = {rand() % 65536, 16384 + rand() % 14000};
    int angle[WRC_TR_WINDOW];
    gate_line(angle, slope, rand() % 65536, steps, sizes, 2);
    uint32_t both = 1u << steps[0] | 1u << steps[1];
    uint32_t first = 1u << steps[0];
    uint32_t block0 = 1u;
    int jump = abs(wrap_angle((int64_t)slope + sizes[1]) - slope);
    int unmarked = (steps[1] - 1 != steps[0] ? jump : 0) + (steps[1] < 21 ? jump : 0);
    step_errors += wrc_tr_window_noise(angle, both) != 0 || wrc_tr_window_split(angle, both) != steps[1];
    step_errors += wrc_tr_window_noise(angle, first) != unmarked || wrc_tr_window_split(angle, first) != 0;
    gate_line(angle, slope, rand() % 65536, NULL, NULL, 0);
    step_errors += wrc_tr_window_noise(angle, block0) != 0 || wrc_tr_window_split(angle, block0) != 0;
  }
  check(step_errors == 0, "marked steps leave N at 0 and split at the last, an unmarked step closes the gate",
        step_errors, 0);

  /* random scatter about a line and random marks against the rule */
  int random_errors = 0;
  int outcomes[2] = {0, 0};
  for (int trial = 0; trial < 20000; trial++) {
    int slope = rand() % 65536 - 32768;
    int start = rand() % 65536;
    int spread = rand() % 3000;
    int angle[WRC_TR_WINDOW];
    gate_line(angle, slope, start, NULL, NULL, 0);
    uint32_t marked = 0;
    for (int i = 0; i < WRC_TR_WINDOW; i++) {
      move_block(angle, i, spread ? rand() % (2 * spread + 1) - spread : 0);
      marked |= rand() % 8 == 0 ? 1u << i : 0;
    }
    int want = expected_split(angle, marked);
    random_errors += wrc_tr_window_noise(angle, marked) != expected_noise(angle, marked) ||
                     wrc_tr_window_split(angle, marked) != want;
    outcomes[want > 0] += (marked & ~1u) != 0;
  }
  printf("     quiet gate: %d marked random windows taken whole and %d split\n", outcomes[0], outcomes[1]);
  check(random_errors == 0 && outcomes[0] > 1000 && outcomes[1] > 1000,
        "N and m of random windows follow the rule", random_errors, 0);
}

/* the gate through the timing model on 2T windows with a marked step and scatter */
static void check_gate_window(void) {
  srand(59);
  int errors = 0;
  int same_errors = 0;
  int outcomes[2] = {0, 0};
  int near[2] = {0, 0};
  int kinds[3] = {0, 0, 0};
  for (int trial = 0; trial < 300; trial++) {
    double slope = (rand() % 4001 - 2000) * 1e-6;
    double start = (rand() % 1000) / 1000.0;
    int split = 1 + rand() % 21;
    double step = (rand() % 2001 - 1000) / 10000.0;
    double spread = (rand() % 1000) / 1000.0 * 0.03;
    double scatter[WRC_TR_WINDOW];
    for (int i = 0; i < WRC_TR_WINDOW; i++) {
      scatter[i] = spread * ((rand() % 2001) / 1000.0 - 1.0);
    }
    int marks[2] = {split, rand() % split};
    synth_t s = synth_line(slope, start, split, step);
    s.after = 100.0 * (0.6 + 0.1 * (trial % 7));
    s.scatter = scatter;
    s.marks = marks;
    s.mark_count = 1 + rand() % 2;
    int kind = trial % 3;
    s.learned = kind == 1;
    s.erased_block = kind == 2 ? 5 : -1;

    /* N, m and the load from the window's own block values */
    synth_expected_t e;
    synth_expect(&s, &e);
    synth_result_t res;
    synth_run(&s, &res);
    errors += synth_exact(&res, &e) || res.load_step != split;
    outcomes[e.split > 0]++;
    near[e.split > 0] += abs(e.noise - 16384) <= 4096;
    kinds[kind] += e.split > 0;

    /* a window taken whole loads as the same window without marks */
    if (e.split == 0) {
      synth_result_t plain;
      s.mark_count = 0;
      synth_run(&s, &plain);
      same_errors += plain.fit_freq != res.fit_freq || plain.position != res.position ||
                     plain.load_phase != res.load_phase || plain.load_split != 0;
    }
  }
  printf("     gate windows: %d taken whole and %d split (%d, %d and %d of them first reads, learned and erased), %d "
         "and %d with N within 4096 of 16384\n",
         outcomes[0], outcomes[1], kinds[0], kinds[1], kinds[2], near[0], near[1]);
  check(errors == 0, "the timing model splits a marked 2T window when its N is below 16384 and loads it exactly",
        errors, 0);
  check(same_errors == 0, "a marked window taken whole fits and loads as without its marks", same_errors, 0);
  check(outcomes[0] > 50 && outcomes[1] > 50 && near[0] > 10 && near[1] > 10 && kinds[0] > 10 && kinds[1] > 10 &&
            kinds[2] > 10,
        "gate windows of every kind, on both sides of the limit", near[0] < near[1] ? near[0] : near[1], 10);
}

/*
 * fe_afe_step of every emitted word against the codes the front end drove:
 * word c leaves in cycle c + 13 and is marked when the VGA or the offset
 * codes of cycles c - 8 and c - 9 differ, codes before the first cycle after
 * a reset counting as 64 and 0.
 */
#define MARK_CYCLES 12000

static void check_code_marker(void) {
  static int vga[MARK_CYCLES];
  static int offset[MARK_CYCLES];
  wrc_fe_model_t *m = wrc_fe_new();
  wrc_fe_zone_t zone[WRC_ZONES];
  for (int z = 0; z < WRC_ZONES; z++) {
    wrc_fe_zone_reset_values(&zone[z]);
    zone[z].vga_init = 48 + 9 * z;
    zone[z].offset_init = z == 0 ? 0 : 20 * z - 30;
    /* zone 3 nearly holds its vga code, so its offset code changes come alone */
    zone[z].agc_dd_shift = z == 3 ? 20 : 8;
  }
  wrc_fe_cfg_t cfg;
  wrc_fe_cfg_reset_values(&cfg);
  srand(41);
  int first = 0;            /* first cycle after the latest reset */
  int gate_left = 0;
  int low_left = 5;
  int seq = 0;
  int words = 0;
  int marked = 0;
  int marked_vga = 0;
  int marked_offset = 0;    /* words marked by an offset code change alone */
  int marked_erased = 0;
  int reset_vga = 0;        /* words whose codes differ across a reset and that stay unmarked */
  int reset_offset = 0;
  int errors = 0;
  for (int t = 0; t < MARK_CYCLES; t++) {
    int reset = t < 3 || (t >= 4000 && t < 4002) || t == 8000;
    if (reset) {
      first = t + 1;
    }
    wrc_adc_in_t adc;
    memset(&adc, 0, sizeof(adc));
    if (gate_left > 0) {
      gate_left--;
    } else if (low_left > 0) {
      low_left--;
    } else {
      gate_left = 40 + rand() % 400;
      low_left = 1 + rand() % 40;
    }
    adc.read_gate = gate_left > 0;
    adc.zone = rand() % WRC_ZONES;
    adc.adc_valid = rand() % 50 != 0;
    for (int i = 0; i < WRC_LANES; i++) {
      adc.adc[i] = rand() % 41 - 20;
    }
    wrc_dd_t dd = {rand() % 3 == 0, seq, rand() % 601 - 300, rand() % 4001 - 2000};
    wrc_fe_out_t out;
    wrc_fe_step(m, &adc, &dd, zone, &cfg, reset, &out);
    vga[t] = out.vga_code;
    offset[t] = out.offset_code;
    if (out.sos_pulse) {
      seq = out.sos_seq;
    }
    if (reset || !out.word.valid) {
      continue;
    }
    int c = t - 13;
    if (c < first) {
      errors++;
      continue;
    }
    int vga_now = c - 8 < first ? 64 : vga[c - 8];
    int vga_before = c - 9 < first ? 64 : vga[c - 9];
    int offset_now = c - 8 < first ? 0 : offset[c - 8];
    int offset_before = c - 9 < first ? 0 : offset[c - 9];
    int vga_step = vga_now != vga_before;
    int offset_step = offset_now != offset_before;
    errors += out.word.afe_step != (vga_step || offset_step);
    int masked = c - 9 >= 0 && c - 9 < first && !out.word.afe_step;
    reset_vga += masked && vga[c - 9] != vga[c - 8];
    reset_offset += masked && offset[c - 9] != offset[c - 8];
    words++;
    marked += out.word.afe_step;
    marked_vga += out.word.afe_step && vga_step;
    marked_offset += out.word.afe_step && !vga_step;
    marked_erased += out.word.afe_step && out.word.erase[0];
  }
  printf("     code marker: %d words, %d marked (%d at a vga code change, %d at an offset code change alone), %d of "
         "them erased, %d and %d unmarked at a vga and an offset code change across a reset\n",
         words, marked, marked_vga, marked_offset, marked_erased, reset_vga, reset_offset);
  check(errors == 0, "fe_afe_step follows the vga and offset codes of cycles c - 8 and c - 9", errors, 0);
  check(marked_vga > 100 && marked_offset > 100 && marked_erased > 0 && reset_vga > 0 && reset_offset > 0,
        "code marker stimulus marks vga and offset code changes, erased words and words after a reset",
        marked_offset, 100);
  wrc_fe_free(m);
}

/*
 * The closed loop with VGA_INIT and OFFSET_INIT away from the codes the loops
 * settle at: the commit's codes reach word s + 12 of each sector, no other
 * word of the preamble up to s + 24 is marked, and the first read of the
 * noiseless channel splits its window at block 12 - zps_skip.
 */
static void check_commit_marker(void) {
  wrc_channel_cfg_t cfg;
  wrc_channel_defaults(&cfg);
  cfg.seed = 43;
  cfg.phase = 0.23;
  cfg.offset = -0.002;
  wrc_channel_t *ch = wrc_channel_new(&cfg);
  wrc_settings_t settings;
  wrc_settings_reset(&settings);
  settings.fr.codeword_length = 1024;
  for (int z = 0; z < WRC_ZONES; z++) {
    memcpy(settings.eq_zone[z].taps, reference_taps, sizeof(reference_taps));
    settings.eq_zone[z].g1 = reference_g1;
    settings.eq_zone[z].g2 = reference_g2;
    settings.fe_zone[z].vga_init = 56;
    settings.fe_zone[z].offset_init = 3;
  }
  for (int i = 0; i < 3; i++) {
    wrc_sector_cfg_t sec;
    wrc_sector_defaults(&sec);
    sec.tag = 60 + i;
    sec.cw_len = 1024;
    wrc_channel_add_sector(ch, &sec);
  }
  wrc_afe_cfg_t afe;
  wrc_afe_defaults(&afe);
  wrc_sp_t *sp = wrc_sp_new(afe.lsb_per_unit);
  static int vga[4000];
  static int offset[4000];
  static int mark[4000];
  int sos_words[8];
  int sectors = 0;
  int word = 0;
  int splits = 0;
  int split_errors = 0;
  int expected_splits = 0;
  int worst_noise = 0;
  for (int cycle = 0; cycle < 4000; cycle++) {
    wrc_channel_cycle_t cy;
    wrc_channel_step(ch, &cy);
    wrc_adc_in_t ports = {1, {0, 0, 0, 0}, cy.gate, cy.tag, cy.zone};
    wrc_sp_cycle_t out;
    wrc_sp_step(sp, cy.analog, &ports, &settings, cycle < 16, &out);
    vga[cycle] = out.fe.vga_code;
    offset[cycle] = out.fe.offset_code;
    if (out.tr.load_valid) {
      splits++;
      int s = sos_words[splits - 1 < 8 ? splits - 1 : 7];
      int changed = vga[s + 3] != settings.fe_zone[0].vga_init || offset[s + 3] != settings.fe_zone[0].offset_init;
      int split = changed ? 12 - settings.tr.zps_skip : 0;
      expected_splits += changed;
      worst_noise = out.tr.load_noise > worst_noise ? out.tr.load_noise : worst_noise;
      split_errors += !out.tr.load_fit || out.tr.load_step != split || out.tr.load_split != split;
    }
    if (!out.fe.word.valid) {
      continue;
    }
    /* the adc is valid in every cycle, so word numbers are cycles */
    word = cycle - 13;
    mark[word] = out.fe.word.afe_step;
    if (wrc_sb_flag(out.fe.word.sb, WRC_SB_SOS) && sectors < 8) {
      sos_words[sectors++] = word;
    }
  }
  int errors = 0;
  for (int i = 0; i < sectors; i++) {
    int s = sos_words[i];
    for (int c = s; c <= s + 24 && c <= word; c++) {
      int want = c == s + 12 && (vga[s + 3] != settings.fe_zone[0].vga_init ||
                                 offset[s + 3] != settings.fe_zone[0].offset_init);
      errors += mark[c] != want;
    }
  }
  printf("     commit marker: %d sectors, %d loads, %d of them split at the commit, largest N %d\n", sectors, splits,
         expected_splits, worst_noise);
  check(sectors == 3 && errors == 0, "the commit's codes mark word s + 12 alone in words s to s + 24", errors, 0);
  check(splits == 3 && expected_splits >= 2 && split_errors == 0,
        "the sample path's first reads split their windows at block 12 - zps_skip", split_errors, 0);
  wrc_sp_free(sp);
  wrc_channel_free(ch);
}

/* a sector at the offset, through the closed-loop model from the channel alone */
static void check_closed_loop(double offset, uint64_t seed) {
  wrc_channel_cfg_t cfg;
  wrc_channel_defaults(&cfg);
  cfg.seed = seed;
  cfg.offset = offset;
  cfg.phase = 0.61;
  wrc_channel_t *ch = wrc_channel_new(&cfg);
  wrc_settings_t settings;
  wrc_settings_reset(&settings);
  settings.fr.codeword_length = 4096;
  for (int z = 0; z < WRC_ZONES; z++) {
    memcpy(settings.eq_zone[z].taps, reference_taps, sizeof(reference_taps));
    settings.eq_zone[z].g1 = reference_g1;
    settings.eq_zone[z].g2 = reference_g2;
  }
  for (int i = 0; i < 3; i++) {
    wrc_sector_cfg_t sec;
    wrc_sector_defaults(&sec);
    sec.tag = 40 + i;
    sec.cw_len = 4096;
    sec.primary_mark = settings.fr.primary_mark;
    sec.alternate_mark = settings.fr.alternate_mark;
    sec.primary_errors = i == 1 ? 5 : 0;
    wrc_channel_add_sector(ch, &sec);
  }
  wrc_afe_cfg_t afe;
  wrc_afe_defaults(&afe);
  wrc_sp_t *sp = wrc_sp_new(afe.lsb_per_unit);

  int hits = 0;
  int alternates = 0;
  double square[3] = {0.0, 0.0, 0.0};
  int bits = 0;
  int fr_words = 0;
  int sector = -1;
  int position = 0;
  for (int cycle = 0; cycle < 3600; cycle++) {
    wrc_channel_cycle_t cy;
    wrc_channel_step(ch, &cy);
    wrc_adc_in_t ports = {1, {0, 0, 0, 0}, cy.gate, cy.tag, cy.zone};
    wrc_sp_cycle_t out;
    wrc_sp_step(sp, cy.analog, &ports, &settings, cycle < 16, &out);
    hits += out.fr.res_valid && out.fr.res_code == WRC_RES_HIT;
    alternates += out.fr.evt_alternate;

    /* framer output against the ideal levels of the true codeword, aligned and one bit off */
    const wrc_word_t *fr = &out.fr.word;
    if (!fr->valid) {
      continue;
    }
    fr_words++;
    if (wrc_sb_flag(fr->sb, WRC_SB_SOS)) {
      sector++;
      position = -32;
    }
    const wrc_sector_t *sec = wrc_channel_sector(ch, sector);
    for (int i = 0; i < 4; i++, position++) {
      if (position < 3 || position >= sec->cw_len - 1) {
        continue;
      }
      bits++;
      for (int shift = -1; shift <= 1; shift++) {
        int b = position + shift;
        double level = 32.0 * ((2 * sec->cw[b] - 1) + reference_g1 / 64.0 * (2 * sec->cw[b - 1] - 1) +
                               reference_g2 / 64.0 * (2 * sec->cw[b - 2] - 1));
        double d = fr->data[i] - level;
        square[shift + 1] += d * d;
      }
    }
  }
  char what[96];
  snprintf(what, sizeof(what), "closed loop at offset %+.3f: sync hits", offset);
  check(hits == 3, what, hits, 3);
  snprintf(what, sizeof(what), "closed loop at offset %+.3f: alternate fallback", offset);
  check(alternates == 1, what, alternates, 1);
  snprintf(what, sizeof(what), "closed loop at offset %+.3f: framer words", offset);
  check(fr_words == 3 * (9 + (4096 + 63) / 4), what, fr_words, 3 * (9 + (4096 + 63) / 4));
  double aligned = bits ? square[1] / bits : 1e9;
  double shifted = bits ? (square[0] < square[2] ? square[0] : square[2]) / bits : 0.0;
  snprintf(what, sizeof(what), "closed loop at offset %+.3f: error power at the codeword alignment", offset);
  check(bits > 10000 && aligned < 150.0 && aligned < 0.2 * shifted, what, aligned, shifted);
  wrc_sp_free(sp);
  wrc_channel_free(ch);
}

/* one register-model cycle with the given events and an optional register write */
static void regs_cycle(wrc_regs_model_t *m, const wrc_regs_in_t *in, int write_addr, uint32_t write_data) {
  wrc_apb_t access;
  memset(&access, 0, sizeof(access));
  if (write_addr >= 0) {
    access.valid = 1;
    access.write = 1;
    access.addr = write_addr;
    access.wdata = write_data;
    access.strb = 15;
  }
  wrc_regs_step(m, NULL, &access, in);
}

/*
 * A noise record is applied only to its own sector's zone. Zone 0 starts a
 * sector with seq 0, seven pulses take seq 1 to 7, and a sector of zone 1 may
 * then take seq 0 again. A record that the noise statistics dropped for that
 * reason arrives as the reused event. A start that finds seq 0 without a
 * result blocks every noise record of the seq until its next start.
 */
static void regs_start(wrc_regs_model_t *m, int seq, int zone) {
  wrc_regs_in_t in;
  memset(&in, 0, sizeof(in));
  in.sos_pulse = 1;
  in.sos_seq = seq;
  in.sos_zone = zone;
  regs_cycle(m, &in, -1, 0);
}

static void regs_result(wrc_regs_model_t *m, int seq, int code) {
  wrc_regs_in_t in;
  memset(&in, 0, sizeof(in));
  in.res_valid = 1;
  in.res_seq = seq;
  in.res_code = code;
  regs_cycle(m, &in, -1, 0);
}

static void check_seq_reuse(void) {
  static const struct {
    int first_result;       /* the zone-0 sector's result comes before the seq is taken again */
    int later;              /* a sector of zone 1 takes seq 0 again */
    int later_code;         /* its result, or -1 for none before the record */
    int reused;             /* the record arrives as the reused event */
    int again;              /* seq 0 starts a third time, with its result known, before a second record */
    int applied_zone;       /* zone of the last record, -1 when none lands */
    int overrun;            /* WB_OVERRUN expected */
    int seq_overrun;        /* SEQ_OVERRUN expected */
    const char *what;
  } plan[] = {
      {1, 0, -1, 0, 0, 0, 0, 0, "a record that arrives before its seq is taken again is applied to its zone"},
      {1, 1, WRC_RES_HIT, 1, 0, -1, 1, 0,
       "a record dropped because a complete sector of zone 1 took its seq raises WB_OVERRUN and lands nowhere"},
      {1, 1, WRC_RES_ABORT, 1, 0, -1, 1, 0,
       "a record dropped because an aborted sector of zone 1 took its seq raises WB_OVERRUN and lands nowhere"},
      {1, 1, WRC_RES_HIT, 0, 0, 1, 0, 0, "a record of the sector that holds the seq now lands in that sector's zone"},
      {0, 1, WRC_RES_HIT, 0, 0, -1, 0, 1,
       "a start that finds the seq without a result blocks the noise records of the seq"},
      {0, 1, WRC_RES_HIT, 0, 1, 1, 0, 1, "the next start of the seq with its result known lifts the block"},
  };
  for (unsigned i = 0; i < sizeof(plan) / sizeof(plan[0]); i++) {
    wrc_regs_model_t *m = wrc_regs_new();
    wrc_regs_in_t in;
    regs_cycle(m, memset(&in, 0, sizeof(in)), WRC_REG_CTRL, 0x8);

    /* sector of zone 0 with seq 0, then the pulses and the later sector */
    regs_start(m, 0, 0);
    if (plan[i].first_result) {
      regs_result(m, 0, WRC_RES_HIT);
    }
    for (int seq = 1; seq < 8 && plan[i].later; seq++) {
      regs_start(m, seq, 2);
      regs_result(m, seq, WRC_RES_ABORT_EARLY);
    }
    if (plan[i].later) {
      regs_start(m, 0, 1);
    }
    if (!plan[i].first_result) {
      regs_result(m, 0, WRC_RES_HIT);
    }
    if (plan[i].later_code >= 0 && plan[i].first_result) {
      regs_result(m, 0, plan[i].later_code);
    }

    /* the noise record, or the event that replaced it */
    memset(&in, 0, sizeof(in));
    in.ns.valid = !plan[i].reused;
    in.ns_reused = plan[i].reused;
    for (int c = 0; c < WRC_NS_PATTERNS; c++) {
      in.ns.coef.p1[c] = 100 + c;
      in.ns.coef.p2[c] = -50 - c;
      in.ns.coef.var[c] = 70 + c;
    }
    regs_cycle(m, &in, -1, 0);
    memset(&in, 0, sizeof(in));
    regs_cycle(m, &in, -1, 0);
    regs_cycle(m, &in, -1, 0);

    /* seq 0 once more, with its result, and a second record of zone 1 */
    if (plan[i].again) {
      for (int seq = 1; seq < 8; seq++) {
        regs_start(m, seq, 2);
        regs_result(m, seq, WRC_RES_ABORT_EARLY);
      }
      regs_start(m, 0, 1);
      regs_result(m, 0, WRC_RES_HIT);
      memset(&in, 0, sizeof(in));
      in.ns.valid = 1;
      for (int c = 0; c < WRC_NS_PATTERNS; c++) {
        in.ns.coef.p1[c] = 100 + c;
        in.ns.coef.p2[c] = -50 - c;
        in.ns.coef.var[c] = 70 + c;
      }
      regs_cycle(m, &in, -1, 0);
      memset(&in, 0, sizeof(in));
      regs_cycle(m, &in, -1, 0);
      regs_cycle(m, &in, -1, 0);
    }

    /* live NP_PRED0 and NP_VAR0 of zones 0 and 1, NS_RECORDS and both overruns */
    const uint32_t pred = 100u | (uint32_t)(-50 & 0x3ff) << 16;
    const uint32_t var = 70u | 71u << 8 | 72u << 16 | 73u << 24;
    int ok = 1;
    for (int z = 0; z < 2; z++) {
      int applied = plan[i].applied_zone == z;
      ok &= wrc_regs_peek(m, WRC_REG_LIVE + 0x100 * z + 0xa0) == (applied ? pred : 0u);
      ok &= wrc_regs_peek(m, WRC_REG_LIVE + 0x100 * z + 0xc0) == (applied ? var : 0x38383838u);
    }
    uint32_t records = plan[i].applied_zone < 0 ? 0u : 1u << (8 * plan[i].applied_zone);
    ok &= wrc_regs_peek(m, 0x1c4) == records;
    uint32_t raw = wrc_regs_peek(m, 0x100);
    ok &= (int)((raw >> WRC_IRQ_WB_OVERRUN) & 1) == plan[i].overrun;
    ok &= (int)((raw >> WRC_IRQ_SEQ_OVERRUN) & 1) == plan[i].seq_overrun;
    check(ok, plan[i].what, (double)wrc_regs_peek(m, 0x1c4), (double)records);
    printf("register model: %s: %s\n", plan[i].what, ok ? "ok" : "FAIL");
    wrc_regs_free(m);
  }
}

int main(void) {
  check_interpolator();
  check_cordic();
  check_fit_split();
  check_split_phase();
  check_split_window();
  check_quiet_gate();
  check_gate_window();
  check_code_marker();
  check_commit_marker();
  check_equalizer();
  check_closed_loop(-0.003, 21);
  check_closed_loop(0.0, 22);
  check_closed_loop(0.003, 23);
  check_seq_reuse();
  printf("sample-path model: %d checks, %d failed\n", checks, failures);
  printf("%s\n", failures ? "FAIL sample_path_model" : "PASS sample_path_model");
  return failures ? 1 : 0;
}
