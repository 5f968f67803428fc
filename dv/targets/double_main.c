#include <math.h>
#include <stddef.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/wrc_regs.h"
#include "channel.h"
#include "double_model.h"
#include "metrics.h"

/* adc lsb per saturation unit, so that vga code 64 is close to the agc target */
#define WRC_TARGET_LSB_PER_UNIT 24.0

/* timing fields at the reset values of the register map */
static void loop_reset_values(wrc_dchain_cfg_t *cfg) {
  uint32_t acq_shift = WRC_ZONE_ACQ_SHIFT_RESET;
  uint32_t trk_kp = WRC_ZONE_TRK_KP_RESET;
  uint32_t trk_ki = WRC_ZONE_TRK_KI_RESET;
  uint32_t tr_ctrl = WRC_TR_CTRL_RESET;
  uint32_t tr_acq = WRC_TR_ACQ_RESET;
  cfg->acq_kp[0] = (int)((acq_shift & WRC_ZONE_ACQ_SHIFT_KP1_MASK) >> WRC_ZONE_ACQ_SHIFT_KP1_SHIFT);
  cfg->acq_kp[1] = (int)((acq_shift & WRC_ZONE_ACQ_SHIFT_KP2_MASK) >> WRC_ZONE_ACQ_SHIFT_KP2_SHIFT);
  cfg->acq_ki[0] = (int)((acq_shift & WRC_ZONE_ACQ_SHIFT_KI1_MASK) >> WRC_ZONE_ACQ_SHIFT_KI1_SHIFT);
  cfg->acq_ki[1] = (int)((acq_shift & WRC_ZONE_ACQ_SHIFT_KI2_MASK) >> WRC_ZONE_ACQ_SHIFT_KI2_SHIFT);
  int gains[4] = {
      (int)((trk_kp & WRC_ZONE_TRK_KP_KP1_MASK) >> WRC_ZONE_TRK_KP_KP1_SHIFT),
      (int)((trk_kp & WRC_ZONE_TRK_KP_KP2_MASK) >> WRC_ZONE_TRK_KP_KP2_SHIFT),
      (int)((trk_ki & WRC_ZONE_TRK_KI_KI1_MASK) >> WRC_ZONE_TRK_KI_KI1_SHIFT),
      (int)((trk_ki & WRC_ZONE_TRK_KI_KI2_MASK) >> WRC_ZONE_TRK_KI_KI2_SHIFT),
  };
  for (int gear = 0; gear < 2; gear++) {
    cfg->trk_kp[gear][0] = gains[gear] >> 5;
    cfg->trk_kp[gear][1] = gains[gear] & 31;
    cfg->trk_ki[gear][0] = gains[2 + gear] >> 5;
    cfg->trk_ki[gear][1] = gains[2 + gear] & 31;
  }
  cfg->zps_skip = (int)((tr_ctrl & WRC_TR_CTRL_ZPS_SKIP_MASK) >> WRC_TR_CTRL_ZPS_SKIP_SHIFT);
  cfg->fit_en = (int)((tr_ctrl & WRC_TR_CTRL_FIT_EN_MASK) >> WRC_TR_CTRL_FIT_EN_SHIFT);
  cfg->trk_en = (int)((tr_ctrl & WRC_TR_CTRL_TRK_EN_MASK) >> WRC_TR_CTRL_TRK_EN_SHIFT);
  cfg->acq_bits = (int)((tr_acq & WRC_TR_ACQ_BITS_MASK) >> WRC_TR_ACQ_BITS_SHIFT);
  cfg->acq_gear = (int)((tr_acq & WRC_TR_ACQ_GEAR_MASK) >> WRC_TR_ACQ_GEAR_SHIFT);
  cfg->acq_comp = (int)((tr_acq & WRC_TR_ACQ_COMP_MASK) >> WRC_TR_ACQ_COMP_SHIFT);
  cfg->trk_gear = (int)((WRC_TR_TRK_GEAR_RESET & WRC_TR_TRK_GEAR_GEAR_MASK) >> WRC_TR_TRK_GEAR_GEAR_SHIFT);
}

/* a loop field other than its reset value, for exploring gains: name=v[,v...] */
static int loop_field(wrc_dchain_cfg_t *cfg, const char *text) {
  static const struct {
    const char *name;
    size_t offset;
    int count;
  } fields[] = {
      {"acq_kp", offsetof(wrc_dchain_cfg_t, acq_kp), 2},
      {"acq_ki", offsetof(wrc_dchain_cfg_t, acq_ki), 2},
      {"trk_kp", offsetof(wrc_dchain_cfg_t, trk_kp), 4},
      {"trk_ki", offsetof(wrc_dchain_cfg_t, trk_ki), 4},
      {"zps_skip", offsetof(wrc_dchain_cfg_t, zps_skip), 1},
      {"fit_en", offsetof(wrc_dchain_cfg_t, fit_en), 1},
      {"acq_bits", offsetof(wrc_dchain_cfg_t, acq_bits), 1},
      {"acq_gear", offsetof(wrc_dchain_cfg_t, acq_gear), 1},
      {"acq_comp", offsetof(wrc_dchain_cfg_t, acq_comp), 1},
      {"trk_en", offsetof(wrc_dchain_cfg_t, trk_en), 1},
      {"trk_gear", offsetof(wrc_dchain_cfg_t, trk_gear), 1},
  };
  const char *eq = strchr(text, '=');
  if (!eq) return -1;
  for (size_t f = 0; f < sizeof(fields) / sizeof(fields[0]); f++) {
    if (strlen(fields[f].name) != (size_t)(eq - text) || strncmp(text, fields[f].name, (size_t)(eq - text)))
      continue;
    int *value = (int *)((char *)cfg + fields[f].offset);
    const char *p = eq + 1;
    for (int i = 0; i < fields[f].count; i++) {
      char *end;
      value[i] = (int)strtol(p, &end, 10);
      if (end == p) return -1;
      if (*end != ',') return i + 1 == fields[f].count ? 0 : -1;
      p = end + 1;
    }
    return 0;
  }
  return -1;
}

/* phase delay of a tap set at the 2T frequency, in samples after the cursor */
static double tap_delay_2t(const double *taps) {
  double re = 0.0;
  double im = 0.0;
  for (int j = 0; j < WRC_DM_TAPS; j++) {
    re += taps[j] * cos(-M_PI / 2.0 * (j - 8));
    im += taps[j] * sin(-M_PI / 2.0 * (j - 8));
  }
  return -atan2(im, re) / (M_PI / 2.0);
}

/* energy centroid of a tap set, in tap positions */
static double tap_centroid(const double *taps) {
  double moment = 0.0;
  double energy = 0.0;
  for (int j = 0; j < WRC_DM_TAPS; j++) {
    moment += j * taps[j] * taps[j];
    energy += taps[j] * taps[j];
  }
  return energy > 0.0 ? moment / energy : 0.0;
}

static double tap_centroid_int(const int *taps) {
  double values[WRC_DM_TAPS];
  for (int j = 0; j < WRC_DM_TAPS; j++) values[j] = taps[j];
  return tap_centroid(values);
}

static double tap_delay_2t_int(const int *taps) {
  double values[WRC_DM_TAPS];
  for (int j = 0; j < WRC_DM_TAPS; j++) values[j] = taps[j];
  return tap_delay_2t(values);
}

/* time of the first sample at or after media bit b, less b, with sample n at phase + n * (1 + offset) */
static double phase_at(double phase, double offset, int64_t b) {
  double n = ceil(((double)b - phase) / (1.0 + offset));
  return phase + n * (1.0 + offset) - (double)b;
}

static double phase_distance(double a, double b) {
  double d = fabs(a - b);
  return d < 1.0 - d ? d : 1.0 - d;
}

/* the first bit from `from` on, within 400 bits, whose sampling phase is closest to `want` */
static int64_t aim_bit(double phase, double offset, int64_t from, double want) {
  int64_t best = from;
  for (int64_t b = from + 1; b <= from + 400; b++)
    if (phase_distance(phase_at(phase, offset, b), want) < phase_distance(phase_at(phase, offset, best), want))
      best = b;
  return best;
}

/* double-precision model of the sample path and detector on the target channel */
static void usage(void) {
  fprintf(stderr,
          "usage: double_main [-snr dB] [-jitter share] [-offset o] [-phase p] [-sectors n]\n"
          "                   [-bits n] [-seed s] [-length n] [-design dB] [-max-ber b]\n"
          "                   [-adapt bits] [-wb mask] [-detune share] [-ber-from sector]\n"
          "                   [-loop field=value[,value...]]... [-ns-adapt 0|1] [-skip sectors]\n"
          "                   [-watch 0|1] [-sector-phase p] [-gap bits] [-lsb per-unit]\n"
          "                   [-vga-init code] [-offset-init code] [-check-step 0|1]\n");
}

int main(int argc, char **argv) {
  double snr = 20.0;
  double jitter = 0.5;
  double offset = 0.0;
  double phase = 0.0;
  int sectors = 4;
  long bits = 0;
  int seed = 1;
  int length = 36864;
  double design_snr = 18.0;
  double max_ber = -1.0;
  int adapt = 0;
  int write_back = 0;
  double detune = 0.0;
  int ber_from = 0;
  const char *loop[32];
  int loops = 0;
  int np_adapt = 0;
  int skip = 0;
  int watch = 0;
  double sector_phase = -1.0;
  int gap_bits = 64;
  double lsb_per_unit = WRC_TARGET_LSB_PER_UNIT;
  int vga_init = -1;
  int offset_init = 0;
  int check_step = 0;
  for (int i = 1; i + 1 < argc; i += 2) {
    if (!strcmp(argv[i], "-snr")) snr = atof(argv[i + 1]);
    else if (!strcmp(argv[i], "-jitter")) jitter = atof(argv[i + 1]);
    else if (!strcmp(argv[i], "-offset")) offset = atof(argv[i + 1]);
    else if (!strcmp(argv[i], "-phase")) phase = atof(argv[i + 1]);
    else if (!strcmp(argv[i], "-sectors")) sectors = atoi(argv[i + 1]);
    else if (!strcmp(argv[i], "-bits")) bits = atol(argv[i + 1]);
    else if (!strcmp(argv[i], "-seed")) seed = atoi(argv[i + 1]);
    else if (!strcmp(argv[i], "-length")) length = atoi(argv[i + 1]);
    else if (!strcmp(argv[i], "-design")) design_snr = atof(argv[i + 1]);
    else if (!strcmp(argv[i], "-max-ber")) max_ber = atof(argv[i + 1]);
    else if (!strcmp(argv[i], "-adapt")) adapt = atoi(argv[i + 1]);
    else if (!strcmp(argv[i], "-wb")) write_back = atoi(argv[i + 1]);
    else if (!strcmp(argv[i], "-detune")) detune = atof(argv[i + 1]);
    else if (!strcmp(argv[i], "-ber-from")) ber_from = atoi(argv[i + 1]);
    else if (!strcmp(argv[i], "-loop") && loops < 32) loop[loops++] = argv[i + 1];
    else if (!strcmp(argv[i], "-ns-adapt")) np_adapt = atoi(argv[i + 1]);
    else if (!strcmp(argv[i], "-skip")) skip = atoi(argv[i + 1]);
    else if (!strcmp(argv[i], "-watch")) watch = atoi(argv[i + 1]);
    else if (!strcmp(argv[i], "-sector-phase")) sector_phase = atof(argv[i + 1]);
    else if (!strcmp(argv[i], "-gap")) gap_bits = atoi(argv[i + 1]);
    else if (!strcmp(argv[i], "-lsb")) lsb_per_unit = atof(argv[i + 1]);
    else if (!strcmp(argv[i], "-vga-init")) vga_init = atoi(argv[i + 1]);
    else if (!strcmp(argv[i], "-offset-init")) offset_init = atoi(argv[i + 1]);
    else if (!strcmp(argv[i], "-check-step")) check_step = atoi(argv[i + 1]);
    else {
      usage();
      return 2;
    }
  }
  if (bits > 0) sectors = (int)((bits + length - 1) / length);
  if (vga_init > 127 || offset_init < -64 || offset_init > 63 || lsb_per_unit <= 0.0) {
    usage();
    return 2;
  }

  wrc_channel_cfg_t ccfg;
  wrc_channel_defaults(&ccfg);
  ccfg.seed = (uint64_t)seed;
  ccfg.pw50 = 1.0;
  ccfg.offset = offset;
  ccfg.phase = phase;
  ccfg.use_snr = 1;
  ccfg.snr_db = snr;
  ccfg.jitter_share = jitter;
  ccfg.lead_bits = 1024;

  /* with a sector phase the lead and every gap are stretched so that each preamble starts at that phase */
  int *gaps = calloc((size_t)(sectors > 0 ? sectors : 1), sizeof(int));
  for (int s = 0; s < sectors; s++) gaps[s] = gap_bits;
  if (sector_phase >= 0.0) {
    if (offset == 0.0) ccfg.phase = sector_phase;
    int64_t start = aim_bit(ccfg.phase, offset, ccfg.lead_bits, sector_phase);
    ccfg.lead_bits = (int)start;
    for (int s = 0; s + 1 < sectors; s++) {
      int64_t end = start + WRC_CHANNEL_PREAMBLE_BITS + 2 * WRC_CHANNEL_MARK_BITS + length + WRC_CHANNEL_POSTAMBLE_BITS;
      int64_t next = aim_bit(ccfg.phase, offset, end + gap_bits, sector_phase);
      gaps[s] = (int)(next - end);
      start = next;
    }
  }
  wrc_channel_t *channel = wrc_channel_new(&ccfg);
  wrc_dchain_cfg_t cfg;
  wrc_dchain_defaults(&cfg);
  cfg.codeword_length = length;
  cfg.np_adapt = np_adapt;
  if (vga_init >= 0) cfg.vga_init = vga_init;
  cfg.offset_init = offset_init;
  loop_reset_values(&cfg);
  for (int i = 0; i < loops; i++) {
    if (loop_field(&cfg, loop[i]) != 0) {
      usage();
      return 2;
    }
    printf("double model: loop field %s\n", loop[i]);
  }
  double white;
  double jit;
  wrc_channel_noise_sigmas(design_snr, jitter, 1.0, &white, &jit);
  if (wrc_dchain_design(&cfg, 1.0, sqrt(white * white + jit * jit * wrc_channel_jitter_gain(1.0)), 7) != 0) {
    printf("double model: FAIL, tap design did not converge\n");
    return 1;
  }
  printf("double model: taps");
  for (int j = 0; j < WRC_DM_TAPS; j++) printf(" %d", cfg.taps[j]);
  printf(", target g1 %d g2 %d\n", cfg.g1, cfg.g2);
  /* the same detuned start as the rtl runs: the adapted taps scaled down, the held taps 7 to 9 kept */
  if (detune != 0.0) {
    for (int j = 0; j < WRC_DM_TAPS; j++)
      if (j < 7 || j > 9) cfg.taps[j] = (int)lround(cfg.taps[j] * (1.0 - detune));
  }
  cfg.adapt_taps = adapt & 1;
  cfg.adapt_target = (adapt >> 1) & 1;
  cfg.wb_tr = (write_back >> 1) & 1;
  cfg.wb_eq = (write_back >> 2) & 1;
  for (int s = 0; s < sectors; s++) {
    wrc_sector_cfg_t sector;
    wrc_sector_defaults(&sector);
    sector.tag = s & 0xff;
    sector.cw_len = length;
    sector.primary_mark = cfg.primary_mark;
    sector.alternate_mark = cfg.alternate_mark;
    sector.gap_bits = gaps[s];
    wrc_channel_add_sector(channel, &sector);
    double at = phase_at(ccfg.phase, offset, wrc_channel_sector(channel, s)->start_bit);
    if (sector_phase >= 0.0 && phase_distance(at, sector_phase) > 0.002) {
      printf("double model: FAIL, sector %d starts at phase %.4f, not %.4f\n", s, at, sector_phase);
      return 1;
    }
  }
  free(gaps);
  wrc_dchain_t *chain = wrc_dchain_new(&cfg, lsb_per_unit);
  wrc_ber_t ber = {0, 0};
  wrc_mi_t mi;
  wrc_mi_init(&mi, 2048, 40.0);
  wrc_stat_t acq = {0, 0.0, 0.0, 0.0};
  wrc_stat_t acq_first = {0, 0.0, 0.0, 0.0};
  wrc_stat_t acq_learned = {0, 0.0, 0.0, 0.0};
  int decoded = 0;
  int missed = 0;
  long slips = 0;
  int64_t *last_bit = malloc((size_t)sectors * sizeof(int64_t));
  for (int s = 0; s < sectors; s++) last_bit[s] = -1;
  int *slipped = calloc((size_t)sectors, sizeof(int));
  int slip_sectors = 0;
  double *acq_square = calloc((size_t)sectors, sizeof(double));
  int *acq_count = calloc((size_t)sectors, sizeof(int));
  int *acq_from_learned = calloc((size_t)sectors, sizeof(int));
  double *bit80_error = calloc((size_t)sectors, sizeof(double));
  int *bit80_seen = calloc((size_t)sectors, sizeof(int));
  int *held_code = calloc((size_t)sectors, sizeof(int));
  int *held_offset = calloc((size_t)sectors, sizeof(int));
  int64_t *sos_at = malloc((size_t)sectors * sizeof(int64_t));
  for (int s = 0; s < sectors; s++) sos_at[s] = -1;
  int step_windows = 0;
  int offset_windows = 0;
  int plain_windows = 0;
  int fits_checked = 0;
  int step_failures = 0;
  double true_word = 1.0 / (1.0 + offset) - 1.0;
  double fine = cfg.offset_init + cfg.dc_fine / 1024.0;
  int zone_offset = (int)floor(fine + 0.5);
  zone_offset = zone_offset < -64 ? -64 : zone_offset > 63 ? 63 : zone_offset;
  double *phase_sum = calloc((size_t)sectors, sizeof(double));
  long *phase_count = calloc((size_t)sectors, sizeof(long));
  double centroid_start = tap_centroid_int(cfg.taps);
  double centroid_worst = 0.0;
  double delay_start = tap_delay_2t_int(cfg.taps);
  double delay_worst = 0.0;
  double phase_low = 0.0;
  double phase_high = 0.0;
  int phase_sectors = 0;
  int next_sector = 0;
  int64_t limit = 2000 + (int64_t)sectors * (length + 600) / 3;
  for (int64_t cycle = 0; cycle < limit && decoded < sectors; cycle++) {
    wrc_channel_cycle_t in;
    wrc_channel_step(channel, &in);
    wrc_dchain_cycle(chain, &in);
    /* the codes driven in the sos cycle are the ones held since the sector before */
    if (in.gate_rise) {
      int vga;
      int offset_code;
      wrc_dchain_codes(chain, &vga, &offset_code);
      printf("double model: sector %d sos at cycle %lld, vga code held %d, zone vga_init %d, offset code held %d, "
             "zone offset code %d\n",
             in.sector, (long long)cycle, vga, cfg.vga_init, offset_code, zone_offset);
      if (in.sector >= 0 && in.sector < sectors) {
        held_code[in.sector] = vga;
        held_offset[in.sector] = offset_code;
        sos_at[in.sector] = cycle;
      }
    }

    /*
     * the code step check: with the gate low long enough before the sos, the only step in the window is
     * the commit's, a window without noise is quiet, so it is split there, and a fit across the step lands
     * within 0.03 %, the residual that the adc's rounding leaves without a step. this model drives new afe
     * codes one cycle earlier than the front end does, so the commit's codes reach block 11 - zps_skip
     * here instead of 12 - zps_skip
     */
    wrc_dchain_window_t window;
    while (wrc_dchain_pop_window(chain, &window)) {
      if (!check_step) continue;
      int s = -1;
      for (int t = 0; t < sectors; t++)
        if (sos_at[t] >= 0 && sos_at[t] <= window.first_cycle && (t & 0xff) == window.tag) s = t;
      if (s < 0) {
        printf("double model: FAIL, window from cycle %lld with tag %d has no sector\n", (long long)window.first_cycle,
               window.tag);
        step_failures++;
        continue;
      }
      int vga_step = held_code[s] != cfg.vga_init;
      int offset_step = held_offset[s] != zone_offset;
      int step = vga_step || offset_step;
      int block = 11 - cfg.zps_skip;
      uint32_t expected = step ? 1u << block : 0u;
      int quiet = window.quiet < 0.25;
      int ok = window.marks == expected && window.marked == (step ? block : 0) && quiet &&
               window.split == (step ? block : 0);
      char seen[96] = "none";
      int used = 0;
      for (int i = 0; i < 22; i++)
        if (window.marks >> i & 1)
          used += snprintf(seen + used, sizeof(seen) - (size_t)used, "%s%d (cycle %lld)", used ? ", " : "", i,
                           (long long)(window.first_cycle + i));
      printf("double model: sector %d window from cycle %lld, held vga %d offset %d, zone vga %d offset %d, "
             "marked blocks %s, n %.4f turn (bound 0.25)%s, m %d, expected %s%d, %s, load error %+.4f T",
             s, (long long)window.first_cycle, held_code[s], held_offset[s], cfg.vga_init, zone_offset, seen,
             window.quiet, quiet ? "" : " over", window.split, step ? "block " : "none, m ", step ? block : 0,
             window.fit_used ? "fit" : "no fit", window.load_error);
      if (window.fit_used && step) {
        double error = window.fit - true_word;
        int fit_ok = fabs(error) <= 3e-4;
        printf(", fit %+.5f %% true %+.5f %% error %+.5f %% (bound 0.03 %%)%s", 100.0 * window.fit,
               100.0 * true_word, 100.0 * error, fit_ok ? "" : " over");
        ok = ok && fit_ok;
        fits_checked++;
      }
      printf(": %s\n", ok ? "ok" : "FAIL");
      step_failures += !ok;
      if (step)
        step_windows++;
      else
        plain_windows++;
      offset_windows += offset_step && !vga_step;
    }
    wrc_dchain_instant_t instant;
    while (wrc_dchain_pop_instant(chain, &instant)) {
      /* instants near preamble bits 80 to 95 of the sector that owns them */
      for (int s = 0; s < wrc_channel_sector_count(channel); s++) {
        const wrc_sector_t *sec = wrc_channel_sector(channel, s);
        double nearest = floor(instant.time + 0.5);
        if (nearest >= sec->start_bit + 80 && nearest <= sec->start_bit + 95) {
          wrc_stat_add(&acq, instant.time - nearest);
          wrc_stat_add(instant.first_read ? &acq_first : &acq_learned, instant.time - nearest);
          acq_square[s] += (instant.time - nearest) * (instant.time - nearest);
          acq_count[s]++;
          acq_from_learned[s] = !instant.first_read;
          if (nearest == sec->start_bit + 80 && !bit80_seen[s]) {
            bit80_seen[s] = 1;
            bit80_error[s] = fabs(instant.time - nearest);
          }
          break;
        }
        /* after acquisition every instant lands on the next bit */
        if (nearest > sec->start_bit + 96 && nearest < sec->end_bit) {
          if (last_bit[s] >= 0 && (int64_t)nearest != last_bit[s] + 1) {
            if (!slipped[s]++) {
              slip_sectors++;
              printf("double model: sector %d slips first at media bit %lld\n", s, (long long)nearest);
            }
            slips++;
          }
          last_bit[s] = (int64_t)nearest;
          phase_sum[s] += instant.time - nearest;
          phase_count[s]++;
          break;
        }
      }
    }
    wrc_dchain_sector_t out;
    while (wrc_dchain_pop_sector(chain, &out)) {
      /* sectors without sync give no output, so match by tag */
      const wrc_sector_t *sec = NULL;
      while (next_sector < sectors && !sec) {
        const wrc_sector_t *candidate = wrc_channel_sector(channel, next_sector++);
        if (candidate->tag == out.tag)
          sec = candidate;
        else
          missed++;
      }
      if (!sec || out.aborted) {
        wrc_dchain_sector_free(&out);
        continue;
      }
      if (watch) {
        /* the zone after this sector's write-back, and the sampling phase over its tracking instants */
        double taps[WRC_DM_TAPS];
        double g1;
        double g2;
        wrc_dchain_zone(chain, taps, &g1, &g2);
        double c = tap_centroid(taps);
        double phase = phase_count[sec->index] ? phase_sum[sec->index] / phase_count[sec->index] : 0.0;
        if (fabs(c - centroid_start) > centroid_worst) centroid_worst = fabs(c - centroid_start);
        if (phase_sectors++ == 0) phase_low = phase_high = phase;
        if (phase < phase_low) phase_low = phase;
        if (phase > phase_high) phase_high = phase;
        printf("double model: after sector %d taps", sec->index);
        for (int j = 0; j < WRC_DM_TAPS; j++) printf(" %.1f", taps[j]);
        double delay = tap_delay_2t(taps);
        if (fabs(delay - delay_start) > delay_worst) delay_worst = fabs(delay - delay_start);
        printf(", target %.2f %.2f, 2T phase delay %.4f, centroid %.4f, sector mean timing error %+.4f T\n", g1, g2,
               delay, c, phase);
      }
      if (decoded >= skip && sec->index >= ber_from) {
        wrc_ber_add(&ber, sec->cw, out.decision, (size_t)out.length);
        for (int b = 0; b < out.length; b++) wrc_mi_add(&mi, out.llr[b], sec->cw[b]);
      }
      decoded++;
      wrc_dchain_sector_free(&out);
    }
  }
  missed += sectors - next_sector;
  printf("double model: snr %.2f dB, %d sectors decoded, %d without sync, ber %.4e (%llu of %llu), mi %.4f, "
         "acquisition rms %.4f T over %llu instants, %ld cycle slips in %d sectors\n",
         snr, decoded, missed, wrc_ber_value(&ber), (unsigned long long)ber.errors,
         (unsigned long long)ber.bits, wrc_mi_value(&mi), wrc_stat_rms(&acq),
         (unsigned long long)acq.count, slips, slip_sectors);
  printf("double model: acquisition rms %.4f T over %llu instants of first reads, %.4f T over %llu instants with a "
         "learned frequency\n",
         wrc_stat_rms(&acq_first), (unsigned long long)acq_first.count, wrc_stat_rms(&acq_learned),
         (unsigned long long)acq_learned.count);
  double bit80_worst[2] = {0.0, 0.0};
  int bit80_sectors[2] = {0, 0};
  for (int s = 0; s < sectors; s++) {
    if (!bit80_seen[s]) continue;
    bit80_sectors[acq_from_learned[s]]++;
    if (bit80_error[s] > bit80_worst[acq_from_learned[s]]) bit80_worst[acq_from_learned[s]] = bit80_error[s];
  }
  printf("double model: timing error at preamble bit 80 at most %.4f T over %d first reads, %.4f T over %d sectors "
         "with a learned frequency\n",
         bit80_worst[0], bit80_sectors[0], bit80_worst[1], bit80_sectors[1]);

  /* without noise every sector, split or whole, stays within the timing chapter's 0.04 T at preamble bit 80 */
  int bit80_failures = 0;
  for (int s = 0; s < sectors && check_step; s++) {
    if (bit80_seen[s] && bit80_error[s] < 0.04) continue;
    if (bit80_seen[s])
      printf("double model: sector %d timing error at preamble bit 80 %.4f T (bound 0.04 T): FAIL\n", s,
             bit80_error[s]);
    else
      printf("double model: sector %d has no instant at preamble bit 80: FAIL\n", s);
    bit80_failures++;
  }
  for (int s = 0; s < sectors; s++) {
    if (acq_count[s] == 0) continue;
    printf("double model: sector %d acquisition %s, rms %.4f T over %d instants, phase %.4f\n", s,
           acq_from_learned[s] ? "learned" : "first", sqrt(acq_square[s] / acq_count[s]), acq_count[s],
           phase_at(ccfg.phase, offset, wrc_channel_sector(channel, s)->start_bit));
  }
  if (watch)
    printf("double model: zone 2T phase delay %.4f samples programmed, largest move %.4f; energy centroid largest "
           "move %.4f taps; sector mean timing error %+.4f T to %+.4f T over %d sectors\n",
           delay_start, delay_worst, centroid_worst, phase_low, phase_high, phase_sectors);
  free(last_bit);
  free(acq_square);
  free(acq_count);
  free(acq_from_learned);
  free(phase_sum);
  free(held_code);
  free(held_offset);
  free(sos_at);
  free(bit80_error);
  free(bit80_seen);
  free(slipped);
  free(phase_count);
  wrc_mi_free(&mi);
  wrc_dchain_free(chain);
  wrc_channel_free(channel);
  /* a check that saw no step or no fit across one has checked nothing */
  if (check_step) {
    int ok = step_failures == 0 && bit80_failures == 0 && step_windows > 0 && fits_checked > 0;
    printf("double model: code step check %s, %d windows with a step (%d with the offset code's alone), %d "
           "without, %d fits across a step, %d failed, %d sectors over the bound at preamble bit 80\n",
           ok ? "PASS" : "FAIL", step_windows, offset_windows, plain_windows, fits_checked, step_failures,
           bit80_failures);
    if (!ok) return 1;
  }
  /* a self-check: every sector decoded, no slip, ber at most max_ber */
  if (max_ber >= 0.0) {
    int ok = decoded == sectors && slips == 0 && wrc_ber_value(&ber) <= max_ber;
    printf("double model: %s\n", ok ? "PASS" : "FAIL");
    return ok ? 0 : 1;
  }
  return decoded > 0 ? 0 : 1;
}
