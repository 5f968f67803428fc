#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "afe.h"
#include "channel.h"

static int failures;
static int checks;

static void check(int ok, const char *what, double seen, double expected) {
  checks++;
  if (!ok) {
    failures++;
    printf("FAIL %s: seen %.9g, expected %.9g\n", what, seen, expected);
  }
}

static int popcount32(uint32_t x) {
  int n = 0;
  while (x) {
    n += (int)(x & 1);
    x >>= 1;
  }
  return n;
}

/* isolated-bit response summed over the true bits, independent of the transition sum */
static double reference_readback(const wrc_channel_t *ch, double pw50, double t) {
  int64_t centre = (int64_t)floor(t);
  double value = 0.0;
  for (int64_t k = centre - 13; k <= centre + 13; k++) {
    int bit = wrc_channel_bit(ch, k);
    if (bit < 0) {
      return NAN;
    }
    double h = 0.5 * (tanh(log(3.0) * (t - k + 0.5) / pw50) - tanh(log(3.0) * (t - k - 0.5) / pw50));
    value += (bit ? 1.0 : -1.0) * h;
  }
  return value;
}

static void check_layout_and_readback(void) {
  wrc_channel_cfg_t cfg;
  wrc_channel_defaults(&cfg);
  cfg.seed = 11;
  cfg.phase = 0.37;
  cfg.offset = 0.003;
  cfg.pw50 = 1.0;
  wrc_channel_t *ch = wrc_channel_new(&cfg);

  wrc_sector_cfg_t sec;
  wrc_sector_defaults(&sec);
  sec.tag = 0x5a;
  sec.zone = 2;
  sec.cw_len = 1000;
  sec.primary_errors = 3;
  sec.alternate_errors = 0;
  uint8_t *data = malloc(1000);
  for (int i = 0; i < 1000; i++) {
    data[i] = (uint8_t)((i * 7 + (i >> 3)) & 1);
  }
  sec.data = data;
  wrc_channel_add_sector(ch, &sec);
  sec.data = NULL;
  sec.tag = 0x33;
  sec.zone = 1;
  sec.drop_bit = 100;
  sec.primary_errors = 0;
  sec.alternate_errors = 5;
  wrc_channel_add_sector(ch, &sec);

  const wrc_sector_t *s0 = wrc_channel_sector(ch, 0);
  const wrc_sector_t *s1 = wrc_channel_sector(ch, 1);
  check(s0->start_bit == 256, "first sector starts after the lead bits", (double)s0->start_bit, 256);
  check(s0->cw_bit - s0->start_bit == 96 + 64, "preamble and marks before codeword bit 0",
        (double)(s0->cw_bit - s0->start_bit), 160);
  check(s1->start_bit - s0->end_bit == 64, "gap between sectors", (double)(s1->start_bit - s0->end_bit),
        64);
  check(popcount32(s0->primary_written ^ 0xa3c59e0fu) == 3, "primary mark errors",
        popcount32(s0->primary_written ^ 0xa3c59e0fu), 3);
  check(s0->alternate_written == 0x4d2bf1c6u, "alternate mark intact", s0->alternate_written,
        0x4d2bf1c6u);
  check(popcount32(s1->alternate_written ^ 0x4d2bf1c6u) == 5, "alternate mark errors",
        popcount32(s1->alternate_written ^ 0x4d2bf1c6u), 5);
  check(memcmp(s0->cw, data, 1000) == 0, "explicit codeword copied", 0, 0);

  double worst = 0.0;
  int64_t sample = 0;
  int media_errors = 0;
  int time_errors = 0;
  int gate_errors = 0;
  int high_cycles[2] = {0, 0};
  int previous_gate = 0;
  double previous_t0 = -1e9;
  for (int cycle = 0; cycle < 800; cycle++) {
    wrc_channel_cycle_t out;
    wrc_channel_step(ch, &out);
    for (int lane = 0; lane < 4; lane++, sample++) {
      double expected_t = 0.37 + (double)sample * 1.003;
      if (fabs(out.time[lane] - expected_t) > 1e-9) {
        time_errors++;
      }
      double ref = reference_readback(ch, 1.0, out.time[lane]);
      double err = fabs(ref - out.clean[lane]);
      if (!(err <= worst)) {
        worst = isnan(err) ? 1e9 : err;
      }
      if (fabs(out.analog[lane] - out.clean[lane]) > 1e-12) {
        media_errors++;
      }
    }

    /* gate against the sector times */
    double t0 = out.time[0];
    int expected_gate = 0;
    for (int i = 0; i < 2; i++) {
      const wrc_sector_t *s = wrc_channel_sector(ch, i);
      double rise = (double)s->start_bit - 0.5;
      double fall = i == 1 ? (double)(s->cw_bit + 100) - 0.5 : (double)s->end_bit - 0.5;
      if (t0 >= rise && t0 < fall) {
        expected_gate = 1;
        high_cycles[i]++;
        if (out.sector != i || out.tag != s->tag || out.zone != s->zone) {
          gate_errors++;
        }
        if (previous_t0 < rise && !out.gate_rise) {
          gate_errors++;
        }
      }
    }
    if (out.gate != expected_gate) {
      gate_errors++;
    }
    if (out.gate && !previous_gate && !out.gate_rise) {
      gate_errors++;
    }
    previous_gate = out.gate;
    previous_t0 = t0;

    /* media bits of the first sector while they are in the history */
    if (cycle == 400) {
      for (int64_t k = s0->start_bit; k < s0->post_bit; k++) {
        int expected;
        if (k < s0->primary_bit) {
          expected = ((k - s0->start_bit) & 2) ? 0 : 1;
        } else if (k < s0->alternate_bit) {
          expected = (s0->primary_written >> (31 - (k - s0->primary_bit))) & 1;
        } else if (k < s0->cw_bit) {
          expected = (s0->alternate_written >> (31 - (k - s0->alternate_bit))) & 1;
        } else {
          expected = data[k - s0->cw_bit];
        }
        if (wrc_channel_bit(ch, k) != expected) {
          media_errors++;
        }
      }
    }
  }
  check(worst < 1e-9, "noiseless readback equals the bit-response sum", worst, 0);
  check(time_errors == 0, "sample times follow phase + n (1 + offset)", time_errors, 0);
  check(media_errors == 0, "media bits and noiseless analog", media_errors, 0);
  check(gate_errors == 0, "gate, tag and zone follow the sector times", gate_errors, 0);
  check(s1->dropped && s1->gate_fall_cycle > s1->gate_rise_cycle, "dropped gate recorded",
        s1->dropped, 1);
  double span0 = (double)(s0->end_bit - s0->start_bit) / (4 * 1.003);
  check(fabs(high_cycles[0] - span0) <= 1.0, "gate-high cycles of a full sector", high_cycles[0], span0);
  double span1 = (double)(s1->cw_bit + 100 - s1->start_bit) / (4 * 1.003);
  check(fabs(high_cycles[1] - span1) <= 1.0, "gate-high cycles of a dropped sector", high_cycles[1],
        span1);
  wrc_channel_free(ch);
  free(data);
}

static double noise_power(double snr_db, double share, uint64_t seed) {
  wrc_channel_cfg_t cfg;
  wrc_channel_defaults(&cfg);
  cfg.seed = seed;
  cfg.use_snr = 1;
  cfg.snr_db = snr_db;
  cfg.jitter_share = share;
  wrc_channel_t *ch = wrc_channel_new(&cfg);
  double sum = 0.0;
  int n = 0;
  for (int cycle = 0; cycle < 50000; cycle++) {
    wrc_channel_cycle_t out;
    wrc_channel_step(ch, &out);
    for (int lane = 0; lane < 4; lane++) {
      double d = out.analog[lane] - out.clean[lane];
      sum += d * d;
      n++;
    }
  }
  wrc_channel_free(ch);
  return sum / n;
}

static void check_noise(void) {
  double white = noise_power(10.0, 0.0, 3);
  check(fabs(white / 0.1 - 1.0) < 0.02, "white noise power at 10 dB", white, 0.1);
  double jitter = noise_power(22.0, 1.0, 4);
  double expected = pow(10.0, -2.2);
  check(fabs(jitter / expected - 1.0) < 0.08, "jitter noise power at 22 dB", jitter, expected);
  double mixed = noise_power(16.0, 0.5, 5);
  expected = pow(10.0, -1.6);
  check(fabs(mixed / expected - 1.0) < 0.06, "mixed noise power at 16 dB", mixed, expected);
  double a = noise_power(16.0, 0.5, 5);
  check(a == mixed, "same seed gives the same noise", a, mixed);
  double b = noise_power(16.0, 0.5, 6);
  check(b != mixed, "another seed gives other noise", b, mixed);
}

static void check_impairments(void) {
  wrc_channel_cfg_t cfg;
  wrc_channel_defaults(&cfg);
  cfg.seed = 21;
  cfg.dc_offset = 0.125;
  cfg.asymmetry = 0.1;
  cfg.wander_amplitude = 0.2;
  cfg.wander_period = 1000.0;
  cfg.wander_phase = 0.3;
  wrc_channel_t *ch = wrc_channel_new(&cfg);
  wrc_asperity_t ta = {5000, 0.75, 0.0, 200.0};
  wrc_channel_add_asperity(ch, &ta);
  int errors = 0;
  double worst = 0.0;
  for (int cycle = 0; cycle < 2000; cycle++) {
    wrc_channel_cycle_t out;
    wrc_channel_step(ch, &out);
    for (int lane = 0; lane < 4; lane++) {
      double t = out.time[lane];
      double r = out.clean[lane];
      double expected = r + 0.1 * r * r + 0.125 + 0.2 * sin(2.0 * M_PI * t / 1000.0 + 0.3);
      if (t >= 5000.0) {
        expected += 0.75 * exp(-(t - 5000.0) / 200.0);
      }
      double err = fabs(out.analog[lane] - expected);
      if (err > worst) {
        worst = err;
      }
      if (err > 1e-12) {
        errors++;
      }
    }
  }
  check(errors == 0, "offset, asymmetry, wander and asperity are added as stated", worst, 0);
  wrc_channel_free(ch);

  /* ac coupling removes a constant input */
  wrc_channel_defaults(&cfg);
  cfg.coupling_corner = 0.01;
  ch = wrc_channel_new(&cfg);
  wrc_sector_cfg_t sec;
  wrc_sector_defaults(&sec);
  uint8_t ones[512];
  memset(ones, 1, sizeof(ones));
  sec.cw_len = 512;
  sec.data = ones;
  wrc_channel_add_sector(ch, &sec);
  const wrc_sector_t *s = wrc_channel_sector(ch, 0);
  double last = 1.0;
  for (int cycle = 0; cycle < 300; cycle++) {
    wrc_channel_cycle_t out;
    wrc_channel_step(ch, &out);
    if (out.time[3] > (double)s->cw_bit + 400.0 && out.time[3] < (double)s->post_bit - 20.0) {
      last = out.analog[3];
    }
  }
  check(fabs(last) < 0.1, "ac coupling decays a long run of ones", last, 0);
  wrc_channel_free(ch);
}

static void check_afe(void) {
  check(wrc_afe_gain(96) == 2.0, "gain of code 96", wrc_afe_gain(96), 2.0);
  check(wrc_afe_gain(64) == 1.0, "gain of code 64", wrc_afe_gain(64), 1.0);
  check(wrc_afe_gain(32) == 0.5, "gain of code 32", wrc_afe_gain(32), 0.5);
  check(fabs(wrc_afe_gain(127) - pow(2.0, 63.0 / 32.0)) < 1e-12, "gain of code 127", wrc_afe_gain(127),
        pow(2.0, 63.0 / 32.0));
  check(wrc_afe_quantize(0.5) == 1 && wrc_afe_quantize(-0.5) == 0 && wrc_afe_quantize(0.49) == 0,
        "round to nearest, halves up", wrc_afe_quantize(0.5), 1);
  check(wrc_afe_quantize(40.0) == 31 && wrc_afe_quantize(-40.0) == -32, "saturation",
        wrc_afe_quantize(-40.0), -32);

  wrc_afe_cfg_t cfg;
  wrc_afe_defaults(&cfg);
  cfg.lsb_per_unit = 10.0;
  cfg.reset_vga = 64;
  cfg.reset_offset = 0;
  wrc_afe_t afe;
  wrc_afe_init(&afe, &cfg);
  double analog[4] = {1.0, -1.0, 0.26, 5.0};
  int codes[4];
  wrc_afe_convert(&afe, 0, analog, codes);
  check(codes[0] == 10 && codes[1] == -10 && codes[2] == 3 && codes[3] == 31, "reset codes before any drive",
        codes[2], 3);

  for (int cycle = 0; cycle < 40; cycle++) {
    int vga = cycle < 10 ? 64 : 96;
    int offset = cycle < 20 ? 0 : 0x78; /* -8, so +2 LSB */
    wrc_afe_drive(&afe, cycle, vga, offset);
    wrc_afe_convert(&afe, cycle, analog, codes);
    int expected0 = cycle < 18 ? 10 : 20;
    int expected2 = cycle < 18 ? 3 : 5;
    if (cycle >= 28) {
      expected0 = 22;
      expected2 = 7;
    }
    char what[64];
    snprintf(what, sizeof(what), "afe codes in cycle %d", cycle);
    check(codes[0] == expected0 && codes[2] == expected2, what, codes[0], expected0);
  }
  check(wrc_afe_pack((int[]){1, -1, -32, 31}) == (1u | 0x3fu << 6 | 0x20u << 12 | 0x1fu << 18),
        "lane packing", 0, 0);
}

static void check_offset_direction(void) {
  wrc_channel_cfg_t cfg;
  wrc_channel_defaults(&cfg);
  cfg.offset = -0.003;
  wrc_channel_t *ch = wrc_channel_new(&cfg);
  wrc_channel_cycle_t out;
  for (int cycle = 0; cycle < 1000; cycle++) {
    wrc_channel_step(ch, &out);
  }
  check(fabs(out.time[3] - 3999 * 0.997) < 1e-9, "negative offset spans fewer bits", out.time[3],
        3999 * 0.997);
  wrc_channel_set_offset(ch, 0.002);
  wrc_channel_step(ch, &out);
  check(fabs(out.time[0] - 4000 * 0.997) < 1e-9 && fabs(out.time[3] - (4000 * 0.997 + 3 * 1.002)) < 1e-9,
        "offset change keeps the time continuous", out.time[3], 4000 * 0.997 + 3 * 1.002);
  wrc_channel_free(ch);

  double white;
  double jitter;
  wrc_channel_noise_sigmas(10.0, 0.5, 1.0, &white, &jitter);
  check(fabs(white * white + wrc_channel_jitter_gain(1.0) * jitter * jitter - 0.1) < 1e-12,
        "noise sigmas add up to the snr", white * white + wrc_channel_jitter_gain(1.0) * jitter * jitter,
        0.1);
}

static void check_scramble(void) {
  wrc_channel_cfg_t cfg;
  wrc_channel_defaults(&cfg);
  cfg.scramble_sideband = 1;
  wrc_channel_t *ch = wrc_channel_new(&cfg);
  wrc_sector_cfg_t sec;
  wrc_sector_defaults(&sec);
  sec.cw_len = 600;
  sec.tag = 0xc4;
  sec.zone = 3;
  wrc_channel_add_sector(ch, &sec);
  int rises = 0;
  int changes = 0;
  int previous = -1;
  for (int cycle = 0; cycle < 400; cycle++) {
    wrc_channel_cycle_t out;
    wrc_channel_step(ch, &out);
    if (out.gate_rise) {
      rises++;
      check(out.tag == 0xc4 && out.zone == 3, "sideband in the rise cycle", out.tag, 0xc4);
    }
    if (previous >= 0 && out.tag != previous) {
      changes++;
    }
    previous = out.tag;
  }
  check(rises == 1, "one gate rise", rises, 1);
  check(changes > 100, "sideband scrambled outside the rise cycle", changes, 100);
  wrc_channel_free(ch);
}

/* a sector cut at its drop: the next sector's preamble follows the gap after the fall */
static void check_cut(void) {
  wrc_channel_cfg_t cfg;
  wrc_channel_defaults(&cfg);
  cfg.seed = 21;
  cfg.phase = 0.3;
  wrc_channel_t *ch = wrc_channel_new(&cfg);
  wrc_sector_cfg_t sec;
  wrc_sector_defaults(&sec);
  sec.cw_len = 512;
  sec.drop_bit = -100;
  sec.cut = 1;
  wrc_channel_add_sector(ch, &sec);
  sec.drop_bit = WRC_CHANNEL_NO_DROP;
  sec.cut = 0;
  wrc_channel_add_sector(ch, &sec);
  const wrc_sector_t *s0 = wrc_channel_sector(ch, 0);
  const wrc_sector_t *s1 = wrc_channel_sector(ch, 1);
  check(s0->end_bit == s0->start_bit + 60, "cut sector ends at its drop", (double)(s0->end_bit - s0->start_bit), 60);
  check(s1->start_bit == s0->end_bit + 64, "next sector after the gap of the cut one",
        (double)(s1->start_bit - s0->end_bit), 64);

  /* one cycle is four bits at zero offset, so the gate is high 15 cycles and low 16 */
  int runs[3] = {0, 0, 0};
  int run = 0;
  int preamble_errors = 0;
  for (int cycle = 0; cycle < 200; cycle++) {
    wrc_channel_cycle_t out;
    wrc_channel_step(ch, &out);
    int phase_of_run = run == 0 ? out.gate : run == 1 ? !out.gate : out.gate;
    if (phase_of_run) {
      runs[run]++;
    } else if (runs[run] > 0 && run < 2) {
      run++;
      runs[run]++;
    }
  }
  for (int64_t k = s1->start_bit; k < s1->primary_bit; k++) {
    preamble_errors += wrc_channel_bit(ch, k) != (((k - s1->start_bit) & 2) ? 0 : 1);
  }
  check(runs[0] == 15, "gate cycles of the cut sector", runs[0], 15);
  check(runs[1] == 16, "gate-low cycles after the cut sector", runs[1], 16);
  check(preamble_errors == 0, "preamble of the sector after the cut one", preamble_errors, 0);
  wrc_channel_free(ch);
}

int main(void) {
  check_layout_and_readback();
  check_noise();
  check_impairments();
  check_afe();
  check_offset_direction();
  check_scramble();
  check_cut();
  printf("channel and afe: %d checks, %d failed\n", checks, failures);
  printf("%s\n", failures ? "FAIL channel_model" : "PASS channel_model");
  return failures ? 1 : 0;
}
