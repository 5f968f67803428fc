#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "afe.h"
#include "channel.h"
#include "double_model.h"
#include "wrc_model.h"

/* the reference channel of the accuracy target, as the target harness sets it up */
#define DESIGN_SNR 18.0
#define LENGTH 36864
#define RUN_MAX 20

/* register map, from the software header */
#define REG_CODEWORD_LENGTH 0x050
#define REG_ZONE_UPDATE 0x00c
#define REG_TA_CTRL 0x084
#define REG_STAGING0 0x400
#define ZONE_TAP(j) (0x40 + 4 * (j))
#define ZONE_TARGET 0x80
#define TA_CTRL_DEFAULT 0x00401c00u

typedef struct {
  int seed;
  int seeds;
  double snr;
  int sectors;
  int ta_sectors;
  double rise;
  double decay;
  int threshold;
  double lsb;
} options_t;

static options_t opt = {11, 2, 18.2, 25, 14, 3.0, 150.0, 448, 24.0};

typedef struct {
  int64_t bit;
  int64_t onset_cycle;
  int detected;
  int peak;
} trial_t;

typedef struct {
  long false_detections;
  long late_detections;
  long trials;
  long found;
  double peak_sum;
  int peak_low;
  double vga_sum;
  long vga_count;
  int vga_low;
  int vga_high;
  int max_baseline[RUN_MAX + 1];
  long windows[RUN_MAX + 1];
  int64_t worst_cycle;
  int worst_run;
  int worst_baseline;
  int worst_vga;
  int worst_seed;
  const char *worst_where;
  char worst_bits[32];
} result_t;

static void write_reg(wrc_regs_model_t *regs, int addr, uint32_t data) {
  wrc_regs_in_t none;
  memset(&none, 0, sizeof(none));
  wrc_apb_t setup = {1, 1, addr, data, 15, 0, 0, 0};
  wrc_apb_t access = {1, 1, addr, data, 15, 0, 0, 0};
  wrc_regs_step(regs, &setup, NULL, &none);
  wrc_regs_step(regs, NULL, &access, &none);
}

/* longest run of equal media bits among the bit cells of the 16 samples of a baseline */
static int longest_run(const wrc_channel_t *ch, int64_t first, int64_t last) {
  int best = 0;
  int run = 0;
  int previous = -1;
  for (int64_t k = first; k <= last; k++) {
    int b = wrc_channel_bit(ch, k);
    run = b >= 0 && b == previous ? run + 1 : 1;
    previous = b;
    best = run > best ? run : best;
  }
  return best;
}

/*
 * One run of the closed-loop sample-path model on the reference channel.
 * amplitude 0 runs without asperities and with detection off, and records the
 * baselines of the data; otherwise every codeword carries asperities of that
 * amplitude every 2,048 bits and detection is on with the given threshold.
 */
static int run(double amplitude, int seed, const wrc_dchain_cfg_t *design, result_t *out) {
  wrc_channel_cfg_t cfg;
  wrc_channel_defaults(&cfg);
  cfg.seed = (uint64_t)seed;
  cfg.pw50 = 1.0;
  cfg.use_snr = 1;
  cfg.snr_db = opt.snr;
  cfg.jitter_share = 0.5;
  cfg.lead_bits = 1024;
  wrc_channel_t *ch = wrc_channel_new(&cfg);
  if (!ch) {
    return -1;
  }
  int sectors = amplitude != 0.0 ? opt.ta_sectors : opt.sectors;
  for (int i = 0; i < sectors; i++) {
    wrc_sector_cfg_t sector;
    wrc_sector_defaults(&sector);
    sector.tag = i;
    sector.zone = 0;
    sector.cw_len = LENGTH;
    sector.primary_mark = design->primary_mark;
    sector.alternate_mark = design->alternate_mark;
    if (wrc_channel_add_sector(ch, &sector) < 0) {
      return -1;
    }
  }
  trial_t *trial = NULL;
  int trials = 0;
  if (amplitude != 0.0) {
    trial = calloc((size_t)sectors * (LENGTH / 2048 + 1), sizeof(*trial));
    for (int i = 0; i < sectors; i++) {
      const wrc_sector_t *sec = wrc_channel_sector(ch, i);
      for (int64_t from = 512; from + 1536 <= LENGTH; from += 2048) {
        uint64_t draw = wrc_channel_mix((uint64_t)seed * 977 + 0x7461, (uint64_t)trials);
        wrc_asperity_t ta = {sec->cw_bit + from + (int64_t)(draw % 1024), amplitude, opt.rise, opt.decay};
        if (wrc_channel_add_asperity(ch, &ta) < 0) {
          return -1;
        }
        trial[trials].bit = ta.bit;
        trial[trials].onset_cycle = -1;
        trial[trials].peak = 0;
        trials++;
      }
    }
  }

  wrc_regs_model_t *regs = wrc_regs_new();
  write_reg(regs, REG_CODEWORD_LENGTH, LENGTH);
  for (int j = 0; j < WRC_DM_TAPS; j++) {
    write_reg(regs, REG_STAGING0 + ZONE_TAP(j), (uint32_t)design->taps[j] & 0xfff);
  }
  write_reg(regs, REG_STAGING0 + ZONE_TARGET, (uint32_t)((design->g1 & 0xff) | (design->g2 & 0xff) << 8));
  write_reg(regs, REG_ZONE_UPDATE, 1);
  uint32_t ta_ctrl = (TA_CTRL_DEFAULT & ~(0x1ffu << 4)) | (uint32_t)(opt.threshold & 0x1ff) << 4;
  write_reg(regs, REG_TA_CTRL, amplitude != 0.0 ? ta_ctrl | 1 : ta_ctrl);
  wrc_settings_t settings;
  wrc_regs_settings(regs, &settings);

  wrc_sp_t *sp = wrc_sp_new(opt.lsb);
  int sums[4] = {0, 0, 0, 0};
  double times[4][WRC_LANES];
  int64_t end = -1;
  for (int64_t cycle = 0; end < 0 || cycle < end; cycle++) {
    wrc_channel_cycle_t in;
    wrc_channel_step(ch, &in);
    wrc_adc_in_t ports;
    memset(&ports, 0, sizeof(ports));
    ports.adc_valid = 1;
    ports.read_gate = in.gate;
    ports.tag = in.tag;
    ports.zone = in.zone;
    wrc_sp_cycle_t step;
    wrc_sp_step(sp, in.analog, &ports, &settings, cycle < 16, &step);
    if (cycle < 16) {
      continue;
    }

    /* baseline of the chapter over the last four words of adc codes */
    int slot = (int)(cycle & 3);
    sums[slot] = step.adc[0] + step.adc[1] + step.adc[2] + step.adc[3];
    memcpy(times[slot], in.time, sizeof(in.time));
    int baseline = sums[0] + sums[1] + sums[2] + sums[3];
    int magnitude = abs(baseline);

    if (in.gate && wrc_channel_sector(ch, in.sector)->cw_bit <= (int64_t)in.time[0]) {
      out->vga_sum += step.fe.vga_code;
      if (out->vga_count == 0 || step.fe.vga_code < out->vga_low) {
        out->vga_low = step.fe.vga_code;
      }
      if (out->vga_count == 0 || step.fe.vga_code > out->vga_high) {
        out->vga_high = step.fe.vga_code;
      }
      out->vga_count++;
    }
    if (amplitude == 0.0 && cycle >= 24) {
      int64_t first = (int64_t)floor(times[(cycle - 3) & 3][0] + 0.5);
      int64_t last = (int64_t)floor(in.time[3] + 0.5);
      int length = longest_run(ch, first, last);
      length = length > RUN_MAX ? RUN_MAX : length;
      out->windows[length]++;
      if (magnitude > out->max_baseline[length]) {
        out->max_baseline[length] = magnitude;
      }
      if (magnitude > out->worst_baseline) {
        out->worst_baseline = magnitude;
        out->worst_run = length;
        out->worst_cycle = cycle;
        out->worst_vga = step.fe.vga_code;
        out->worst_seed = seed;
        out->worst_where = "gap";
        if (in.gate) {
          const wrc_sector_t *sec = wrc_channel_sector(ch, in.sector);
          double t = in.time[0];
          out->worst_where = t < sec->primary_bit ? "preamble" : t < sec->cw_bit ? "sync marks"
                           : t < sec->post_bit ? "codeword" : "postamble";
        }
        int n = 0;
        for (int64_t k = first; k <= last && n < 31; k++) {
          out->worst_bits[n++] = wrc_channel_bit(ch, k) > 0 ? '1' : '0';
        }
        out->worst_bits[n] = 0;
      }
    }

    /* an asperity is found when the hangover counter rises from 16 cycles before its onset to one
       decay time after it; a rise up to six decay times after it counts as late */
    for (int i = 0; i < trials; i++) {
      trial_t *t = &trial[i];
      if (t->onset_cycle < 0 && in.time[3] >= (double)t->bit) {
        t->onset_cycle = cycle;
      }
    }
    int explained = 0;
    int late = 0;
    for (int i = 0; i < trials; i++) {
      trial_t *t = &trial[i];
      int64_t from = t->onset_cycle >= 0 ? t->onset_cycle - 16 : (int64_t)(t->bit / 4) - 16;
      int64_t to = t->onset_cycle >= 0 ? t->onset_cycle + (int64_t)(opt.decay / 4.0) : -1;
      if (cycle >= from && (t->onset_cycle < 0 || cycle <= to)) {
        if (step.fe.evt_ta) {
          t->detected = 1;
          explained = 1;
        }
        if (t->onset_cycle >= 0 && magnitude > t->peak) {
          t->peak = magnitude;
        }
      } else if (t->onset_cycle >= 0 && cycle > to && cycle <= t->onset_cycle + (int64_t)(6.0 * opt.decay / 4.0)) {
        late = 1;
      }
    }
    if (step.fe.evt_ta) {
      out->late_detections += !explained && late;
      out->false_detections += !explained && !late;
    }
    if (end < 0 && in.sector < 0 && wrc_channel_sector(ch, sectors - 1)->gate_fall_cycle >= 0) {
      end = cycle + 64;
    }
  }
  out->trials += trials;
  for (int i = 0; i < trials; i++) {
    out->found += trial[i].detected;
    out->peak_sum += trial[i].peak;
    out->peak_low = trial[i].peak < out->peak_low ? trial[i].peak : out->peak_low;
  }
  free(trial);
  wrc_sp_free(sp);
  wrc_regs_free(regs);
  wrc_channel_free(ch);
  return 0;
}

static void usage(void) {
  fprintf(stderr, "usage: ta_sweep [-seed n] [-seeds n] [-snr dB] [-sectors n] [-ta-sectors n] [-threshold t] [-lsb codes] [-decay T] [-rise T] "
                  "amplitude ...\n");
}

int main(int argc, char **argv) {
  setvbuf(stdout, NULL, _IOLBF, 0);
  double amplitudes[256];
  int count = 0;
  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "-seed") && i + 1 < argc) {
      opt.seed = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "-seeds") && i + 1 < argc) {
      opt.seeds = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "-snr") && i + 1 < argc) {
      opt.snr = atof(argv[++i]);
    } else if (!strcmp(argv[i], "-sectors") && i + 1 < argc) {
      opt.sectors = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "-ta-sectors") && i + 1 < argc) {
      opt.ta_sectors = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "-threshold") && i + 1 < argc) {
      opt.threshold = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "-lsb") && i + 1 < argc) {
      opt.lsb = atof(argv[++i]);
    } else if (!strcmp(argv[i], "-decay") && i + 1 < argc) {
      opt.decay = atof(argv[++i]);
    } else if (!strcmp(argv[i], "-rise") && i + 1 < argc) {
      opt.rise = atof(argv[++i]);
    } else if (argv[i][0] != '-' || (argv[i][1] >= '0' && argv[i][1] <= '9')) {
      if (count < 256) {
        amplitudes[count++] = atof(argv[i]);
      }
    } else {
      usage();
      return 2;
    }
  }

  wrc_dchain_cfg_t design;
  wrc_dchain_defaults(&design);
  design.codeword_length = LENGTH;
  double white;
  double jitter;
  wrc_channel_noise_sigmas(DESIGN_SNR, 0.5, 1.0, &white, &jitter);
  double sigma = sqrt(white * white + jitter * jitter * wrc_channel_jitter_gain(1.0));
  if (wrc_dchain_design(&design, 1.0, sigma, 7) != 0) {
    printf("ta sweep: FAIL, no equalizer design\n");
    return 1;
  }
  if (opt.ta_sectors < 1 || opt.ta_sectors * (LENGTH / 2048) > WRC_CHANNEL_MAX_ASPERITIES) {
    printf("ta sweep: FAIL, -ta-sectors must lie from 1 to %d\n", WRC_CHANNEL_MAX_ASPERITIES / (LENGTH / 2048));
    return 2;
  }
  printf("ta sweep: seeds %d to %d, %.2f dB, for each seed %d sectors of %d bits of data and %d with asperities (rise "
         "%.1f and decay %.1f bits), threshold %d, %.1f adc lsb per saturation level at vga code 64\n",
         opt.seed, opt.seed + opt.seeds - 1, opt.snr, opt.sectors, LENGTH, opt.ta_sectors, opt.rise, opt.decay, opt.threshold, opt.lsb);

  /* data alone: the largest baseline for each longest run of equal bits under the 16 samples */
  result_t data;
  memset(&data, 0, sizeof(data));
  for (int k = 0; k < opt.seeds; k++) {
    if (run(0.0, opt.seed + k, &design, &data) != 0) {
      printf("ta sweep: FAIL, the data run did not start\n");
      return 1;
    }
  }
  long windows = 0;
  for (int r = 1; r <= RUN_MAX; r++) {
    windows += data.windows[r];
  }
  printf("ta sweep: data, %ld baselines, vga code %.1f on average in the codewords (%d to %d)\n", windows,
         data.vga_count ? data.vga_sum / (double)data.vga_count : 0.0, data.vga_low, data.vga_high);
  for (int r = 1; r <= RUN_MAX; r++) {
    if (data.windows[r]) {
      printf("ta sweep: data, longest run %2d%s bits, %8ld baselines, largest |b| %d\n", r, r == RUN_MAX ? "+" : "",
             data.windows[r], data.max_baseline[r]);
    }
  }
  printf("ta sweep: data, largest |b| %d with a longest run of %d bits (%s), seed %d cycle %lld in the %s, vga code "
         "%d\n",
         data.worst_baseline, data.worst_run, data.worst_bits, data.worst_seed, (long long)data.worst_cycle,
         data.worst_where ? data.worst_where : "?", data.worst_vga);
  if (windows == 0) {
    printf("ta sweep: FAIL, no baseline was measured\n");
    return 1;
  }

  /* asperities of each amplitude, with detection on */
  int failed = 0;
  static long found[256];
  static long trials[256];
  for (int i = 0; i < count; i++) {
    result_t r;
    memset(&r, 0, sizeof(r));
    r.peak_low = 1 << 20;
    int started = 1;
    for (int k = 0; k < opt.seeds && started; k++) {
      started = run(amplitudes[i], opt.seed + k, &design, &r) == 0;
    }
    if (!started || r.trials == 0) {
      printf("ta sweep: FAIL, the run at amplitude %.3f did not start\n", amplitudes[i]);
      failed = 1;
      continue;
    }
    found[i] = r.found;
    trials[i] = r.trials;
    printf("ta sweep: amplitude %+.3f, %ld of %ld asperities detected, %ld detections later in an asperity's decay, "
           "%ld without one, peak |b| mean %.1f lowest %d, mean vga code %.1f\n",
           amplitudes[i], r.found, r.trials, r.late_detections, r.false_detections, r.peak_sum / (double)r.trials,
           r.peak_low,
           r.vga_count ? r.vga_sum / (double)r.vga_count : 0.0);
  }

  /* for each sign, the smallest amplitude from which every larger one of the sweep found every asperity,
     and the smallest that found half of them */
  for (int sign = 1; sign >= -1; sign -= 2) {
    double every = 0.0;
    double half = 0.0;
    int any = 0;
    for (int i = 0; i < count; i++) {
      double a = amplitudes[i] * sign;
      if (a <= 0.0 || trials[i] == 0) {
        continue;
      }
      any = 1;
      int all_above = 1;
      for (int j = 0; j < count; j++) {
        if (amplitudes[j] * sign >= a && found[j] != trials[j]) {
          all_above = 0;
        }
      }
      if (all_above && (every == 0.0 || a < every)) {
        every = a;
      }
      if (2 * found[i] >= trials[i] && (half == 0.0 || a < half)) {
        half = a;
      }
    }
    if (!any) {
      continue;
    }
    printf("ta sweep: %s asperities, every one detected from %.3f saturation levels on, half of them from %.3f\n",
           sign > 0 ? "positive" : "negative", every, half);
    if (every == 0.0) {
      printf("ta sweep: FAIL, the largest %s amplitude of the sweep missed an asperity\n",
             sign > 0 ? "positive" : "negative");
      failed = 1;
    }
  }
  return failed;
}
