#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "channel.h"
#include "wrc_model.h"

#define REPORT_LIMIT 20

typedef struct {
  uint64_t state;
} unit_rng_t;

static uint64_t draw(unit_rng_t *rng) {
  rng->state += 0x9e3779b97f4a7c15ULL;
  return wrc_channel_mix(rng->state, 7);
}

static int below(unit_rng_t *rng, int n) { return n <= 1 ? 0 : (int)(draw(rng) % (uint64_t)n); }
static double uniform(unit_rng_t *rng) { return (double)(draw(rng) >> 11) * (1.0 / 9007199254740992.0); }
static int chance(unit_rng_t *rng, double p) { return uniform(rng) < p; }
static int between(unit_rng_t *rng, int low, int high) { return low + below(rng, high - low + 1); }

/* shared run bookkeeping */
typedef struct {
  const char *unit;
  int64_t cycle;
  int64_t compared;
  int64_t mismatches;
  int known;                /* a reset has passed, so the model state is defined */
} run_t;

static void mismatch(run_t *run, const char *field, int lane, long long expected, long long seen) {
  run->mismatches++;
  if (run->mismatches <= REPORT_LIMIT) {
    if (lane >= 0) {
      printf("MISMATCH %s cycle %lld %s lane %d: expected %lld, seen %lld\n", run->unit,
             (long long)run->cycle, field, lane, expected, seen);
    } else {
      printf("MISMATCH %s cycle %lld %s: expected %lld, seen %lld\n", run->unit, (long long)run->cycle,
             field, expected, seen);
    }
  }
}

static void compare(run_t *run, const char *field, int lane, long long expected, long long seen) {
  run->compared++;
  if (expected != seen) {
    mismatch(run, field, lane, expected, seen);
  }
}

static int summary(const run_t *run, const char *fmt, ...) {
  printf("%s: %lld cycles, %lld fields compared, %lld mismatches\n", run->unit, (long long)run->cycle,
         (long long)run->compared, (long long)run->mismatches);
  va_list args;
  va_start(args, fmt);
  vprintf(fmt, args);
  va_end(args);
  return (int)(run->mismatches > 0x7fffffff ? 0x7fffffff : run->mismatches);
}

static uint32_t sector_sb(int seq, int zone, int tag, int sos, int eos, unit_rng_t *rng) {
  /* the other sideband bits carry noise that every unit must drop */
  uint32_t noise = (uint32_t)(draw(rng) & 0x1fc);
  return wrc_sb_sector(seq, zone, tag) | noise | ((uint32_t)sos << WRC_SB_SOS) | ((uint32_t)eos << WRC_SB_EOS);
}

/* ---- equalizer ---- */

static struct {
  run_t run;
  unit_rng_t rng;
  wrc_eq_model_t *model;
  wrc_eq_set_t zone[WRC_ZONES];
  wrc_eq_cfg_t cfg;
  wrc_word_t in;
  int reset;
  int words_left;
  int idle_left;
  int seq;
  int zone_now;
  int tag;
  int track_from;
  int reset_left;
  int wb_taps_seen[WRC_EQ_TAPS];
  int64_t saturations;
  int64_t writebacks;
  int64_t resets;
  int64_t short_sectors;
  int64_t erased_inputs;
  int64_t limits;
  int64_t te_terms;
  int64_t counts[6];
} eq;

static void eq_random_set(wrc_eq_set_t *set) {
  int wild = chance(&eq.rng, 0.25);
  for (int j = 0; j < WRC_EQ_TAPS; j++) {
    set->taps[j] = wild ? between(&eq.rng, -2048, 2047) : between(&eq.rng, -200, 200);
  }
  if (!wild) {
    set->taps[WRC_EQ_CURSOR] = between(&eq.rng, 600, 1600);
  }
  set->g1 = between(&eq.rng, -128, 127);
  set->g2 = between(&eq.rng, -128, 127);
  /* small shifts run the working values into their limits */
  set->tap_shift = chance(&eq.rng, 0.2) ? between(&eq.rng, 0, 4) : between(&eq.rng, 5, 31);
  set->target_shift = chance(&eq.rng, 0.2) ? between(&eq.rng, 0, 4) : between(&eq.rng, 5, 31);
}

int sp_eq_begin(int seed) {
  memset(&eq, 0, sizeof(eq));
  eq.run.unit = "equalizer";
  eq.rng.state = (uint64_t)seed * 0x100000001b3ULL;
  eq.model = wrc_eq_new();
  for (int z = 0; z < WRC_ZONES; z++) {
    eq_random_set(&eq.zone[z]);
  }
  eq.cfg.adapt_taps = 1;
  eq.cfg.adapt_target = 1;
  eq.reset = 1;
  eq.reset_left = 4;
  return eq.model ? 0 : -1;
}

int sp_eq_zone_tap(int zone, int tap) { return eq.zone[zone & 3].taps[tap & 15]; }
int sp_eq_zone_g1(int zone) { return eq.zone[zone & 3].g1; }
int sp_eq_zone_g2(int zone) { return eq.zone[zone & 3].g2; }
int sp_eq_zone_tap_shift(int zone) { return eq.zone[zone & 3].tap_shift; }
int sp_eq_zone_target_shift(int zone) { return eq.zone[zone & 3].target_shift; }
void sp_eq_wb_tap(int tap, int value) { eq.wb_taps_seen[tap & 15] = value; }

static void eq_next_inputs(int *zone_changed) {
  wrc_word_t *in = &eq.in;
  memset(in, 0, sizeof(*in));
  *zone_changed = 0;

  if (eq.reset_left > 0) {
    eq.reset = 1;
    eq.reset_left--;
    eq.words_left = 0;
    eq.idle_left = below(&eq.rng, 4);
    return;
  }
  eq.reset = 0;
  if (chance(&eq.rng, 1.0 / 40000)) {
    eq.reset_left = between(&eq.rng, 1, 5);
    eq.resets++;
  }
  if (chance(&eq.rng, 0.002)) {
    eq_random_set(&eq.zone[below(&eq.rng, WRC_ZONES)]);
    *zone_changed = 1;
  }
  if (chance(&eq.rng, 0.005)) {
    eq.cfg.freeze = !eq.cfg.freeze;
  }
  if (chance(&eq.rng, 0.001)) {
    eq.cfg.adapt_taps = !eq.cfg.adapt_taps;
  }
  if (chance(&eq.rng, 0.001)) {
    eq.cfg.adapt_target = !eq.cfg.adapt_target;
  }

  if (eq.words_left == 0) {
    if (eq.idle_left > 0) {
      eq.idle_left--;
      return;
    }
    /* sos and eos never share a tr_ word, so the shortest sector has two */
    eq.words_left = chance(&eq.rng, 0.05) ? 2 : between(&eq.rng, 3, 700);
    eq.track_from = between(&eq.rng, 0, 40);
    eq.short_sectors += eq.words_left == 2;
    eq.zone_now = below(&eq.rng, WRC_ZONES);
    eq.tag = below(&eq.rng, 256);
    eq.seq = (eq.seq + 1) & 7;
    in->sb = 1u << WRC_SB_SOS;
  } else if (chance(&eq.rng, 0.1)) {
    return;
  }

  in->valid = 1;
  int sos = (in->sb >> WRC_SB_SOS) & 1;
  int eos = eq.words_left == 1;
  in->sb = sector_sb(eq.seq, eq.zone_now, eq.tag, sos, eos, &eq.rng);
  in->count = chance(&eq.rng, 0.8) ? 4 : chance(&eq.rng, 0.5) ? 3 : 5;
  eq.counts[in->count]++;
  int loud = chance(&eq.rng, 0.3);
  for (int i = 0; i < WRC_TR_LANES; i++) {
    /* lanes past the count carry noise that the unit must ignore */
    in->data[i] = loud ? between(&eq.rng, -128, 127) : between(&eq.rng, -60, 60);
    in->erase[i] = chance(&eq.rng, 0.01);
    in->track[i] = eq.track_from == 0 && !eos;
    if (i < in->count) {
      eq.erased_inputs += in->erase[i];
    }
  }
  if (eq.track_from > 0) {
    eq.track_from--;
  }
  eq.words_left--;
  if (eos) {
    eq.idle_left = chance(&eq.rng, 0.3) ? 0 : below(&eq.rng, 20);
  }
}

/*
 * Called at each clock edge with the outputs of the cycle that ends there.
 * Returns the inputs of the next cycle.
 */
void sp_eq_cycle(int eq_valid, int eq_count, long long eq_data, int eq_dec, int eq_sb, long long eq_desc,
                 int te_valid, int te_seq, int te_error, int te_count, int dd_valid, int dd_seq, int dd_dc_error,
                 int dd_agc_error, int wb_valid, int wb_seq, int wb_g1, int wb_g2, int evt_saturation,
                 int evt_adapt_limit, int *rst_n, int *tr_valid, int *tr_count, long long *tr_data, int *tr_erase,
                 int *tr_track, int *tr_sb, int *adapt_taps, int *adapt_target, int *freeze, int *zone_changed) {
  run_t *run = &eq.run;
  if (run->cycle > 0) {
    wrc_eq_out_t out;
    wrc_word_t idle;
    memset(&idle, 0, sizeof(idle));
    wrc_eq_step(eq.model, eq.reset ? &idle : &eq.in, eq.zone, &eq.cfg, &out);
    if (run->known) {
      compare(run, "eq_valid", -1, out.word.valid, eq_valid);
      if (out.word.valid && eq_valid) {
        compare(run, "eq_count", -1, out.word.count, eq_count);
        for (int i = 0; i < WRC_TR_LANES; i++) {
          int used = i < out.word.count;
          compare(run, "eq_data", i, used ? out.word.data[i] : 0,
                  wrc_signed((uint32_t)((unsigned long long)eq_data >> (8 * i)), 8));
          compare(run, "eq_dec", i, used ? out.word.dec[i] : 0, (eq_dec >> i) & 1);
        }
        compare(run, "eq_sb", -1, out.word.sb, eq_sb);
        compare(run, "eq_desc", -1, (long long)out.word.desc, eq_desc);
      }
      compare(run, "te_valid", -1, out.te.valid, te_valid);
      if (out.te.valid && te_valid) {
        eq.te_terms += out.te.count;
        compare(run, "te_seq", -1, out.te.seq, te_seq);
        compare(run, "te_error", -1, out.te.error, wrc_signed((uint32_t)te_error, 24));
        compare(run, "te_count", -1, out.te.count, te_count);
      }
      compare(run, "dd_valid", -1, out.dd.valid, dd_valid);
      if (out.dd.valid && dd_valid) {
        compare(run, "dd_seq", -1, out.dd.seq, dd_seq);
        compare(run, "dd_dc_error", -1, out.dd.dc_error, wrc_signed((uint32_t)dd_dc_error, 13));
        compare(run, "dd_agc_error", -1, out.dd.agc_error, wrc_signed((uint32_t)dd_agc_error, 13));
      }
      compare(run, "wb_valid", -1, out.wb.valid, wb_valid);
      if (out.wb.valid && wb_valid) {
        eq.writebacks++;
        compare(run, "wb_seq", -1, out.wb.seq, wb_seq);
        compare(run, "wb_g1", -1, out.wb.set.g1, wrc_signed((uint32_t)wb_g1, 8));
        compare(run, "wb_g2", -1, out.wb.set.g2, wrc_signed((uint32_t)wb_g2, 8));
        for (int j = 0; j < WRC_EQ_TAPS; j++) {
          compare(run, "wb_taps", j, out.wb.set.taps[j], wrc_signed((uint32_t)eq.wb_taps_seen[j], 12));
        }
      }
      compare(run, "evt_saturation", -1, out.saturation, evt_saturation);
      compare(run, "evt_adapt_limit", -1, out.adapt_limit, evt_adapt_limit);
      eq.saturations += out.saturation;
      eq.limits += out.adapt_limit;
    }
    if (eq.reset) {
      wrc_eq_reset(eq.model);
      run->known = 1;
    }
  }
  run->cycle++;
  eq_next_inputs(zone_changed);
  *rst_n = !eq.reset;
  *tr_valid = eq.in.valid;
  *tr_count = eq.in.count;
  *tr_data = (long long)wrc_pack_lanes(eq.in.data, WRC_TR_LANES, 8);
  *tr_erase = (int)wrc_pack_lanes(eq.in.erase, WRC_TR_LANES, 1);
  *tr_track = (int)wrc_pack_lanes(eq.in.track, WRC_TR_LANES, 1);
  *tr_sb = (int)eq.in.sb;
  *adapt_taps = eq.cfg.adapt_taps;
  *adapt_target = eq.cfg.adapt_target;
  *freeze = eq.cfg.freeze;
}

int sp_eq_end(void) {
  int bad = summary(&eq.run,
                    "equalizer: %lld saturation events, %lld adaptation limits, %lld write-backs, %lld mid-run "
                    "resets, %lld two-word sectors, %lld erased inputs, %lld timing-error terms, words of 3, 4, "
                    "5 samples: %lld, %lld, %lld\n",
                    (long long)eq.saturations, (long long)eq.limits, (long long)eq.writebacks, (long long)eq.resets,
                    (long long)eq.short_sectors, (long long)eq.erased_inputs, (long long)eq.te_terms,
                    (long long)eq.counts[3], (long long)eq.counts[4], (long long)eq.counts[5]);
  if (eq.saturations == 0 || eq.limits == 0 || eq.writebacks < 10 || eq.resets == 0 || eq.short_sectors == 0 ||
      eq.te_terms == 0) {
    printf("equalizer: stimulus missed a required case\n");
    bad++;
  }
  wrc_eq_free(eq.model);
  return bad;
}

/* ---- front end ---- */

static struct {
  run_t run;
  unit_rng_t rng;
  wrc_fe_model_t *model;
  wrc_fe_zone_t zone[WRC_ZONES];
  wrc_fe_cfg_t cfg;
  wrc_adc_in_t adc;
  wrc_dd_t dd;
  int reset;
  int reset_left;
  int gate_left;
  int low_left;
  int sectors;
  int tag;
  int zone_now;
  int64_t resets;
  int64_t writebacks;
  int64_t sos_pulses;
  int64_t gaps;
  int64_t code_changes;
  int64_t steps;
  int64_t vga_steps;        /* marked words whose vga codes differ */
  int64_t offset_steps;     /* and whose offset codes alone differ */
  int64_t erased_steps;
  int64_t resets_off_vga;   /* reset cycles that found a vga code other than 64 */
  int64_t resets_off_offset;
  int vga_codes[32];        /* codes by cycle, 64 and 0 before the first cycle after reset */
  int offset_codes[32];
  int last_offset;
} fe;

static void fe_random_zone(wrc_fe_zone_t *z) {
  z->vga_init = below(&fe.rng, 128);
  z->offset_init = between(&fe.rng, -64, 63);
  z->dc_fine = between(&fe.rng, -32768, 32767);
  z->asym = between(&fe.rng, -128, 127);
  z->agc_ref = below(&fe.rng, 65536);
  z->dc_pre_shift = between(&fe.rng, 3, 20);
  z->dc_dd_shift = between(&fe.rng, 3, 20);
  z->agc_pre_shift = between(&fe.rng, 8, 24);
  z->agc_dd_shift = between(&fe.rng, 6, 24);
  if (chance(&fe.rng, 0.3)) {
    wrc_fe_zone_reset_values(z);
  }
}

int sp_fe_begin(int seed) {
  memset(&fe, 0, sizeof(fe));
  fe.run.unit = "frontend";
  fe.rng.state = (uint64_t)seed * 0x100000001b3ULL + 5;
  for (int i = 0; i < 32; i++) {
    fe.vga_codes[i] = 64;
  }
  fe.model = wrc_fe_new();
  for (int z = 0; z < WRC_ZONES; z++) {
    fe_random_zone(&fe.zone[z]);
  }
  wrc_fe_cfg_reset_values(&fe.cfg);
  fe.reset_left = 4;
  fe.low_left = 10;
  return fe.model ? 0 : -1;
}

/* field order: vga_init, offset_init, dc_fine, asym, agc_ref, dc_pre, dc_dd, agc_pre, agc_dd */
int sp_fe_zone_field(int zone, int field) {
  const wrc_fe_zone_t *z = &fe.zone[zone & 3];
  switch (field) {
    case 0: return z->vga_init;
    case 1: return z->offset_init;
    case 2: return z->dc_fine;
    case 3: return z->asym;
    case 4: return z->agc_ref;
    case 5: return z->dc_pre_shift;
    case 6: return z->dc_dd_shift;
    case 7: return z->agc_pre_shift;
    default: return z->agc_dd_shift;
  }
}

static void fe_next_inputs(int *zone_changed) {
  *zone_changed = 0;
  memset(&fe.dd, 0, sizeof(fe.dd));
  if (fe.reset_left > 0) {
    fe.reset = 1;
    fe.reset_left--;
    fe.sectors = 0;
    fe.gate_left = 0;
    fe.low_left = below(&fe.rng, 3);
    fe.adc.read_gate = chance(&fe.rng, 0.5);
    return;
  }
  fe.reset = 0;
  if (chance(&fe.rng, 1.0 / 30000)) {
    fe.reset_left = between(&fe.rng, 1, 4);
    fe.resets++;
  }
  if (chance(&fe.rng, 0.001)) {
    fe_random_zone(&fe.zone[below(&fe.rng, WRC_ZONES)]);
    *zone_changed = 1;
  }
  if (chance(&fe.rng, 0.002)) {
    fe.cfg.pre_words = chance(&fe.rng, 0.5) ? 20 : below(&fe.rng, 256);
  }
  if (chance(&fe.rng, 0.004)) {
    fe.cfg.dc_freeze = !fe.cfg.dc_freeze;
  }
  if (chance(&fe.rng, 0.004)) {
    fe.cfg.agc_freeze = !fe.cfg.agc_freeze;
  }

  /* gate */
  if (fe.gate_left > 0) {
    fe.gate_left--;
    fe.adc.read_gate = fe.gate_left > 0;
    if (!fe.adc.read_gate) {
      fe.low_left = chance(&fe.rng, 0.1) ? between(&fe.rng, 1, 2) : between(&fe.rng, 3, 40);
    }
  } else if (fe.low_left > 0) {
    fe.low_left--;
    fe.adc.read_gate = 0;
  } else {
    fe.adc.read_gate = 1;
    fe.gate_left = between(&fe.rng, 1, 600);
    fe.tag = below(&fe.rng, 256);
    fe.zone_now = below(&fe.rng, WRC_ZONES);
    fe.sectors++;
  }
  /* tag and zone only matter in the rise cycle */
  fe.adc.tag = fe.gate_left > 0 ? fe.tag : below(&fe.rng, 256);
  fe.adc.zone = fe.gate_left > 0 ? fe.zone_now : below(&fe.rng, 4);

  fe.adc.adc_valid = !chance(&fe.rng, 0.01);
  int loud = chance(&fe.rng, 0.2);
  for (int i = 0; i < WRC_LANES; i++) {
    fe.adc.adc[i] = loud ? between(&fe.rng, -32, 31) : between(&fe.rng, -12, 12);
  }

  /* decision-directed records, mostly of the current sector */
  if (chance(&fe.rng, 0.8)) {
    fe.dd.valid = 1;
    fe.dd.seq = chance(&fe.rng, 0.9) ? (fe.sectors + 7) & 7 : below(&fe.rng, 8);
    int loud_error = chance(&fe.rng, 0.05);
    fe.dd.dc_error = loud_error ? between(&fe.rng, -4096, 4095) : between(&fe.rng, -300, 300);
    fe.dd.agc_error = loud_error ? between(&fe.rng, -4096, 4095) : between(&fe.rng, -300, 300);
  }
}

void sp_fe_cycle(int vga_code, int offset_code, int fe_valid, int fe_data, int fe_erase, int fe_sb,
                  int fe_afe_step, int sos_pulse, int sos_zone, int sos_seq, int wb_valid, int wb_seq, int wb_vga,
                  int wb_offset, int wb_dc_fine, int evt_adc_gap, int *rst_n, int *adc_valid, int *adc_data,
                  int *read_gate, int *sector_tag, int *sector_zone, int *dd_valid, int *dd_seq, int *dd_dc_error,
                  int *dd_agc_error, int *dc_freeze, int *agc_freeze, int *pre_words, int *zone_changed) {
  run_t *run = &fe.run;
  if (run->cycle > 0) {
    wrc_fe_out_t out;
    wrc_fe_step(fe.model, &fe.adc, &fe.dd, fe.zone, &fe.cfg, fe.reset, &out);
    if (run->known) {
      compare(run, "afe_vga_code", -1, out.vga_code, vga_code);
      compare(run, "afe_offset_code", -1, out.offset_code, wrc_signed((uint32_t)offset_code, 7));
      fe.code_changes += out.offset_code != fe.last_offset;
      fe.last_offset = out.offset_code;
      compare(run, "fe_valid", -1, out.word.valid, fe_valid);
      if (out.word.valid && fe_valid) {
        for (int i = 0; i < WRC_LANES; i++) {
          compare(run, "fe_data", i, out.word.data[i], wrc_signed((uint32_t)fe_data >> (8 * i), 8));
          compare(run, "fe_erase", i, out.word.erase[i], (fe_erase >> i) & 1);
        }
        compare(run, "fe_sb", -1, out.word.sb, fe_sb);
        compare(run, "fe_afe_step", -1, out.word.afe_step, fe_afe_step);
        /* the word left s1 13 cycles ago and was quantized with the codes of 8 cycles before that */
        int now = (int)((run->cycle - 21) & 31);
        int before = (int)((run->cycle - 22) & 31);
        int vga_step = fe.vga_codes[now] != fe.vga_codes[before];
        fe.steps += out.word.afe_step;
        fe.vga_steps += out.word.afe_step && vga_step;
        fe.offset_steps += out.word.afe_step && !vga_step && fe.offset_codes[now] != fe.offset_codes[before];
        fe.erased_steps += out.word.afe_step && out.word.erase[0];
      }
      compare(run, "sos_pulse", -1, out.sos_pulse, sos_pulse);
      if (out.sos_pulse && sos_pulse) {
        fe.sos_pulses++;
        compare(run, "sos_zone", -1, out.sos_zone, sos_zone);
        compare(run, "sos_seq", -1, out.sos_seq, sos_seq);
      }
      compare(run, "wb_valid", -1, out.wb.valid, wb_valid);
      if (out.wb.valid && wb_valid) {
        fe.writebacks++;
        compare(run, "wb_seq", -1, out.wb.seq, wb_seq);
        compare(run, "wb_vga", -1, out.wb.vga, wb_vga);
        compare(run, "wb_offset", -1, out.wb.offset, wrc_signed((uint32_t)wb_offset, 7));
        compare(run, "wb_dc_fine", -1, out.wb.dc_fine, wrc_signed((uint32_t)wb_dc_fine, 16));
      }
      compare(run, "evt_adc_gap", -1, out.evt_adc_gap, evt_adc_gap);
      fe.gaps += out.evt_adc_gap;
    }
    if (fe.reset) {
      fe.resets_off_vga += run->known && out.vga_code != 64;
      fe.resets_off_offset += run->known && out.offset_code != 0;
      run->known = 1;
    }
    for (int i = 0; i < 32; i++) {
      if (fe.reset || i == (run->cycle & 31)) {
        fe.vga_codes[i] = fe.reset ? 64 : out.vga_code;
        fe.offset_codes[i] = fe.reset ? 0 : out.offset_code;
      }
    }
  }
  run->cycle++;
  fe_next_inputs(zone_changed);
  *rst_n = !fe.reset;
  *adc_valid = fe.adc.adc_valid;
  *adc_data = (int)wrc_pack_lanes(fe.adc.adc, WRC_LANES, 6);
  *read_gate = fe.adc.read_gate;
  *sector_tag = fe.adc.tag;
  *sector_zone = fe.adc.zone;
  *dd_valid = fe.dd.valid;
  *dd_seq = fe.dd.seq;
  *dd_dc_error = fe.dd.dc_error;
  *dd_agc_error = fe.dd.agc_error;
  *dc_freeze = fe.cfg.dc_freeze;
  *agc_freeze = fe.cfg.agc_freeze;
  *pre_words = fe.cfg.pre_words;
}

int sp_fe_end(void) {
  int bad = summary(&fe.run, "frontend: %lld sector starts, %lld write-backs, %lld mid-run resets (%lld and %lld "
                             "reset cycles off vga code 64 and offset code 0), %lld adc gaps in a sector, %lld "
                             "offset code changes, %lld words with fe_afe_step (%lld at a vga code change, %lld at "
                             "an offset code change alone, %lld erased)\n",
                    (long long)fe.sos_pulses, (long long)fe.writebacks, (long long)fe.resets,
                    (long long)fe.resets_off_vga, (long long)fe.resets_off_offset, (long long)fe.gaps,
                    (long long)fe.code_changes, (long long)fe.steps, (long long)fe.vga_steps,
                    (long long)fe.offset_steps, (long long)fe.erased_steps);
  if (fe.sos_pulses < 10 || fe.writebacks < 10 || fe.resets == 0 || fe.gaps == 0 || fe.code_changes < 10 ||
      fe.vga_steps < 10 || fe.offset_steps < 10 || fe.erased_steps == 0 || fe.resets_off_vga == 0 ||
      fe.resets_off_offset == 0) {
    printf("frontend: stimulus missed a required case\n");
    bad++;
  }
  wrc_fe_free(fe.model);
  return bad;
}

/* ---- aligner ---- */

static struct {
  run_t run;
  unit_rng_t rng;
  wrc_al_model_t *model;
  wrc_word_t in;
  int skip;
  int reset;
  int reset_left;
  int groups_left;          /* gate-high groups left in the sector */
  int gap_left;
  int eos_due;
  int seq;
  uint32_t fields;
  double five;
  double three;
  int64_t overflows;
  int64_t resets;
  int64_t short_sectors;
  int64_t sectors;
  int max_backlog;
  int64_t short_gaps;
} al;

int sp_al_begin(int seed) {
  memset(&al, 0, sizeof(al));
  al.run.unit = "aligner";
  al.rng.state = (uint64_t)seed * 0x100000001b3ULL + 9;
  al.model = wrc_al_new();
  al.reset_left = 4;
  al.skip = 64;
  return al.model ? 0 : -1;
}

static void al_next_inputs(void) {
  wrc_word_t *in = &al.in;
  memset(in, 0, sizeof(*in));
  if (al.reset_left > 0) {
    al.reset = 1;
    al.reset_left--;
    al.groups_left = 0;
    al.eos_due = 0;
    al.gap_left = below(&al.rng, 6);
    return;
  }
  al.reset = 0;
  if (chance(&al.rng, 1.0 / 40000)) {
    al.reset_left = between(&al.rng, 1, 4);
    al.resets++;
  }
  if (!chance(&al.rng, 0.97)) {
    return;
  }

  int sos = 0;
  int eos = 0;
  if (al.groups_left > 0) {
    al.groups_left--;
    al.eos_due = al.groups_left == 0;
  } else if (al.eos_due) {
    eos = 1;
    al.eos_due = 0;
    /* a short gate-low gap ends the flush early at the next sos */
    al.gap_left = chance(&al.rng, 0.15) ? below(&al.rng, 3) : between(&al.rng, 3, 40);
    al.short_gaps += al.gap_left < 3;
  } else if (al.gap_left > 0) {
    al.gap_left--;
    /* the skip changes only while the gate is low */
    if (chance(&al.rng, 0.1)) {
      al.skip = chance(&al.rng, 0.5) ? 64 : below(&al.rng, 256);
    }
  } else {
    sos = 1;
    al.sectors++;
    al.seq = (al.seq + 1) & 7;
    al.fields = wrc_sb_sector(al.seq, below(&al.rng, 4), below(&al.rng, 256));
    int kind = below(&al.rng, 10);
    al.groups_left = kind == 0 ? between(&al.rng, 0, 20) : between(&al.rng, 20, 900);
    al.eos_due = al.groups_left == 0;
    al.short_sectors += kind == 0;
    al.five = kind == 1 ? 0.7 : kind <= 4 ? 0.012 : 0.0;
    al.three = kind >= 8 ? 0.012 : 0.0;
    if (kind == 2) {
      al.five = 0.3;
    }
  }
  in->valid = 1;
  in->count = chance(&al.rng, al.five) ? 5 : chance(&al.rng, al.three) ? 3 : 4;
  in->sb = al.fields | (uint32_t)(draw(&al.rng) & 0x1fc) | ((uint32_t)sos << WRC_SB_SOS) |
           ((uint32_t)eos << WRC_SB_EOS);
  /*
   * the descriptor changes on every group, so only the sos group's one may
   * reach al_desc; the equalizer drives only its target bits and decides 0
   * for an erased sample
   */
  in->desc = draw(&al.rng) & 0xffff;
  for (int i = 0; i < in->count; i++) {
    in->data[i] = between(&al.rng, -128, 127);
    in->dec[i] = in->data[i] == WRC_ERASED ? 0 : below(&al.rng, 2);
  }
}

void sp_al_cycle(int al_valid, int al_data, int al_dec, int al_sb, long long al_desc, int evt_overflow, int *rst_n,
                 int *eq_valid, int *eq_count, long long *eq_data, int *eq_dec, int *eq_sb, long long *eq_desc,
                 int *skip) {
  run_t *run = &al.run;
  if (run->cycle > 0) {
    wrc_al_out_t out;
    wrc_word_t idle;
    memset(&idle, 0, sizeof(idle));
    wrc_al_step(al.model, al.reset ? &idle : &al.in, al.skip, &out);
    if (run->known) {
      compare(run, "al_valid", -1, out.word.valid, al_valid);
      if (out.word.valid && al_valid) {
        for (int i = 0; i < WRC_LANES; i++) {
          compare(run, "al_data", i, out.word.data[i], wrc_signed((uint32_t)al_data >> (8 * i), 8));
          compare(run, "al_dec", i, out.word.dec[i], (al_dec >> i) & 1);
        }
        compare(run, "al_sb", -1, out.word.sb, al_sb);
        compare(run, "al_desc", -1, (long long)out.word.desc, al_desc);
      }
      compare(run, "evt_overflow", -1, out.evt_overflow, evt_overflow);
      al.overflows += out.evt_overflow;
    }
    int backlog = wrc_al_backlog(al.model);
    if (backlog > al.max_backlog) {
      al.max_backlog = backlog;
    }
    if (al.reset) {
      wrc_al_reset(al.model);
      run->known = 1;
    }
  }
  run->cycle++;
  al_next_inputs();
  *rst_n = !al.reset;
  *eq_valid = al.in.valid;
  *eq_count = al.in.count;
  *eq_data = (long long)wrc_pack_lanes(al.in.data, WRC_TR_LANES, 8);
  *eq_dec = (int)wrc_pack_lanes(al.in.dec, WRC_TR_LANES, 1);
  *eq_sb = (int)al.in.sb;
  *eq_desc = (long long)al.in.desc;
  *skip = al.skip;
}

int sp_al_end(void) {
  int bad = summary(&al.run, "aligner: %lld sectors (%lld short), %lld short gaps, %lld overflow events, "
                             "%lld mid-run resets, peak backlog %d entries\n",
                    (long long)al.sectors, (long long)al.short_sectors, (long long)al.short_gaps,
                    (long long)al.overflows, (long long)al.resets, al.max_backlog);
  if (al.overflows == 0 || al.resets == 0 || al.short_sectors == 0 || al.short_gaps == 0 || al.sectors < 50) {
    printf("aligner: stimulus missed a required case\n");
    bad++;
  }
  wrc_al_free(al.model);
  return bad;
}

/* ---- framer ---- */

static struct {
  run_t run;
  unit_rng_t rng;
  wrc_fr_model_t *model;
  wrc_fr_cfg_t cfg;
  wrc_word_t in;
  int reset;
  int reset_left;
  int idle_left;
  int seq;
  uint32_t fields;
  uint64_t desc;
  int words;                /* words of the current sector */
  int word;
  uint8_t *dec;
  int alloc;
  int64_t results[4];
  int64_t alternates;
  int64_t resets;
} fr;

int sp_fr_begin(int seed) {
  memset(&fr, 0, sizeof(fr));
  fr.run.unit = "framer";
  fr.rng.state = (uint64_t)seed * 0x100000001b3ULL + 13;
  fr.model = wrc_fr_new();
  wrc_fr_cfg_reset_values(&fr.cfg);
  fr.reset_left = 4;
  return fr.model ? 0 : -1;
}

static void fr_place_mark(uint32_t mark, int end, int errors) {
  uint32_t flips = 0;
  while (errors > 0) {
    uint32_t bit = 1u << below(&fr.rng, 32);
    if (!(flips & bit)) {
      flips |= bit;
      errors--;
    }
  }
  mark ^= flips;
  for (int j = 0; j < WRC_MARK_W; j++) {
    if (end - j >= 0 && end - j < 4 * fr.words) {
      fr.dec[end - j] = (mark >> j) & 1;
    }
  }
}

static void fr_plan_sector(void) {
  /* settings are sampled with the sos word, so they may change at any sector start */
  if (chance(&fr.rng, 0.5)) {
    int kind = below(&fr.rng, 10);
    fr.cfg.codeword_length = kind == 0 ? below(&fr.rng, 512) : kind == 1 ? 36864 + below(&fr.rng, 28672)
                                                                           : between(&fr.rng, 512, 2500);
    if (kind == 1 && chance(&fr.rng, 0.7)) {
      fr.cfg.codeword_length = between(&fr.rng, 512, 2500);
    }
    fr.cfg.search_window = chance(&fr.rng, 0.2) ? below(&fr.rng, 40) : between(&fr.rng, 100, 600);
    fr.cfg.primary_threshold = chance(&fr.rng, 0.05) ? between(&fr.rng, 32, 63) : below(&fr.rng, 7);
    fr.cfg.alternate_threshold = chance(&fr.rng, 0.05) ? between(&fr.rng, 32, 63) : below(&fr.rng, 7);
    if (chance(&fr.rng, 0.3)) {
      fr.cfg.primary_mark = (uint32_t)draw(&fr.rng);
      fr.cfg.alternate_mark = (uint32_t)draw(&fr.rng);
    }
  }
  int length = wrc_fr_codeword_length(fr.cfg.codeword_length);
  int window = fr.cfg.search_window < 32 ? 32 : fr.cfg.search_window;

  int end = between(&fr.rng, 31, window + 8);
  int c0_guess = end + 33;
  int positions;
  int kind = below(&fr.rng, 10);
  if (kind <= 5) {
    positions = c0_guess + length + 64 + below(&fr.rng, 60);
  } else if (kind == 6) {
    positions = c0_guess + between(&fr.rng, 0, length + 63);
  } else if (kind == 7) {
    positions = between(&fr.rng, 1, c0_guess + 2);
  } else {
    positions = between(&fr.rng, window - 8, window + 8);
  }
  if (positions < 4) {
    positions = 4;
  }
  fr.words = (positions + 3) / 4;
  if (4 * fr.words > fr.alloc) {
    fr.alloc = 4 * fr.words + 64;
    fr.dec = realloc(fr.dec, (size_t)fr.alloc);
  }
  for (int p = 0; p < 4 * fr.words; p++) {
    fr.dec[p] = (uint8_t)below(&fr.rng, 2);
  }

  /* marks with errors near the thresholds */
  int mode = below(&fr.rng, 6);
  int pt = fr.cfg.primary_threshold > 8 ? 3 : fr.cfg.primary_threshold;
  int at = fr.cfg.alternate_threshold > 8 ? 3 : fr.cfg.alternate_threshold;
  if (mode != 5) {
    fr_place_mark(fr.cfg.primary_mark, end, mode == 1 || mode == 2 ? pt + 1 + below(&fr.rng, 3) : below(&fr.rng, pt + 1));
    fr_place_mark(fr.cfg.alternate_mark, end + 32, mode == 2 ? at + 1 + below(&fr.rng, 3) : between(&fr.rng, 0, at));
  }
  if (mode == 3) {
    fr_place_mark(fr.cfg.alternate_mark, end - between(&fr.rng, 1, 20), at);
  }
  if (mode == 4) {
    fr_place_mark(fr.cfg.primary_mark, end, pt);
  }
  fr.word = 0;
  fr.seq = (fr.seq + 1) & 7;
  fr.fields = wrc_sb_sector(fr.seq, below(&fr.rng, 4), below(&fr.rng, 256));
  fr.desc = draw(&fr.rng) & ((1ULL << WRC_DESC_W) - 1);
}

static void fr_next_inputs(void) {
  wrc_word_t *in = &fr.in;
  memset(in, 0, sizeof(*in));
  if (fr.reset_left > 0) {
    fr.reset = 1;
    fr.reset_left--;
    fr.words = 0;
    fr.word = 0;
    fr.idle_left = 60;
    return;
  }
  fr.reset = 0;
  if (chance(&fr.rng, 1.0 / 50000)) {
    fr.reset_left = between(&fr.rng, 1, 4);
    fr.resets++;
  }
  if (fr.word >= fr.words) {
    if (fr.idle_left > 0) {
      fr.idle_left--;
      /* words between sectors carry no sos and are ignored */
      if (chance(&fr.rng, 0.1)) {
        in->valid = 1;
        in->sb = fr.fields;
        for (int i = 0; i < WRC_LANES; i++) {
          in->data[i] = between(&fr.rng, -128, 127);
          in->dec[i] = below(&fr.rng, 2);
        }
      }
      return;
    }
    fr_plan_sector();
  } else if (chance(&fr.rng, 0.15)) {
    return;
  }
  in->valid = 1;
  int sos = fr.word == 0;
  int eos = fr.word == fr.words - 1;
  in->sb = fr.fields | (uint32_t)(draw(&fr.rng) & 0x1fc) | ((uint32_t)sos << WRC_SB_SOS) |
           ((uint32_t)eos << WRC_SB_EOS);
  in->desc = sos ? fr.desc : draw(&fr.rng) & ((1ULL << WRC_DESC_W) - 1);
  for (int i = 0; i < WRC_LANES; i++) {
    in->data[i] = between(&fr.rng, -128, 127);
    in->dec[i] = fr.dec[4 * fr.word + i];
  }
  fr.word++;
  if (eos) {
    /* long enough for the output and results to drain before settings change */
    fr.idle_left = chance(&fr.rng, 0.5) ? between(&fr.rng, 3, 40) : below(&fr.rng, 3);
  }
}

void sp_fr_cfg(int *primary_mark, int *alternate_mark, int *primary_threshold, int *alternate_threshold,
                int *search_window, int *codeword_length) {
  *primary_mark = (int)fr.cfg.primary_mark;
  *alternate_mark = (int)fr.cfg.alternate_mark;
  *primary_threshold = fr.cfg.primary_threshold;
  *alternate_threshold = fr.cfg.alternate_threshold;
  *search_window = fr.cfg.search_window;
  *codeword_length = fr.cfg.codeword_length;
}

void sp_fr_cycle(int fr_valid, int fr_data, int fr_sb, long long fr_desc, int res_valid, int res_seq,
                  int res_code, int evt_sync_miss, int evt_abort, int evt_abort_early, int evt_alternate,
                  int *rst_n, int *eq_valid, int *eq_data, int *eq_dec, int *eq_sb, long long *eq_desc) {
  run_t *run = &fr.run;
  if (run->cycle > 0) {
    wrc_fr_out_t out;
    wrc_word_t idle;
    memset(&idle, 0, sizeof(idle));
    wrc_fr_step(fr.model, fr.reset ? &idle : &fr.in, &fr.cfg, &out);
    if (run->known) {
      compare(run, "fr_valid", -1, out.word.valid, fr_valid);
      if (out.word.valid && fr_valid) {
        for (int i = 0; i < WRC_LANES; i++) {
          compare(run, "fr_data", i, out.word.data[i], wrc_signed((uint32_t)fr_data >> (8 * i), 8));
        }
        compare(run, "fr_sb", -1, out.word.sb, fr_sb);
        compare(run, "fr_desc", -1, (long long)out.word.desc, fr_desc);
      }
      compare(run, "res_valid", -1, out.res_valid, res_valid);
      if (out.res_valid && res_valid) {
        compare(run, "res_seq", -1, out.res_seq, res_seq);
        compare(run, "res_code", -1, out.res_code, res_code);
        fr.results[out.res_code & 3]++;
      }
      compare(run, "evt_sync_miss", -1, out.evt_sync_miss, evt_sync_miss);
      compare(run, "evt_abort", -1, out.evt_abort, evt_abort);
      compare(run, "evt_abort_early", -1, out.evt_abort_early, evt_abort_early);

      compare(run, "evt_alternate", -1, out.evt_alternate, evt_alternate);
      fr.alternates += out.evt_alternate;
    }
    if (fr.reset) {
      wrc_fr_reset(fr.model);
      run->known = 1;
    }
  }
  run->cycle++;
  fr_next_inputs();
  *rst_n = !fr.reset;
  *eq_valid = fr.in.valid;
  *eq_data = (int)wrc_pack_lanes(fr.in.data, WRC_LANES, 8);
  *eq_dec = (int)wrc_pack_lanes(fr.in.dec, WRC_LANES, 1);
  *eq_sb = (int)fr.in.sb;
  *eq_desc = (long long)fr.in.desc;
}

int sp_fr_end(void) {
  int bad = summary(&fr.run, "framer: results hit %lld, miss %lld, abort %lld, early abort %lld, "
                             "alternate hits %lld, mid-run resets %lld\n",
                    (long long)fr.results[0], (long long)fr.results[1], (long long)fr.results[2],
                    (long long)fr.results[3], (long long)fr.alternates, (long long)fr.resets);
  for (int code = 0; code < 4; code++) {
    if (fr.results[code] == 0) {
      printf("framer: stimulus produced no result of code %d\n", code);
      bad++;
    }
  }
  if (fr.alternates == 0 || fr.resets == 0) {
    printf("framer: stimulus missed a required case\n");
    bad++;
  }
  wrc_fr_free(fr.model);
  free(fr.dec);
  return bad;
}

/* ---- timing recovery ---- */

/* a quiet window has N below the limit, so a marked one is split */
enum { TR_GATE_FIT, TR_GATE_BLOCK0, TR_GATE_BLOCK1, TR_GATE_BLOCK11, TR_GATE_BLOCK12, TR_GATE_BLOCK21,
       TR_GATE_SEVERAL, TR_GATE_LEARNED, TR_GATE_ERASED, TR_GATE_CASES };

static const char *const tr_gate_names[TR_GATE_CASES] = {
    "first-read fits",          "fits with block 0 marked alone", "fits with m_s 1", "fits with m_s 11",
    "fits with m_s 12",         "fits with m_s 21", "fits with more marks", "learned loads",
    "first reads without their fit"};

/* a directed window at the quiet limit, whose one marked block is m_s */
#define TR_GATE_WINDOWS 3

typedef struct {
  int noise;                /* N of its block values */
  int step;                 /* m_s */
  int i[WRC_TR_WINDOW];
  int q[WRC_TR_WINDOW];
  int64_t fit_split;        /* Ifit0 split at m_s and taken whole */
  int64_t fit_whole;
  int64_t compared[2];      /* first-read fits compared, by zps_skip */
  int64_t matched;          /* of them with the design's st_fit_freq equal to the model's */
  int split;                /* m of the model's loads */
} tr_gate_window_t;

static struct {
  run_t run;
  unit_rng_t rng;
  wrc_tr_model_t *model;
  wrc_channel_t *channel;
  wrc_tr_zone_t zone[WRC_ZONES];
  wrc_tr_cfg_t cfg;
  wrc_word_t fe;
  wrc_te_t te;
  int erasing;
  int reset;
  int reset_left;
  int gate_previous;
  unit_rng_t cut_rng;       /* own generator, so the cuts leave the other draws of a seed unchanged */
  int spacing_cuts;         /* cut at a word of the window and pause the adc in the gap */
  int cut_high;             /* cycles of gate left before a cut sector's gate falls */
  int cut_target;           /* or the index of its eos word, from its sos word */
  int cut_low;              /* cycles of the least gap left after the cut */
  int cut_open;             /* the open sector is cut */
  int cut_skip;             /* zps_skip of the last sos and the words since it */
  int cut_words;
  int gap_words;            /* words left in a least gap with the adc paused, -1 with the adc running */
  int window_whole;         /* the last sector has no eos before its last window word */
  int window_first;         /* and was a first read by the settings of its sos word */
  unit_rng_t mark_rng;      /* own generator for fe_afe_step, the window erasures and the noise of a sector */
  int marks;                /* short sectors with dense markers, erased window words and zps_skip up to 2 */
  uint32_t mark_plan;       /* blocks -2 to 23 of the window to mark, block b in bit b + 2 */
  int window_marked;        /* a block from 1 to 21 of the open window was marked */
  int erase_block;          /* window block to erase, or -1 */
  int erase_lanes;
  double noise_share;       /* part of the channel noise in the words of the open sector */
  int seq;
  uint32_t fields;
  int random_eq;
  int last_sector;
  int sectors_added;
  int64_t resets;
  int64_t cuts;
  int64_t cuts_after_load;  /* cut with the eos word from the load word to before the last window word */
  int64_t spacing[4][2];    /* whole windows followed by the next window after 0 to 3 words, learned and first read */
  int64_t writebacks;
  int64_t fives;
  int64_t threes;
  int64_t freq_sat;
  int64_t phase_sat;
  int64_t fits;
  int64_t fit_clamps;
  int64_t wb_clamps;
  int64_t tracking_lanes;
  int64_t marked_words;
  int64_t fit_splits[WRC_TR_WINDOW];  /* fits by m */
  int64_t fit_skips[4];     /* split fits by zps_skip */
  int64_t gate[TR_GATE_CASES][2];     /* marked windows by case, quiet and noisy */
  int64_t near[2];          /* marked first-read fits with N within a quarter of the limit, below and above */
  int64_t cut_marked;       /* sectors closed before their last window word after a marked block */
  int at_limit;             /* every sector carries one of the directed windows in turn */
  tr_gate_window_t gate_window[TR_GATE_WINDOWS];
  int gate_next;
  int gate_open;            /* directed window of the open sector, or -1 */
  int64_t gate_wrong;       /* loads of a directed sector that were not its intended first-read fit */
  wrc_tr_out_t last_load;   /* the model's latest load, reported with the first mismatch */
  int64_t last_load_cycle;
  int tr_index_seen[WRC_TR_LANES];
  int tr_mu_seen[WRC_TR_LANES];
} tr;

static void tr_random_zone(wrc_tr_zone_t *z) {
  wrc_tr_zone_reset_values(z);
  z->freq_learned = below(&tr.rng, 2);
  if (chance(&tr.rng, 0.3)) {
    return;
  }
  z->freq_init = between(&tr.rng, -4000, 4000);
  z->freq_prog = chance(&tr.rng, 0.5) ? z->freq_init : between(&tr.rng, -4000, 4000);
  z->g1 = between(&tr.rng, -128, 127);
  z->g2 = between(&tr.rng, -128, 127);
  z->acq_kp1 = below(&tr.rng, 10);
  z->acq_kp2 = below(&tr.rng, 10);
  z->acq_ki1 = chance(&tr.rng, 0.5) ? 0 : between(&tr.rng, 6, 20);
  z->acq_ki2 = chance(&tr.rng, 0.5) ? 0 : between(&tr.rng, 6, 20);
  z->trk_kp1 = (below(&tr.rng, 16) << 5) | between(&tr.rng, 10, 20);
  z->trk_kp2 = (below(&tr.rng, 16) << 5) | between(&tr.rng, 10, 20);
  z->trk_ki1 = (below(&tr.rng, 16) << 5) | between(&tr.rng, 15, 28);
  z->trk_ki2 = (below(&tr.rng, 16) << 5) | between(&tr.rng, 15, 28);
}

static void tr_add_sectors(int count) {
  for (int i = 0; i < count; i++) {
    wrc_sector_cfg_t sec;
    wrc_sector_defaults(&sec);
    sec.cw_len = tr.at_limit ? between(&tr.rng, 200, 800) : between(&tr.rng, 1, tr.marks ? 160 : 3000);
    sec.gap_bits = between(&tr.rng, 64, tr.marks ? 160 : 400);
    sec.tag = below(&tr.rng, 256);
    sec.zone = below(&tr.rng, 4);
    if (!tr.at_limit && chance(&tr.rng, 0.1)) {
      sec.drop_bit = between(&tr.rng, -150, sec.cw_len);
    }
    wrc_channel_add_sector(tr.channel, &sec);
    tr.sectors_added++;
  }
}

/*
 * the gate's own reference from the timing chapter (Arctangent, Window and
 * block values), independent of the model. every CORDIC angle is even, because
 * the six odd entries of A always enter with a sign, so N is even and the
 * values next to the limit are 16,382, 16,384 and 16,386
 */
static int gate_angle(int i_value, int q_value) {
  static const int table[10] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20};
  int x = q_value >= 0 ? 32 * q_value : -32 * q_value;
  int y = q_value >= 0 ? -32 * i_value : 32 * i_value;
  int z = q_value >= 0 ? 16384 : -16384;
  for (int k = 0; k < 10; k++) {
    int x_old = x;
    if (y >= 0) {
      x += y >> k;
      y -= x_old >> k;
      z += table[k];
    } else {
      x -= y >> k;
      y += x_old >> k;
      z -= table[k];
    }
  }
  return z & 0xffff;
}

static int gate_delta(int later, int earlier) { return (int)(int16_t)(uint16_t)(later - earlier); }

static int gate_noise(const int angle[WRC_TR_WINDOW], int step) {
  int noise = 0;
  for (int k = 2; k < WRC_TR_WINDOW; k++) {
    if (k == step || k - 1 == step) {
      continue;
    }
    noise += abs(gate_delta(angle[k], angle[k - 1]) - gate_delta(angle[k - 1], angle[k - 2]));
  }
  return noise;
}

static void gate_point(double turns, double radius, int *i_value, int *q_value) {
  *i_value = (int)lround(radius * cos(2.0 * M_PI * turns));
  *q_value = (int)lround(radius * sin(2.0 * M_PI * turns));
}

/*
 * blocks on a line of `slope` turns a word, block 5 pushed off it by about
 * N / 4, and blocks 0 and 21, which enter N once each, moved until N is
 * exactly the target. the split and the whole window must give different
 * st_fit_freq, so that the design's choice shows
 */
static int tr_gate_search(tr_gate_window_t *w, double phase, double slope) {
  const double radius = 96.0;
  const int pushed = 5;
  const int last = WRC_TR_WINDOW - 1;
  const int reach = 6;
  int angle[WRC_TR_WINDOW];
  for (int b = 0; b < WRC_TR_WINDOW; b++) {
    gate_point(phase + slope * b, radius, &w->i[b], &w->q[b]);
    angle[b] = gate_angle(w->i[b], w->q[b]);
  }
  int first_i = w->i[0];
  int first_q = w->q[0];
  int last_i = w->i[last];
  int last_q = w->q[last];
  for (int push = 0; push < 100; push++) {
    double off = (double)w->noise / 4.0 / 65536.0 + (push % 2 ? -1.0 : 1.0) * (push / 2) * 0.0005;
    gate_point(phase + slope * pushed + off, radius, &w->i[pushed], &w->q[pushed]);
    angle[pushed] = gate_angle(w->i[pushed], w->q[pushed]);
    for (int first = 0; first < (2 * reach + 1) * (2 * reach + 1); first++) {
      w->i[0] = first_i + first % (2 * reach + 1) - reach;
      w->q[0] = first_q + first / (2 * reach + 1) - reach;
      angle[0] = gate_angle(w->i[0], w->q[0]);
      for (int end = 0; end < (2 * reach + 1) * (2 * reach + 1); end++) {
        w->i[last] = last_i + end % (2 * reach + 1) - reach;
        w->q[last] = last_q + end / (2 * reach + 1) - reach;
        angle[last] = gate_angle(w->i[last], w->q[last]);
        if (gate_noise(angle, w->step) != w->noise) {
          continue;
        }
        w->fit_split = wrc_tr_fit_raw(angle, w->step);
        w->fit_whole = wrc_tr_fit_raw(angle, 0);
        if (llabs(w->fit_split) < 4000000 && llabs(w->fit_whole) < 4000000 &&
            w->fit_split >> 8 != w->fit_whole >> 8) {
          return 0;
        }
      }
    }
  }
  return -1;
}

static int tr_gate_begin(void) {
  const int noise[TR_GATE_WINDOWS] = {WRC_TR_QUIET_LIMIT - 2, WRC_TR_QUIET_LIMIT, WRC_TR_QUIET_LIMIT + 2};
  const int step[TR_GATE_WINDOWS] = {12, 11, 13};
  const double slope[TR_GATE_WINDOWS] = {0.0015, -0.001, 0.0005};
  tr.gate_open = -1;
  for (int k = 0; k < TR_GATE_WINDOWS; k++) {
    tr_gate_window_t *w = &tr.gate_window[k];
    w->noise = noise[k];
    w->step = step[k];
    w->split = -1;
    /* the CORDIC has few distinct angles, so some lines reach only N near the target */
    int tries = 0;
    while (tr_gate_search(w, 0.13 + 0.29 * k + 0.0137 * tries, slope[k]) != 0) {
      if (++tries == 40) {
        printf("TIMING GATE: no window found with N %d and m_s %d\n", w->noise, w->step);
        return -1;
      }
    }
  }
  return 0;
}

/* every sector a first read that uses its fit, with the clamp wide open */
static void tr_gate_settings(void) {
  for (int z = 0; z < WRC_ZONES; z++) {
    tr.zone[z].freq_learned = 0;
  }
  tr.cfg.fit_en = 1;
  tr.cfg.freq_clamp = 65535;
}

static void tr_gate_load(const wrc_tr_out_t *out, int fit_valid, int fit_freq) {
  tr_gate_window_t *w = tr.gate_open >= 0 ? &tr.gate_window[tr.gate_open] : NULL;
  int split = w && w->noise < WRC_TR_QUIET_LIMIT ? w->step : 0;
  if (!w || !out->load_fit || out->load_noise != w->noise || out->load_step != w->step || out->load_marks != 1 ||
      out->load_split != split) {
    if (++tr.gate_wrong > REPORT_LIMIT) {
      return;
    }
    printf("TIMING GATE: cycle %lld: load of %s, intended N %d and m %d, model N %d, m_s %d, m %d, %d marked "
           "blocks, fit used %d\n",
           (long long)tr.run.cycle, w ? "a directed window" : "no directed window", w ? w->noise : -1, split,
           out->load_noise, out->load_step, out->load_split, out->load_marks, out->load_fit);
    return;
  }
  int seen = fit_valid ? wrc_signed((uint32_t)fit_freq, 16) : -1000000;
  int skip = out->load_skip & 1;
  if (w->compared[skip] == 0) {
    printf("timing gate: cycle %lld: N %d, m_s %d, zps_skip %d: model m %d and st_fit_freq %d, design %d (split "
           "%lld, whole %lld)\n",
           (long long)tr.run.cycle, w->noise, w->step, out->load_skip, out->load_split, out->fit_freq, seen,
           (long long)(w->fit_split >> 8), (long long)(w->fit_whole >> 8));
  }
  w->compared[skip]++;
  w->matched += fit_valid && seen == out->fit_freq;
  w->split = out->load_split;
}

static int tr_gate_report(void) {
  int bad = tr.gate_wrong > 0;
  for (int k = 0; k < TR_GATE_WINDOWS; k++) {
    const tr_gate_window_t *w = &tr.gate_window[k];
    printf("timing gate: N %d, m_s %d: %lld and %lld first-read fits compared at zps_skip 0 and 1, model m %d, "
           "design's st_fit_freq equal to the model's in %lld\n",
           w->noise, w->step, (long long)w->compared[0], (long long)w->compared[1], w->split,
           (long long)w->matched);
    if (w->compared[0] == 0 || w->compared[1] == 0) {
      printf("TIMING GATE: the window with N %d was not compared at both zps_skip values\n", w->noise);
      bad++;
    }
  }
  if (tr.gate_wrong) {
    printf("TIMING GATE: %lld loads of directed sectors were not their intended first-read fit\n",
           (long long)tr.gate_wrong);
  }
  return bad;
}

int sp_tr_begin(int seed, int spacing_cuts, int marks, int gate) {
  memset(&tr, 0, sizeof(tr));
  tr.spacing_cuts = spacing_cuts;
  tr.marks = marks;
  tr.at_limit = gate;
  tr.gap_words = -1;
  tr.erase_block = -1;
  tr.noise_share = 1.0;
  tr.run.unit = "timing";
  tr.rng.state = (uint64_t)seed * 0x100000001b3ULL + 17;
  tr.cut_rng.state = (uint64_t)seed * 0x100000001b3ULL + 29;
  tr.mark_rng.state = (uint64_t)seed * 0x100000001b3ULL + 41;
  tr.model = wrc_tr_new();
  wrc_channel_cfg_t cfg;
  wrc_channel_defaults(&cfg);
  cfg.seed = (uint64_t)seed;
  cfg.phase = (double)below(&tr.rng, 1000) / 1000.0;
  cfg.offset = (double)between(&tr.rng, -40, 40) / 10000.0;
  cfg.use_snr = 1;
  cfg.snr_db = 20.0;
  tr.channel = wrc_channel_new(&cfg);
  for (int z = 0; z < WRC_ZONES; z++) {
    tr_random_zone(&tr.zone[z]);
  }
  wrc_tr_cfg_reset_values(&tr.cfg);
  if (tr.at_limit) {
    tr_gate_settings();
    if (tr_gate_begin() != 0) {
      return -1;
    }
  }
  tr_add_sectors(4);
  tr.reset_left = 4;
  return tr.model && tr.channel ? 0 : -1;
}

/*
 * field order: freq_init, acq_kp1, acq_kp2, acq_ki1, acq_ki2, trk_kp1, trk_kp2, trk_ki1, trk_ki2,
 * freq_learned, freq_prog, g1, g2
 */
int sp_tr_zone_field(int zone, int field) {
  const wrc_tr_zone_t *z = &tr.zone[zone & 3];
  const int values[13] = {z->freq_init, z->acq_kp1,      z->acq_kp2,   z->acq_ki1, z->acq_ki2,
                          z->trk_kp1,   z->trk_kp2,      z->trk_ki1,   z->trk_ki2, z->freq_learned,
                          z->freq_prog, z->g1,           z->g2};
  return values[field < 0 || field > 12 ? 0 : field];
}

void sp_tr_cfg(int *zps_skip, int *fit_en, int *acq_bits, int *acq_gear, int *acq_comp, int *trk_en,
               int *trk_gear, int *freq_clamp) {
  *freq_clamp = tr.cfg.freq_clamp;
  *zps_skip = tr.cfg.zps_skip;
  *fit_en = tr.cfg.fit_en;
  *acq_bits = tr.cfg.acq_bits;
  *acq_gear = tr.cfg.acq_gear;
  *acq_comp = tr.cfg.acq_comp;
  *trk_en = tr.cfg.trk_en;
  *trk_gear = tr.cfg.trk_gear;
}

void sp_tr_lane(int lane, int index, int mu) {
  tr.tr_index_seen[lane % WRC_TR_LANES] = index;
  tr.tr_mu_seen[lane % WRC_TR_LANES] = mu;
}

static void tr_next_inputs(int *zone_changed) {
  *zone_changed = 0;
  memset(&tr.fe, 0, sizeof(tr.fe));
  memset(&tr.te, 0, sizeof(tr.te));

  wrc_channel_cycle_t cy;
  wrc_channel_step(tr.channel, &cy);
  if (cy.sector >= 0) {
    tr.last_sector = cy.sector;
  }
  if (wrc_channel_sector_count(tr.channel) - tr.last_sector < 3) {
    tr_add_sectors(2);
  }

  if (tr.reset_left > 0) {
    tr.reset = 1;
    tr.reset_left--;
    tr.gate_previous = 0;
    tr.cut_high = 0;
    tr.cut_low = 0;
    tr.window_whole = 0;
    tr.seq = 0;
    tr.fields = 0;
    return;
  }
  tr.reset = 0;
  if (chance(&tr.rng, 1.0 / 40000)) {
    tr.reset_left = between(&tr.rng, 1, 4);
    tr.resets++;
  }

  /* globals are latched at each sector's commit, so they may change at any time */
  if (!cy.gate && chance(&tr.rng, 0.002)) {
    tr_random_zone(&tr.zone[below(&tr.rng, WRC_ZONES)]);
    *zone_changed = 1;
  }
  if (chance(&tr.rng, 0.001)) {
    wrc_tr_cfg_reset_values(&tr.cfg);
    if (chance(&tr.rng, 0.6)) {
      tr.cfg.zps_skip = below(&tr.rng, 4);
      tr.cfg.fit_en = below(&tr.rng, 2);
      tr.cfg.acq_bits = between(&tr.rng, 16, 255);
      tr.cfg.acq_gear = below(&tr.rng, 32);
      tr.cfg.acq_comp = below(&tr.rng, 8);
      tr.cfg.trk_en = !chance(&tr.rng, 0.2);
      tr.cfg.trk_gear = below(&tr.rng, 4096);
      tr.cfg.freq_clamp = chance(&tr.rng, 0.5) ? below(&tr.rng, 4000) : below(&tr.rng, 65536);
    }
  }
  if (chance(&tr.rng, 0.0005)) {
    wrc_channel_set_offset(tr.channel, (double)between(&tr.rng, -40, 40) / 10000.0);
  }
  if (tr.at_limit) {
    tr_gate_settings();
  }

  /*
   * some sectors are cut 12 to 24 cycles after the gate rises and the gate rises again after the
   * least gap of 16 cycles, in the middle of the channel's sector, so the next sos can arrive while
   * the cut sector's estimator results are still in flight. with spacing cuts the eos word falls
   * from nine words before to three words after the last estimator window word, most often on it,
   * the adc mostly pauses in the gap, so that 0 to 3 words come between the eos word and the next
   * sos word, and the next window mostly starts at its sos word
   */
  int gate = cy.gate;
  if (tr.cut_high > 0) {
    tr.cut_high--;
    if (tr.cut_high == 0) {
      tr.cut_low = 16;
    }
  }
  if (tr.spacing_cuts && tr.cut_open && tr.gate_previous && tr.cut_low == 0 && tr.cut_words == tr.cut_target) {
    tr.cut_low = 16;
    tr.gap_words = chance(&tr.cut_rng, 0.7) ? (chance(&tr.cut_rng, 0.6) ? 0 : between(&tr.cut_rng, 1, 3)) : -1;
    tr.cfg.zps_skip = chance(&tr.cut_rng, 0.8) ? 0 : 1;
  }
  int paused = 0;
  if (tr.cut_low > 0) {
    gate = 0;
    paused = tr.spacing_cuts && tr.cut_low < 16 && tr.gap_words >= 0;
    tr.cut_low--;
  }
  if (gate && !tr.gate_previous) {
    if (tr.marks) {
      tr.cfg.zps_skip = below(&tr.mark_rng, 3);
    }
    if (tr.at_limit) {
      tr.gate_open = tr.gate_next % TR_GATE_WINDOWS;
      tr.cfg.zps_skip = (tr.gate_next / TR_GATE_WINDOWS) & 1;
      tr.gate_next++;
    }

    /* words between the last window word of the previous sector and the first of this one */
    int spacing = tr.cut_words + (tr.cfg.zps_skip & 3) - tr.cut_skip - WRC_TR_WINDOW;
    if (tr.window_whole && spacing >= 0 && spacing < 4) {
      tr.spacing[spacing][tr.window_first]++;
    }
    tr.window_whole = 1;
    tr.window_first = tr.cfg.fit_en && !tr.zone[cy.zone & 3].freq_learned;
    tr.cut_open = chance(&tr.cut_rng, tr.spacing_cuts ? 0.2 : 0.15);
    tr.cut_skip = tr.cfg.zps_skip & 3;
    tr.cut_words = 0;

    /*
     * the noiseless read-back gives quiet windows, a part of the noise gives windows on both sides of
     * the quiet limit, and the channel at 20 dB is almost never quiet
     */
    double kind = uniform(&tr.mark_rng);
    tr.noise_share = kind < 0.4 ? 0.0 : kind < 0.75 ? 0.05 + 0.3 * uniform(&tr.mark_rng) : 1.0;

    /* fe_afe_step on a few window blocks, half of them at the ends, the centre or the commit's block */
    tr.mark_plan = 0;
    tr.window_marked = 0;
    if (chance(&tr.mark_rng, tr.marks ? 0.85 : 0.3)) {
      const int chosen[6] = {0, 1, 11, 12, 21, 12 - tr.cut_skip};
      for (int n = 1 + below(&tr.mark_rng, 3); n > 0; n--) {
        int block = chance(&tr.mark_rng, 0.5) ? chosen[below(&tr.mark_rng, 6)] : between(&tr.mark_rng, -2, 23);
        tr.mark_plan |= 1u << (block + 2);
      }
    }
    tr.erase_block = tr.marks && chance(&tr.mark_rng, 0.15) ? below(&tr.mark_rng, WRC_TR_WINDOW) : -1;
    tr.erase_lanes = between(&tr.mark_rng, 1, 15);
    if (tr.at_limit) {
      tr.cut_open = 0;
    }
    if (tr.cut_open && tr.spacing_cuts) {
      int last = tr.cut_skip + WRC_TR_WINDOW - 1;
      tr.cut_target = chance(&tr.cut_rng, 0.5) ? last : last + between(&tr.cut_rng, -9, 3);
      tr.cuts++;
    } else if (tr.cut_open) {
      tr.cut_high = between(&tr.cut_rng, 12, 24);
      tr.cuts++;
    }
  }

  /* front-end words with the front end's marking */
  int sos = gate && !tr.gate_previous;
  int eos = !gate && tr.gate_previous;
  tr.gate_previous = gate;
  if (sos) {
    tr.fields = wrc_sb_sector(tr.seq, cy.zone, cy.tag);
    tr.seq = (tr.seq + 1) & 7;
    tr.random_eq = chance(&tr.rng, 0.5);
    tr.erasing = !tr.at_limit && chance(&tr.rng, 0.3);
  }
  int adc = chance(&tr.rng, 0.97);
  if (paused) {
    adc = tr.gap_words > 0;
    tr.gap_words -= adc;
  }
  if (adc || sos || eos) {
    if (eos && tr.cut_words < tr.cut_skip + WRC_TR_WINDOW - 1) {
      tr.window_whole = 0;
    }
    if (eos && tr.cut_open && tr.cut_words >= tr.cut_skip + 14 && tr.cut_words < tr.cut_skip + 21) {
      tr.cuts_after_load++;
    }
    if (eos && tr.window_marked && tr.cut_words < tr.cut_skip + WRC_TR_WINDOW - 1) {
      tr.cut_marked++;
    }
    int block = tr.cut_words - tr.cut_skip;
    tr.cut_words++;
    tr.fe.valid = 1;
    tr.fe.sb = tr.fields | ((uint32_t)sos << WRC_SB_SOS) | ((uint32_t)eos << WRC_SB_EOS);
    int planned = block >= -2 && block <= 23 && ((tr.mark_plan >> (block + 2)) & 1);
    const tr_gate_window_t *directed = tr.at_limit && tr.gate_open >= 0 ? &tr.gate_window[tr.gate_open] : NULL;
    if (directed) {
      tr.fe.afe_step = block == directed->step;
    } else {
      tr.fe.afe_step = planned || chance(&tr.mark_rng, tr.marks ? 0.02 : 0.005);
    }
    tr.marked_words += tr.fe.afe_step;
    tr.window_marked |= tr.fe.afe_step && block >= 1 && block < WRC_TR_WINDOW;
    int erased = tr.erasing && chance(&tr.rng, 0.005);
    for (int i = 0; i < WRC_LANES; i++) {
      double v = 104.0 * (cy.clean[i] + tr.noise_share * (cy.analog[i] - cy.clean[i]));
      int code = (int)(v < 0 ? v - 0.5 : v + 0.5);
      int lane_erased = erased || (tr.erase_block >= 0 && block == tr.erase_block && ((tr.erase_lanes >> i) & 1));
      tr.fe.data[i] = lane_erased ? 0 : code < -128 ? -128 : code > 127 ? 127 : code;
      tr.fe.erase[i] = lane_erased;
    }

    /* directed block values, with I = x0 - x2 and Q = x3 - x1 */
    if (directed && block >= 0 && block < WRC_TR_WINDOW) {
      tr.fe.data[0] = directed->i[block] - (directed->i[block] >> 1);
      tr.fe.data[2] = -(directed->i[block] >> 1);
      tr.fe.data[3] = directed->q[block] - (directed->q[block] >> 1);
      tr.fe.data[1] = -(directed->q[block] >> 1);
    }
  }

  /* tracking error records: random ones of the sector, or none */
  if (tr.random_eq && chance(&tr.rng, 0.9)) {
    tr.te.valid = 1;
    int seq = (tr.seq + 7) & 7;
    tr.te.seq = chance(&tr.rng, 0.95) ? seq : below(&tr.rng, 8);
    tr.te.count = below(&tr.rng, 6);
    tr.te.error = between(&tr.rng, -20000, 20000) * tr.te.count;
  }
}

void sp_tr_cycle(int tr_valid, int tr_count, long long tr_data, int tr_erase, int tr_track, int tr_sb, int wb_valid,
                 int wb_seq, int wb_freq, int fit_valid, int fit_freq, int evt_freq_sat, int evt_phase_sat,
                 int evt_fit_clamp, int evt_wb_clamp, int *rst_n, int *fe_valid, int *fe_data, int *fe_erase,
                 int *fe_sb, int *fe_afe_step, int *te_valid, int *te_seq, int *te_error, int *zone_changed) {
  run_t *run = &tr.run;
  if (run->cycle > 0) {
    wrc_tr_out_t out;
    wrc_word_t idle;
    memset(&idle, 0, sizeof(idle));
    wrc_te_t no_te;
    memset(&no_te, 0, sizeof(no_te));
    wrc_tr_step(tr.model, tr.reset ? &idle : &tr.fe, tr.reset ? &no_te : &tr.te, tr.zone, &tr.cfg, &out);
    if (run->known) {
      int64_t mismatches = run->mismatches;
      compare(run, "tr_valid", -1, out.word.valid, tr_valid);
      if (out.word.valid && tr_valid) {
        compare(run, "tr_count", -1, out.word.count, tr_count);
        tr.fives += out.word.count == 5;
        tr.threes += out.word.count == 3;
        for (int j = 0; j < WRC_TR_LANES; j++) {
          compare(run, "tr_data", j, out.word.data[j], wrc_signed((uint32_t)((unsigned long long)tr_data >> (8 * j)), 8));
          compare(run, "tr_erase", j, out.word.erase[j], (tr_erase >> j) & 1);
          compare(run, "tr_track", j, out.word.track[j], (tr_track >> j) & 1);
          tr.tracking_lanes += out.word.track[j];
          compare(run, "tr_index", j, j < out.word.count ? out.index[j] : 0, wrc_signed((uint32_t)tr.tr_index_seen[j], 3));
          compare(run, "tr_mu", j, j < out.word.count ? out.mu[j] : 0, tr.tr_mu_seen[j]);
        }
        compare(run, "tr_sb", -1, out.word.sb, tr_sb);
      }
      compare(run, "wb_valid", -1, out.wb.valid, wb_valid);
      if (out.wb.valid && wb_valid) {
        tr.writebacks++;
        compare(run, "wb_seq", -1, out.wb.seq, wb_seq);
        compare(run, "wb_freq", -1, out.wb.freq, wrc_signed((uint32_t)wb_freq, 16));
      }
      compare(run, "st_fit_valid", -1, out.fit_valid, fit_valid);
      if (out.fit_valid && fit_valid) {
        tr.fits++;
        compare(run, "st_fit_freq", -1, out.fit_freq, wrc_signed((uint32_t)fit_freq, 16));
      }
      compare(run, "evt_freq_sat", -1, out.evt_freq_sat, evt_freq_sat);
      compare(run, "evt_phase_sat", -1, out.evt_phase_sat, evt_phase_sat);
      compare(run, "evt_fit_clamp", -1, out.evt_fit_clamp, evt_fit_clamp);
      compare(run, "evt_wb_clamp", -1, out.evt_wb_clamp, evt_wb_clamp);
      tr.fit_clamps += out.evt_fit_clamp;
      tr.wb_clamps += out.evt_wb_clamp;
      tr.freq_sat += out.evt_freq_sat;
      tr.phase_sat += out.evt_phase_sat;
      if (out.load_valid) {
        tr.last_load = out;
        tr.last_load_cycle = run->cycle;
      }
      if (out.load_valid && tr.at_limit) {
        tr_gate_load(&out, fit_valid, fit_freq);
      }
      if (out.load_valid && out.load_marks > 0) {
        int noisy = out.load_noise >= WRC_TR_QUIET_LIMIT;
        int fit = out.load_fit && out.load_step > 0;
        tr.gate[TR_GATE_FIT][noisy] += fit;
        tr.gate[TR_GATE_BLOCK0][noisy] += out.load_fit && out.load_step == 0;
        tr.gate[TR_GATE_BLOCK1][noisy] += fit && out.load_step == 1;
        tr.gate[TR_GATE_BLOCK11][noisy] += fit && out.load_step == 11;
        tr.gate[TR_GATE_BLOCK12][noisy] += fit && out.load_step == 12;
        tr.gate[TR_GATE_BLOCK21][noisy] += fit && out.load_step == 21;
        tr.gate[TR_GATE_SEVERAL][noisy] += fit && out.load_marks > 1;
        tr.gate[TR_GATE_LEARNED][noisy] += !out.load_first_read && out.load_step > 0;
        tr.gate[TR_GATE_ERASED][noisy] += out.load_first_read && !out.load_fit && out.load_step > 0;
        int distance = out.load_noise - WRC_TR_QUIET_LIMIT;
        tr.near[noisy] += fit && distance >= -WRC_TR_QUIET_LIMIT / 4 && distance < WRC_TR_QUIET_LIMIT / 4;
      }
      if (out.load_valid && out.load_fit) {
        tr.fit_splits[out.load_split]++;
        tr.fit_skips[out.load_skip & 3] += out.load_split > 0;
      }
      if (mismatches == 0 && run->mismatches > 0) {
        const wrc_tr_out_t *load = &tr.last_load;
        printf("timing: the model's last load before the first mismatch was in cycle %lld, a %s with m %d, m_s %d, "
               "N %d and %d marked blocks\n",
               (long long)tr.last_load_cycle,
               load->load_fit ? "first read with its fit" : load->load_first_read ? "first read without its fit"
                                                                                  : "learned load",
               load->load_split, load->load_step, load->load_noise, load->load_marks);
      }
    }
    if (tr.reset) {
      wrc_tr_reset(tr.model);
      run->known = 1;
    }
  }
  run->cycle++;
  tr_next_inputs(zone_changed);
  *rst_n = !tr.reset;
  *fe_valid = tr.fe.valid;
  *fe_data = (int)wrc_pack_lanes(tr.fe.data, WRC_LANES, 8);
  *fe_erase = (int)wrc_pack_lanes(tr.fe.erase, WRC_LANES, 1);
  *fe_sb = (int)tr.fe.sb;
  *fe_afe_step = tr.fe.afe_step;
  *te_valid = tr.te.valid;
  *te_seq = tr.te.seq;
  *te_error = tr.te.error;
}

int sp_tr_end(void) {
  int bad = summary(&tr.run,
                    "timing: %lld write-backs (%lld clamped), %lld first-read fits (%lld clamped), %lld tracking "
                    "lanes, %lld five-sample and %lld three-sample words, %lld integrator and %lld phase "
                    "saturations, %lld mid-run resets, %lld sectors cut before a least gap (%lld after the load "
                    "word)\n",
                    (long long)tr.writebacks, (long long)tr.wb_clamps, (long long)tr.fits, (long long)tr.fit_clamps,
                    (long long)tr.tracking_lanes, (long long)tr.fives, (long long)tr.threes, (long long)tr.freq_sat,
                    (long long)tr.phase_sat, (long long)tr.resets, (long long)tr.cuts, (long long)tr.cuts_after_load);
  int spaced = 1;
  if (tr.spacing_cuts) {
    printf("timing: whole windows followed by the next window after 0, 1, 2 and 3 words:");
    for (int words = 0; words < 4; words++) {
      printf(" %lld and %lld", (long long)tr.spacing[words][0], (long long)tr.spacing[words][1]);
      spaced = spaced && tr.spacing[words][0] + tr.spacing[words][1] > 0;
    }
    printf(" (learned frequency and first read)\n");
    spaced = spaced && tr.spacing[0][0] > 0 && tr.spacing[0][1] > 0;
  }
  printf("timing: %lld words with fe_afe_step; fits by split m from 0 to 21:", (long long)tr.marked_words);
  int splits_seen = 0;
  for (int split = 0; split < WRC_TR_WINDOW; split++) {
    printf(" %lld", (long long)tr.fit_splits[split]);
    splits_seen += tr.fit_splits[split] > 0;
  }
  printf("; split fits at zps_skip 0, 1 and 2: %lld, %lld and %lld; %lld sectors closed after a marked block and "
         "before their last window word\n",
         (long long)tr.fit_skips[0], (long long)tr.fit_skips[1], (long long)tr.fit_skips[2],
         (long long)tr.cut_marked);
  printf("timing: marked windows, quiet and noisy:");
  int gated = 1;
  for (int c = 0; c < TR_GATE_CASES; c++) {
    printf("%s %s %lld and %lld", c ? "," : "", tr_gate_names[c], (long long)tr.gate[c][0], (long long)tr.gate[c][1]);
    gated = gated && tr.gate[c][0] > 0 && tr.gate[c][1] > 0;
  }
  printf("; marked fits with N within 4096 of the limit, below and above: %lld and %lld\n", (long long)tr.near[0],
         (long long)tr.near[1]);
  int marked = tr.marked_words > 0 && tr.gate[TR_GATE_FIT][0] >= 10 && tr.gate[TR_GATE_FIT][1] >= 10;
  if (tr.marks) {
    marked = marked && gated && splits_seen == WRC_TR_WINDOW && tr.near[0] > 0 && tr.near[1] > 0 &&
             tr.fit_skips[0] > 0 && tr.fit_skips[1] > 0 && tr.fit_skips[2] > 0 && tr.cut_marked > 0;
  }
  if (tr.at_limit) {
    bad += tr_gate_report();
  } else if (tr.writebacks < 10 || tr.fives == 0 || tr.threes == 0 || tr.resets == 0 || tr.fits < 5 ||
      tr.fit_clamps == 0 || tr.wb_clamps == 0 || tr.tracking_lanes == 0 || tr.cuts_after_load < 5 || !spaced ||
      !marked) {
    printf("timing: stimulus missed a required case\n");
    bad++;
  }
  wrc_tr_free(tr.model);
  wrc_channel_free(tr.channel);
  return bad;
}
