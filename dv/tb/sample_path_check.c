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
  check_equalizer();
  check_closed_loop(-0.003, 21);
  check_closed_loop(0.0, 22);
  check_closed_loop(0.003, 23);
  check_seq_reuse();
  printf("sample-path model: %d checks, %d failed\n", checks, failures);
  printf("%s\n", failures ? "FAIL sample_path_model" : "PASS sample_path_model");
  return failures ? 1 : 0;
}
