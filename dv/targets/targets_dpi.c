#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "afe.h"
#include "channel.h"
#include "detector_model.h"
#include "double_model.h"
#include "metrics.h"
#include "svdpi.h"
#include "wrc_model.h"

#define MAX_SECTORS 1024
#define MAX_FAILS 25
#define MAX_WORDS (36864 / 4 + 64)

/* adc lsb per saturation unit, so that vga code 64 is close to the agc target */
#define LSB_PER_UNIT 24.0

/* register map, from the software header */
#define REG_CODEWORD_LENGTH 0x050u
#define REG_ZONE_UPDATE 0x00cu
#define REG_CTRL 0x008u
#define REG_TR_CTRL 0x030u
#define REG_EQ_CTRL 0x070u
#define TR_CTRL_NO_FIT 0x41
#define REG_IRQ_RAW 0x100u
#define REG_IRQ_MASK 0x104u
#define REG_DROP_TAGS 0x110u
#define REG_STAGING0 0x400u
#define ZONE_TAP(j) (0x40u + 4u * (j))
#define ZONE_TARGET 0x80u
#define ZONE_NP_VAR(k) (0xc0u + 4u * (k))
#define REG_CTRL 0x008u
#define CTRL_WB_NS 0x8u
#define REG_TA_CTRL 0x084u
#define TA_CTRL_DEFAULT 0x00401c00u
#define TA_CTRL_EN 0x1u
#define IRQ_LLR_OVERFLOW 0x40u
#define IRQ_LLR_DROP 0x80u

typedef struct {
  int beats_seen;
  int missed;
  int result;
  int flags;
  int closed;
  int dropped;
  int fr_words;
  uint32_t data[MAX_WORDS];
  uint32_t sb[MAX_WORDS];
  int64_t word_cycle[MAX_WORDS];
  uint64_t desc;
  wrc_np_coef_t coef;
  int modelled;
  wrc_det_packet_t packet;
  int compared;
  int beat_alloc;
  wrc_llr_beat_t *seen;
  long long *seen_cycle;
  int instants_last;
  int64_t bit_last;
  int bit80_seen;
  int slips;
  double phase_sum;
  long long phase_count;
  int learned;              /* the zone's frequency was learned when the timing unit committed the sector */
  double acq_square;
  int acq_count;
} sector_track_t;

static wrc_channel_t *channel;
static double channel_phase;
static double channel_offset;
static wrc_afe_t afe;
static wrc_dchain_cfg_t design;
static int64_t cycle;
static double *cycle_time;
static int64_t cycle_alloc;
static int sectors;
static int cw_len;
static sector_track_t *track;
static int fr_sector = -1;
static int fr_count;
static int out_sector;
static int out_open;
static int failures;
static int verbose;
static int strict;

static wrc_ber_t ber;
static wrc_mi_t mi;
static wrc_stat_t latency;
static wrc_stat_t fr_latency;
static wrc_stat_t acq_error;
static wrc_stat_t acq_first;
static wrc_stat_t acq_learned;
static wrc_stat_t track_error;
static double bit80_worst;
static int bit80_sectors;
static uint64_t slips;
static int64_t tr_words;
static int flagged;
static int dropped;
static int results;
static int missed;
static int complete;
static long long compared_beats;
static int drop_tags[MAX_SECTORS];
static int drop_count;

/* noise statistics and asperities: write-back, detection, and the sectors the ber skips */
static int noise_wb;
static int noise_ta;
static int noise_skip;
static int noise_asperities;

static void compare_beats(int s);
int tgt_config(int index, int *addr, int *data);

/* end to end: the closed-loop sample-path model on the same analog samples */
typedef struct {
  int words;
  uint32_t data[MAX_WORDS];
  uint32_t sb[MAX_WORDS];
  uint64_t desc;
  int modelled;
  int compared;
  int words_checked;
  wrc_det_packet_t packet;
} e2e_track_t;

static wrc_sp_t *sample_path;
static wrc_regs_model_t *e2e_regs;
static wrc_settings_t settings;
static e2e_track_t *e2e;
static int e2e_sector = -1;
static int e2e_sectors;
static long long e2e_beats;
static int e2e_failures;

/* options set before tgt_init; register codes come from the software header */
static struct {
  int write_back;           /* CTRL write-back enables */
  int adapt;                /* EQ_CTRL adaptation bits: 1 taps, 2 target */
  double detune;            /* share by which the starting taps are detuned */
  int ber_from;             /* first sector counted in the ber and mi */
  long long max_slips;      /* -1: slips are counted, not judged */
  int fit;                  /* 1: first read with the frequency fit */
  int hold_taps;            /* 1: the zone 0 taps must still equal the programmed ones at the end */
  int watch_taps;           /* 1: the zone 0 live taps are read over apb after every sector */
  double delay_bound;       /* samples the 2T phase delay of the taps may move, 0 for none given */
  double phase_bound;       /* T the mean tracking error of a sector may reach, 0 for none given */
  double sector_phase;      /* sampling phase at preamble bit 0 of every sector, negative for none */
} option = {0, 0, 0.0, 0, -1, 1, 1, 0, 0.0, 0.0, -1.0};

int tgt_set(const char *key, double value) {
  if (!strcmp(key, "wb")) option.write_back = (int)value;
  else if (!strcmp(key, "adapt")) option.adapt = (int)value;
  else if (!strcmp(key, "detune")) option.detune = value;
  else if (!strcmp(key, "ber_from")) option.ber_from = (int)value;
  else if (!strcmp(key, "max_slips")) option.max_slips = (long long)value;
  else if (!strcmp(key, "fit")) option.fit = (int)value;
  else if (!strcmp(key, "watch_taps")) option.watch_taps = (int)value;
  else if (!strcmp(key, "delay_bound")) option.delay_bound = value;
  else if (!strcmp(key, "phase_bound")) option.phase_bound = value;
  else if (!strcmp(key, "sector_phase")) option.sector_phase = value;
  else return -1;
  option.hold_taps = !(option.write_back & 4) && option.detune == 0.0;
  return 0;
}

/* taps written to the zone, the adapted ones detuned from the design when asked */
static int programmed_tap(int j) {
  if (option.detune == 0.0 || (j >= WRC_EQ_CURSOR - 1 && j <= WRC_EQ_CURSOR + 1)) return design.taps[j];
  return (int)lround(design.taps[j] * (1.0 - option.detune));
}

static void fail(const char *what) {
  failures++;
  if (failures <= MAX_FAILS) printf("det top: %s\n", what);
}

/* gate falls: one codeword bit for each sector from sector 1 on, colon separated, "n" for none */
static int drop_for(const char *drops, int sector, int32_t *bit) {
  if (!drops || sector < 1) return 0;
  const char *p = drops;
  for (int i = 1; i < sector && p; i++) {
    p = strchr(p, ':');
    if (p) p++;
  }
  if (!p || *p == 'n' || *p == '\0' || *p == ':') return 0;
  *bit = (int32_t)strtol(p, NULL, 10);
  return 1;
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

int tgt_init(int seed, double snr_db, double jitter_share, double offset, double phase,
             int sector_count, int length, int gap_bits, int verbosity, double design_snr,
             int strict_overflow, int end_to_end, const char *drops) {
  setvbuf(stdout, NULL, _IOLBF, 0);
  wrc_channel_cfg_t cfg;
  wrc_channel_defaults(&cfg);
  cfg.seed = (uint64_t)seed;
  cfg.pw50 = 1.0;
  cfg.offset = offset;
  cfg.phase = phase;
  cfg.use_snr = snr_db > 0.0;
  cfg.snr_db = snr_db;
  cfg.jitter_share = jitter_share;
  cfg.lead_bits = 1024;

  /* with a sector phase the lead and every gap are stretched so that each preamble starts at that phase */
  int *gaps = calloc((size_t)(sector_count > 0 ? sector_count : 1), sizeof(int));
  if (option.sector_phase >= 0.0) {
    if (offset == 0.0) cfg.phase = option.sector_phase;
    int64_t start = aim_bit(cfg.phase, offset, cfg.lead_bits, option.sector_phase);
    cfg.lead_bits = (int)start;
    for (int i = 0; i + 1 < sector_count; i++) {
      int64_t end = start + WRC_CHANNEL_PREAMBLE_BITS + 2 * WRC_CHANNEL_MARK_BITS + length + WRC_CHANNEL_POSTAMBLE_BITS;
      int64_t next = aim_bit(cfg.phase, offset, end + gap_bits, option.sector_phase);
      gaps[i] = (int)(next - end);
      start = next;
    }
  }
  channel = wrc_channel_new(&cfg);
  if (!channel) return -1;
  channel_phase = cfg.phase;
  channel_offset = offset;

  wrc_dchain_defaults(&design);
  design.codeword_length = length;
  double white;
  double jitter;
  wrc_channel_noise_sigmas(design_snr, jitter_share, 1.0, &white, &jitter);
  double sigma = sqrt(white * white + jitter * jitter * wrc_channel_jitter_gain(1.0));
  if (wrc_dchain_design(&design, 1.0, sigma, 7) != 0) return -1;

  if (sector_count > MAX_SECTORS) sector_count = MAX_SECTORS;
  sectors = sector_count;
  cw_len = length;
  track = calloc((size_t)sectors, sizeof(sector_track_t));
  for (int i = 0; i < sectors; i++) {
    wrc_sector_cfg_t sector;
    wrc_sector_defaults(&sector);
    sector.tag = i & 0xff;
    sector.zone = 0;
    sector.cw_len = length;
    sector.gap_bits = option.sector_phase >= 0.0 && i + 1 < sector_count ? gaps[i] : gap_bits;
    sector.primary_mark = design.primary_mark;
    sector.alternate_mark = design.alternate_mark;
    if (drop_for(drops, i, &sector.drop_bit))
      printf("det top: sector %d drops its gate at codeword bit %d\n", i, sector.drop_bit);
    if (wrc_channel_add_sector(channel, &sector) < 0) return -1;
    track[i].bit_last = -1;
    if (option.sector_phase >= 0.0) {
      double at = phase_at(cfg.phase, offset, wrc_channel_sector(channel, i)->start_bit);
      if (phase_distance(at, option.sector_phase) > 0.002) {
        printf("det top: sector %d starts at phase %.4f, not %.4f\n", i, at, option.sector_phase);
        return -1;
      }
    }
  }
  free(gaps);

  wrc_afe_cfg_t afe_cfg;
  wrc_afe_defaults(&afe_cfg);
  afe_cfg.lsb_per_unit = LSB_PER_UNIT;
  wrc_afe_init(&afe, &afe_cfg);
  wrc_mi_init(&mi, 64, 32.0);
  if (end_to_end) {
    sample_path = wrc_sp_new(LSB_PER_UNIT);
    /* the register model takes the same set-up writes, so the model runs with the design's settings */
    e2e_regs = wrc_regs_new();
    if (!sample_path || !e2e_regs) return -1;
    wrc_regs_in_t none;
    memset(&none, 0, sizeof(none));
    int addr;
    int data;
    for (int index = 0; tgt_config(index, &addr, &data); index++) {
      wrc_apb_t setup = {1, 1, addr, (uint32_t)data, 15, 0, 0, 0};
      wrc_apb_t access = {1, 1, addr, (uint32_t)data, 15, 0, 0, 0};
      wrc_regs_step(e2e_regs, &setup, NULL, &none);
      wrc_regs_step(e2e_regs, NULL, &access, &none);
    }
    e2e = calloc((size_t)sectors, sizeof(e2e_track_t));
  }
  verbose = verbosity;
  strict = strict_overflow;
  printf("det top: seed %d snr %.2f dB jitter share %.2f offset %+.4f phase %.3f, %d sectors of %d bits\n",
         seed, snr_db, jitter_share, offset, phase, sectors, length);
  printf("det top: taps");
  for (int j = 0; j < WRC_DM_TAPS; j++) printf(" %d", design.taps[j]);
  printf(", target g1 %d g2 %d, designed at %.1f dB\n", design.g1, design.g2, design_snr);
  return 0;
}

/* the n-th apb write of the set-up; returns 0 after the last */
int tgt_config(int index, int *addr, int *data) {
  int n = 0;
  if (index == n++) {
    *addr = REG_CODEWORD_LENGTH;
    *data = cw_len;
    return 1;
  }
  for (int j = 0; j < WRC_DM_TAPS; j++) {
    if (index == n++) {
      *addr = (int)(REG_STAGING0 + ZONE_TAP(j));
      *data = programmed_tap(j) & 0xfff;
      return 1;
    }
  }
  if (index == n++) {
    *addr = (int)(REG_STAGING0 + ZONE_TARGET);
    *data = (design.g1 & 0xff) | (design.g2 & 0xff) << 8;
    return 1;
  }
  if (option.write_back && index == n++) {
    *addr = REG_CTRL;
    *data = option.write_back;
    return 1;
  }
  if (option.adapt && index == n++) {
    *addr = REG_EQ_CTRL;
    *data = option.adapt & 3;
    return 1;
  }
  if (!option.fit && index == n++) {
    *addr = REG_TR_CTRL;
    *data = TR_CTRL_NO_FIT;
    return 1;
  }
  if (index == n++) {
    *addr = REG_IRQ_MASK;
    *data = IRQ_LLR_OVERFLOW | IRQ_LLR_DROP;
    return 1;
  }
  if (index == n++) {
    *addr = REG_ZONE_UPDATE;
    *data = 1;
    return 1;
  }
  if (noise_wb && index == n++) {
    *addr = REG_CTRL;
    *data = CTRL_WB_NS;
    return 1;
  }
  if (noise_ta && index == n++) {
    *addr = REG_TA_CTRL;
    *data = TA_CTRL_DEFAULT | TA_CTRL_EN;
    return 1;
  }
  return 0;
}

/*
 * Noise write-back on, asperity detection on, sectors left out of the ber and
 * mutual information, and one asperity in the codeword of each sector from
 * sector 1 on, at a codeword bit drawn from the seed; call after tgt_init.
 */
int tgt_noise(int wb, int ta, int skip, double amplitude, double decay) {
  noise_wb = wb;
  noise_ta = ta;
  noise_skip = skip;
  if (amplitude <= 0.0) return 0;
  for (int s = 1; s < sectors; s++) {
    const wrc_sector_t *sec = wrc_channel_sector(channel, s);
    wrc_asperity_t ta_event = {0, amplitude, 3.0, decay};
    ta_event.bit = sec->cw_bit + 64 + (int64_t)(wrc_channel_mix(0x7461ULL, (uint64_t)s) % (uint64_t)(sec->cw_len - 128));
    if (wrc_channel_add_asperity(channel, &ta_event) < 0) return -1;
    noise_asperities++;
  }
  printf("det top: noise write-back %d, asperity detection %d, ber from sector %d, %d asperities of %.2f\n", wb, ta,
         skip, noise_asperities, amplitude);
  return 0;
}

int tgt_taps_match(const svBitVecVal *zone_taps, const svBitVecVal *zone_g1) {
  int ok = 1;
  if (!option.hold_taps) return 1;
  for (int j = 0; j < WRC_DM_TAPS; j++) {
    int value = 0;
    for (int b = 0; b < 12; b++) {
      int bit = 12 * j + b;
      value |= (int)((zone_taps[bit >> 5] >> (bit & 31)) & 1) << b;
    }
    if (value != (programmed_tap(j) & 0xfff)) ok = 0;
  }
  if ((int)(zone_g1[0] & 0xff) != (design.g1 & 0xff)) ok = 0;
  return ok;
}

/* zone 0 live taps read over apb after each sector: main-tap centroid and sampling phase */
static struct {
  int taps[WRC_DM_TAPS];
  int g1;
  int g2;
  int samples;
  int mismatches;
  double start;
  double low;
  double high;
  double worst;
  int worst_sector;
  double centroid_start;
  double centroid_worst;
} zone_watch;

/* energy centroid of the taps, in tap positions */
static double tap_centroid(const int *taps) {
  double moment = 0.0;
  double energy = 0.0;
  for (int j = 0; j < WRC_DM_TAPS; j++) {
    moment += j * (double)taps[j] * taps[j];
    energy += (double)taps[j] * taps[j];
  }
  return energy > 0.0 ? moment / energy : NAN;
}

/* phase delay of the taps at the 2T frequency, in samples after the cursor */
static double tap_delay_2t(const int *taps) {
  double re = 0.0;
  double im = 0.0;
  for (int j = 0; j < WRC_DM_TAPS; j++) {
    double w = -M_PI / 2.0 * (j - WRC_EQ_CURSOR);
    re += taps[j] * cos(w);
    im += taps[j] * sin(w);
  }
  return -atan2(im, re) / (M_PI / 2.0);
}

void tgt_zone_word(long long when, int addr, int data) {
  char text[200];
  if (addr >= 0x840 && addr < 0x880) {
    int value = data & 0xfff;
    zone_watch.taps[(addr - 0x840) / 4] = value >= 0x800 ? value - 0x1000 : value;
  } else if (addr == 0x880) {
    zone_watch.g1 = (int8_t)(data & 0xff);
    zone_watch.g2 = (int8_t)((data >> 8) & 0xff);
  }
  /* the register model of the end-to-end run holds the same written-back values */
  if (e2e_regs) {
    uint32_t want = wrc_regs_peek(e2e_regs, addr);
    if (want != (uint32_t)data) {
      zone_watch.mismatches++;
      snprintf(text, sizeof(text), "cycle %lld: live word 0x%03x read %08x, register model %08x", when, addr,
               (uint32_t)data, want);
      fail(text);
    }
  }
}

void tgt_zone_sample(int closed) {
  (void)closed;
  int s = out_sector - 1;
  int programmed[WRC_DM_TAPS];
  for (int j = 0; j < WRC_DM_TAPS; j++) programmed[j] = programmed_tap(j);
  if (zone_watch.samples == 0) {
    zone_watch.start = tap_delay_2t(programmed);
    zone_watch.low = zone_watch.high = zone_watch.start;
    zone_watch.worst_sector = -1;
    zone_watch.centroid_start = tap_centroid(programmed);
  }
  zone_watch.samples++;
  double delay = tap_delay_2t(zone_watch.taps);
  double c = tap_centroid(zone_watch.taps);
  if (delay < zone_watch.low) zone_watch.low = delay;
  if (delay > zone_watch.high) zone_watch.high = delay;
  if (fabs(delay - zone_watch.start) > zone_watch.worst) {
    zone_watch.worst = fabs(delay - zone_watch.start);
    zone_watch.worst_sector = s;
  }
  if (fabs(c - zone_watch.centroid_start) > zone_watch.centroid_worst)
    zone_watch.centroid_worst = fabs(c - zone_watch.centroid_start);
  double phase = s >= 0 && track[s].phase_count > 0 ? track[s].phase_sum / (double)track[s].phase_count : NAN;
  printf("det top: after sector %d zone 0 taps", s);
  for (int j = 0; j < WRC_DM_TAPS; j++) printf(" %d", zone_watch.taps[j]);
  printf(", target %d %d, 2T phase delay %.4f, centroid %.4f, sector mean timing error %+.4f T\n", zone_watch.g1,
         zone_watch.g2, delay, c, phase);
}

static int e2e_sector_of_tag(int tag, int from) {
  for (int s = from; s < sectors; s++)
    if (wrc_channel_sector(channel, s)->tag == tag) return s;
  return -1;
}

static void e2e_compare(int s);

static void e2e_step(const wrc_channel_cycle_t *in) {
  char text[200];
  wrc_adc_in_t ports;
  wrc_sp_cycle_t step;
  memset(&ports, 0, sizeof(ports));
  ports.adc_valid = 1;
  ports.read_gate = in->gate;
  ports.tag = in->tag;
  ports.zone = in->zone;
  wrc_regs_settings(e2e_regs, &settings);
  wrc_sp_step(sample_path, in->analog, &ports, &settings, 0, &step);
  wrc_regs_in_t events;
  memset(&events, 0, sizeof(events));
  events.sos_pulse = step.fe.sos_pulse;
  events.sos_zone = step.fe.sos_zone;
  events.sos_seq = step.fe.sos_seq;
  events.res_valid = step.fr.res_valid;
  events.res_seq = step.fr.res_seq;
  events.res_code = step.fr.res_code;
  events.fit_valid = step.tr.fit_valid;
  events.fit_freq = step.tr.fit_freq;
  events.fe = step.fe.wb;
  events.tr = step.tr.wb;
  events.eq = step.eq.wb;
  wrc_regs_step(e2e_regs, NULL, NULL, &events);
  const wrc_word_t *w = &step.fr.word;
  if (!w->valid) return;
  if (w->sb & WRC_DET_SB_SOS) {
    int s = e2e_sector_of_tag((int)((w->sb >> 14) & 0xff), e2e_sector + 1);
    e2e_sector = s;
    if (s < 0) return;
    e2e[s].words = 0;
    e2e[s].desc = w->desc;
  }
  if (e2e_sector < 0) return;
  e2e_track_t *t = &e2e[e2e_sector];
  if (t->words < MAX_WORDS) {
    uint32_t packed = 0;
    for (int i = 0; i < 4; i++) packed |= (uint32_t)(w->data[i] & 0xff) << (8 * i);
    t->data[t->words] = packed;
    t->sb[t->words] = w->sb;
    t->words++;
  }
  if (w->sb & WRC_DET_SB_EOS) {
    wrc_det_sector_t sector;
    sector.words = t->words;
    sector.data = t->data;
    sector.sb = t->sb;
    sector.desc = t->desc;
    wrc_np_coef_reset(&sector.coef);
    if (wrc_det_sector(&sector, &t->packet) != 0) {
      snprintf(text, sizeof(text), "end to end, sector %d: the model's fr_ stream was refused: %s",
               e2e_sector, t->packet.text);
      fail(text);
    }
    t->modelled = 1;
    e2e_sectors++;
    e2e_compare(e2e_sector);
    e2e_sector = -1;
  }
}

/*
 * Word `cycle` reaches adc_data one clock after this call, so the codes seen
 * now were driven in the cycle before that word's and count as driven for
 * word cycle - 1. Registering them against `cycle` would add a ninth cycle to
 * the AFE latency.
 */
void tgt_cycle(int vga, int offset, int *read_gate, int *tag, int *zone, int *adc_data) {
  wrc_channel_cycle_t out;
  int codes[4];
  wrc_channel_step(channel, &out);
  wrc_afe_convert(&afe, cycle, out.analog, codes);
  wrc_afe_drive(&afe, cycle - 1, vga, offset);
  if (cycle >= cycle_alloc) {
    cycle_alloc = cycle_alloc ? 2 * cycle_alloc : 65536;
    cycle_time = realloc(cycle_time, (size_t)cycle_alloc * 4 * sizeof(double));
  }
  memcpy(&cycle_time[cycle * 4], out.time, sizeof(out.time));
  if (sample_path) e2e_step(&out);
  *read_gate = out.gate;
  *tag = out.tag;
  *zone = out.zone;
  *adc_data = (int)wrc_afe_pack(codes);
  cycle++;
}

/* first cycle that delivers a sample inside the cell of media bit m */
static int64_t first_cycle_of_bit(int64_t m) {
  double start = (double)m - 0.5;
  int64_t lo = 0;
  int64_t hi = cycle - 1;
  if (hi < 0 || cycle_time[hi * 4 + 3] < start) return -1;
  while (lo < hi) {
    int64_t mid = (lo + hi) / 2;
    if (cycle_time[mid * 4 + 3] >= start)
      hi = mid;
    else
      lo = mid + 1;
  }
  return lo;
}

static int sector_of_tag(int tag, int from) {
  for (int s = from; s < sectors; s++)
    if (wrc_channel_sector(channel, s)->tag == tag) return s;
  return -1;
}

/* interpolation instants of tr word k, with their true times */
void tgt_tr(const svBitVecVal *count, const svBitVecVal *index, const svBitVecVal *mu, int sb, int learned) {
  int64_t k = tr_words++;
  if (k >= cycle) return;
  int n = (int)(*count & 7);
  int tag = (sb >> 14) & 0xff;
  double period = cycle_time[k * 4 + 1] - cycle_time[k * 4];
  for (int j = 0; j < n && j < 5; j++) {
    int b = (int)((*index >> (3 * j)) & 7);
    if (b >= 4) b -= 8;
    int mu_bits = j < 4 ? (int)((mu[0] >> (8 * j)) & 0xff) : (int)(mu[1] & 0xff);
    double t = cycle_time[k * 4] + (b + mu_bits / 256.0) * period;
    double nearest = floor(t + 0.5);
    /* the sector whose gate covers this instant */
    int s = sector_of_tag(tag, 0);
    if (s < 0) continue;
    const wrc_sector_t *sec = wrc_channel_sector(channel, s);
    if (j == 0 && wrc_sb_flag((uint32_t)sb, WRC_SB_SOS)) track[s].learned = learned;
    if (nearest >= sec->start_bit + 80 && nearest <= sec->start_bit + 95) {
      wrc_stat_add(&acq_error, t - nearest);
      wrc_stat_add(track[s].learned ? &acq_learned : &acq_first, t - nearest);
      track[s].acq_square += (t - nearest) * (t - nearest);
      track[s].acq_count++;
    }
    if (nearest == sec->start_bit + 80 && !track[s].bit80_seen) {
      track[s].bit80_seen = 1;
      bit80_sectors++;
      if (fabs(t - nearest) > bit80_worst) bit80_worst = fabs(t - nearest);
    }
    /* after acquisition every instant must land on the next bit */
    if (nearest > sec->start_bit + 96 && nearest < sec->gate_fall_time) {
      sector_track_t *tr = &track[s];
      if (tr->bit_last >= 0 && (int64_t)nearest != tr->bit_last + 1) {
        slips++;
        if (tr->slips++ == 0 && verbose)
          printf("det top: sector %d slips first at media bit %lld, %lld bits into the codeword\n", s,
                 (long long)nearest, (long long)(nearest - sec->cw_bit));
      }
      wrc_stat_add(&track_error, t - nearest);
      tr->phase_sum += t - nearest;
      tr->phase_count++;
      tr->bit_last = (int64_t)nearest;
    }
  }
}

/* fr_ word observed inside the top level, with the zone fields of that cycle */
void tgt_fr(long long when, int data, int sb, const svBitVecVal *desc, const svBitVecVal *p1,
            const svBitVecVal *p2, const svBitVecVal *var) {
  char text[200];
  if (sb & WRC_DET_SB_SOS) {
    int tag = (sb >> 14) & 0xff;
    int s = sector_of_tag(tag, fr_sector + 1);
    if (s < 0) {
      snprintf(text, sizeof(text), "fr_ sector with tag %d matches no written sector", tag);
      fail(text);
      fr_sector = -1;
      return;
    }
    fr_sector = s;
    fr_count++;
    sector_track_t *t = &track[s];
    t->fr_words = 0;
    t->desc = (uint64_t)desc[0] | (uint64_t)(desc[1] & 0xf) << 32;
    uint32_t p1_bus[10];
    uint32_t p2_bus[10];
    uint32_t var_bus[7];
    memcpy(p1_bus, p1, sizeof(p1_bus));
    memcpy(p2_bus, p2, sizeof(p2_bus));
    memcpy(var_bus, var, sizeof(var_bus));
    wrc_det_zone_coef(p1_bus, p2_bus, var_bus, (sb >> 12) & 3, &t->coef);
  }
  if (fr_sector < 0) return;
  sector_track_t *t = &track[fr_sector];
  if (t->fr_words < MAX_WORDS) {
    t->data[t->fr_words] = (uint32_t)data;
    t->sb[t->fr_words] = (uint32_t)sb;
    t->word_cycle[t->fr_words] = when;
    t->fr_words++;
  }
  if (sb & WRC_DET_SB_EOS) {
    wrc_det_sector_t in;
    in.words = t->fr_words;
    in.data = t->data;
    in.sb = t->sb;
    in.desc = t->desc;
    in.coef = t->coef;
    if (wrc_det_sector(&in, &t->packet) != 0) {
      snprintf(text, sizeof(text), "sector %d: the detector model refused the fr_ stream: %s",
               fr_sector, t->packet.text);
      fail(text);
    }
    t->modelled = 1;
    compare_beats(fr_sector);
    e2e_compare(fr_sector);
    fr_sector = -1;
  }
}

/* first presentation of a beat: it is the next beat of the packet with its tag */
void tgt_present(long long when, int tuser) {
  int s = sector_of_tag(tuser & 0xff, out_sector);
  if (s < 0) return;
  sector_track_t *t = &track[s];
  const wrc_sector_t *sec = wrc_channel_sector(channel, s);
  int k = t->beats_seen;
  for (int i = 0; i < 4; i++) {
    int b = 4 * k + i;
    if (b >= sec->cw_len) break;
    int64_t adc = first_cycle_of_bit(sec->cw_bit + b);
    if (adc >= 0) wrc_stat_add(&latency, (double)(when - adc));
    int word = (b + WRC_DET_HEAD_BITS) / 4;
    if (word < t->fr_words) wrc_stat_add(&fr_latency, (double)(when - t->word_cycle[word]));
  }
}

/* compares the beats received so far with the model, once the model has run */
static void compare_beats(int s) {
  char text[240];
  sector_track_t *t = &track[s];
  if (!t->modelled) return;
  const wrc_det_packet_t *p = &t->packet;
  for (; t->compared < t->beats_seen; t->compared++) {
    int k = t->compared;
    const wrc_llr_beat_t *got = &t->seen[k];
    int cut = got->tlast && k < p->beats - 1;
    const wrc_llr_beat_t *want = cut ? &p->beat[p->beats - 1] : k < p->beats ? &p->beat[k] : NULL;
    int want_user = want ? want->tuser | (cut ? 1 << 13 : 0) : 0;
    compared_beats++;
    if (!want || got->tdata != want->tdata || got->tkeep != want->tkeep || got->tlast != want->tlast ||
        got->tuser != want_user) {
      snprintf(text, sizeof(text),
               "cycle %lld sector %d beat %d: expected %08x/%x/%d/%04x seen %08x/%x/%d/%04x",
               t->seen_cycle[k], s, k, want ? want->tdata : 0, want ? want->tkeep : 0,
               want ? want->tlast : 0, want_user, got->tdata, got->tkeep, got->tlast, got->tuser);
      fail(text);
    }
    if (cut) {
      flagged++;
      if (strict) fail("overflow in a run that allows none");
    }
    if (got->tlast && k == p->beats - 1) complete++;
  }
}

/* the rtl's beats against the model run from the channel alone */
static void e2e_compare(int s) {
  char text[240];
  if (!e2e || !e2e[s].modelled) return;
  e2e_track_t *m = &e2e[s];
  sector_track_t *t = &track[s];
  /* the first fr_ word that differs tells which side of the framer to look at */
  if (t->modelled && !m->words_checked) {
    m->words_checked = 1;
    for (int k = 0; k < m->words && k < t->fr_words; k++) {
      if (m->data[k] != t->data[k] || m->sb[k] != t->sb[k]) {
        snprintf(text, sizeof(text), "end to end, sector %d: fr_ word %d differs, model %08x/%06x rtl %08x/%06x",
                 s, k, m->data[k], m->sb[k], t->data[k], t->sb[k]);
        fail(text);
        break;
      }
    }
    if (m->words != t->fr_words) {
      snprintf(text, sizeof(text), "end to end, sector %d: %d fr_ words from the model, %d from the rtl", s,
               m->words, t->fr_words);
      fail(text);
    }
  }
  const wrc_det_packet_t *p = &m->packet;
  for (; m->compared < t->beats_seen; m->compared++) {
    int k = m->compared;
    const wrc_llr_beat_t *got = &t->seen[k];
    if (got->tlast && k < p->beats - 1) continue;
    e2e_beats++;
    const wrc_llr_beat_t *want = k < p->beats ? &p->beat[k] : NULL;
    if (!want || got->tdata != want->tdata || got->tkeep != want->tkeep || got->tlast != want->tlast ||
        got->tuser != want->tuser) {
      e2e_failures++;
      snprintf(text, sizeof(text),
               "end to end, cycle %lld sector %d beat %d: expected %08x/%x/%d/%04x seen %08x/%x/%d/%04x",
               t->seen_cycle[k], s, k, want ? want->tdata : 0, want ? want->tkeep : 0,
               want ? want->tlast : 0, want ? want->tuser : 0, got->tdata, got->tkeep, got->tlast,
               got->tuser);
      fail(text);
    }
  }
}

void tgt_beat(long long when, int tdata, int tkeep, int tlast, int tuser) {
  char text[240];
  int tag = tuser & 0xff;
  if (!out_open) {
    int s = sector_of_tag(tag, out_sector);
    if (s < 0) {
      snprintf(text, sizeof(text), "cycle %lld: beat with tag %d matches no sector", when, tag);
      fail(text);
      return;
    }
    for (int skipped = out_sector; skipped < s; skipped++)
      if (!track[skipped].missed) track[skipped].dropped = 1;
    out_sector = s;
    out_open = 1;
  }
  sector_track_t *t = &track[out_sector];
  const wrc_sector_t *sec = wrc_channel_sector(channel, out_sector);
  int k = t->beats_seen;
  if (k == t->beat_alloc) {
    t->beat_alloc = t->beat_alloc ? 2 * t->beat_alloc : 1024;
    t->seen = realloc(t->seen, (size_t)t->beat_alloc * sizeof(wrc_llr_beat_t));
    t->seen_cycle = realloc(t->seen_cycle, (size_t)t->beat_alloc * sizeof(long long));
  }
  t->seen[k].tdata = (uint32_t)tdata;
  t->seen[k].tkeep = (uint8_t)tkeep;
  t->seen[k].tlast = (uint8_t)tlast;
  t->seen[k].tuser = (uint16_t)tuser;
  t->seen_cycle[k] = when;
  t->beats_seen++;
  compare_beats(out_sector);
  e2e_compare(out_sector);

  /* raw decisions against the written bits; a cut packet's closing beat holds the last bits */
  int first_bit = 4 * k;
  if (tlast && (tuser >> 13 & 1)) first_bit = 4 * ((sec->cw_len - 1) / 4);
  for (int lane = 0; lane < 4; lane++) {
    if (!((tkeep >> lane) & 1)) continue;
    int bit = first_bit + lane;
    if (bit >= sec->cw_len) continue;
    int llr = (int8_t)((tdata >> (8 * lane)) & 0xff);
    uint8_t decision = llr < 0;
    if (out_sector < noise_skip || out_sector < option.ber_from) continue;
    wrc_ber_add(&ber, &sec->cw[bit], &decision, 1);
    wrc_mi_add(&mi, (double)llr, sec->cw[bit]);
  }
  if (tlast) {
    t->closed = 1;
    t->flags = (tuser >> 12) & 3;
    if (verbose)
      printf("det top: packet of sector %d tag %d, %d beats, flags %d, at cycle %lld\n", out_sector,
             tag, t->beats_seen, t->flags, when);
    out_open = 0;
    out_sector++;
  }
}

/* a codeword dropped whole: the next sector with that tag that gave no beat */
void tgt_event(int drop, int drop_tag) {
  char text[120];
  if (!drop) return;
  if (drop_count < MAX_SECTORS) drop_tags[drop_count++] = drop_tag & 0xff;
  int s = sector_of_tag(drop_tag & 0xff, out_sector);
  while (s >= 0 && (track[s].beats_seen > 0 || track[s].dropped))
    s = sector_of_tag(drop_tag & 0xff, s + 1);
  if (s < 0) {
    snprintf(text, sizeof(text), "drop event for tag %d with no sector waiting", drop_tag & 0xff);
    fail(text);
    return;
  }
  track[s].dropped = 1;
}

/* the framer gives one result for every sector, in order; codes 1 and 3 send no fr_ word */
void tgt_result(int code) {
  if (results >= sectors) return;
  sector_track_t *t = &track[results++];
  t->result = code;
  if (code == 1 || code == 3) {
    t->missed = 1;
    missed++;
  }
}

int tgt_packets_closed(void) {
  int n = 0;
  for (int s = 0; s < sectors; s++) n += track[s].closed || track[s].dropped || track[s].missed;
  return n;
}

int tgt_check_status(int irq_raw, int drop_reg, int irq) {
  char text[160];
  int any_overflow = flagged > 0 || drop_count > 0;
  printf("det top: irq_raw %08x, drop tags register %08x, irq %d\n", irq_raw, drop_reg, irq);
  if (!any_overflow) return 0;
  if (!(irq_raw & IRQ_LLR_OVERFLOW)) fail("llr overflow status not raised");
  if (drop_count > 0 && !(irq_raw & IRQ_LLR_DROP)) fail("llr drop status not raised");
  if (!irq) fail("interrupt not raised with the overflow status unmasked");
  if (drop_count > 0 && (drop_reg & 0xff) != drop_tags[drop_count - 1]) {
    snprintf(text, sizeof(text), "drop tag register holds %d, last dropped tag %d", drop_reg & 0xff,
             drop_tags[drop_count - 1]);
    fail(text);
  }
  return 0;
}

int tgt_report(double latency_limit, int expect_all, double ber_max, int expect_overflow,
               int expect_missed) {
  char text[200];
  int missing = 0;
  for (int s = 0; s < sectors; s++) {
    if (track[s].missed) continue;
    if (track[s].dropped) {
      dropped++;
      int reported = 0;
      for (int i = 0; i < drop_count; i++) reported |= drop_tags[i] == wrc_channel_sector(channel, s)->tag;
      if (!reported) {
        snprintf(text, sizeof(text), "sector %d gave no packet and no drop event", s);
        fail(text);
      }
      continue;
    }
    if (!track[s].closed) missing++;
  }
  if (expect_missed >= 0 && missed != expect_missed) {
    snprintf(text, sizeof(text), "%d sectors without bit 0, %d expected", missed, expect_missed);
    fail(text);
  }
  if (expect_all && expect_missed < 0 && missed) {
    snprintf(text, sizeof(text), "%d sectors missed their sync mark or lost bit 0", missed);
    fail(text);
  }
  if (expect_all && missing) {
    snprintf(text, sizeof(text), "%d of %d sectors gave no packet (%d reached fr_*)", missing, sectors,
             fr_count);
    fail(text);
  }
  printf("det top: %d sectors, %d reached fr_*, %d without sync, %d complete packets, %d flagged, %d dropped whole, %lld beats compared\n",
         sectors, fr_count, missed, complete, flagged, dropped, compared_beats);
  printf("det top: raw ber %.4e (%llu errors in %llu bits)\n", wrc_ber_value(&ber),
         (unsigned long long)ber.errors, (unsigned long long)ber.bits);
  printf("det top: llr mutual information %.4f bit/bit\n", wrc_mi_value(&mi));
  printf("det top: adc-to-llr latency max %.0f mean %.1f cycles over %llu bits (limit %.0f)\n",
         latency.max_abs, wrc_stat_mean(&latency), (unsigned long long)latency.count, latency_limit);
  printf("det top: fr-to-llr latency max %.0f cycles\n", fr_latency.max_abs);
  printf("det top: acquisition rms timing error %.4f T (mean %+.4f T) over %llu instants, preamble bits 80 to 95\n",
         wrc_stat_rms(&acq_error), wrc_stat_mean(&acq_error), (unsigned long long)acq_error.count);
  /* the later sectors start from a learned frequency when the timing write-back is on */
  printf("det top: acquisition rms timing error %.4f T over %llu instants of first reads, %.4f T over %llu instants "
         "with a learned frequency%s\n",
         wrc_stat_rms(&acq_first), (unsigned long long)acq_first.count, wrc_stat_rms(&acq_learned),
         (unsigned long long)acq_learned.count, option.write_back & 2 ? "" : " (none learned, the timing write-back is off)");
  /* per sector, for the acquisition target's conditions */
  for (int s = 0; s < sectors; s++) {
    const sector_track_t *t = &track[s];
    if (t->acq_count == 0) continue;
    printf("det top: sector %d acquisition %s, rms %.4f T over %d instants, phase %.4f\n", s,
           t->learned ? "learned" : "first", sqrt(t->acq_square / t->acq_count), t->acq_count,
           phase_at(channel_phase, channel_offset, wrc_channel_sector(channel, s)->start_bit));
  }
  printf("det top: timing error at preamble bit 80 at most %.4f T over %d sectors\n", bit80_worst, bit80_sectors);
  printf("det top: tracking rms timing error %.4f T (mean %+.4f T) over %llu instants\n",
         wrc_stat_rms(&track_error), wrc_stat_mean(&track_error), (unsigned long long)track_error.count);
  int slipped = 0;
  for (int s = 0; s < sectors; s++) slipped += track[s].slips > 0;
  printf("det top: %llu cycle slips after acquisition, in %d sectors\n", (unsigned long long)slips, slipped);
  if (e2e) {
    printf("det top: end to end, %d sectors from the sample-path model, %lld beats compared, %d mismatches\n",
           e2e_sectors, e2e_beats, e2e_failures);
    if (e2e_beats == 0) fail("end to end, no beat compared");
  }
  if (option.watch_taps) {
    /* sampling phase of every sector that tracked */
    int phase_sectors = 0;
    int phase_worst = -1;
    double phase_low = 0.0;
    double phase_high = 0.0;
    for (int s = 0; s < sectors; s++) {
      if (track[s].phase_count == 0) continue;
      double phase = track[s].phase_sum / (double)track[s].phase_count;
      if (phase_sectors++ == 0) phase_low = phase_high = phase;
      if (phase < phase_low) phase_low = phase;
      if (phase > phase_high) phase_high = phase;
      if (phase_worst < 0 || fabs(phase) > fabs(track[phase_worst].phase_sum / (double)track[phase_worst].phase_count))
        phase_worst = s;
    }
    printf("det top: zone 0 2T phase delay %.4f samples programmed, %.4f to %.4f over %d reads, largest move %.4f "
           "after sector %d (bound %.4f); energy centroid moved at most %.4f taps\n",
           zone_watch.start, zone_watch.low, zone_watch.high, zone_watch.samples, zone_watch.worst,
           zone_watch.worst_sector, option.delay_bound, zone_watch.centroid_worst);
    printf("det top: sector mean timing error %+.4f T to %+.4f T over %d sectors (bound %.4f)\n", phase_low,
           phase_high, phase_sectors, option.phase_bound);
    printf("det top: %d live-bank reads differ from the register model%s\n", zone_watch.mismatches,
           e2e_regs ? "" : " (not compared, the end-to-end model is off)");
    if (zone_watch.samples == 0) fail("the zone taps were never read");
    if (phase_sectors == 0) fail("no sector gave a tracking instant");
    if (option.delay_bound <= 0.0 || option.phase_bound <= 0.0) fail("no bound given for the tap delay or the phase");
    if (zone_watch.worst > option.delay_bound) {
      snprintf(text, sizeof(text), "2T phase delay of the taps moved %.4f samples after sector %d, bound %.4f",
               zone_watch.worst, zone_watch.worst_sector, option.delay_bound);
      fail(text);
    }
    if (phase_worst >= 0 && (fabs(phase_low) > option.phase_bound || fabs(phase_high) > option.phase_bound)) {
      snprintf(text, sizeof(text), "sector mean timing error reached %+.4f T in sector %d, bound %.4f",
               track[phase_worst].phase_sum / (double)track[phase_worst].phase_count, phase_worst,
               option.phase_bound);
      fail(text);
    }
  }
  if (ber_max > 0.0 && !(wrc_ber_value(&ber) <= ber_max)) {
    snprintf(text, sizeof(text), "raw ber %.3e above the %.1e this run allows", wrc_ber_value(&ber), ber_max);
    fail(text);
  }
  if (expect_overflow && flagged + dropped == 0) fail("the stalled sink caused no overflow");
  if (option.max_slips >= 0 && (long long)slips > option.max_slips) {
    snprintf(text, sizeof(text), "%llu cycle slips, at most %lld allowed", (unsigned long long)slips,
             option.max_slips);
    fail(text);
  }

  /* an aborted packet holds at least every bit whose cell ended before the fall */
  for (int s = 0; s < sectors; s++) {
    const wrc_sector_t *sec = wrc_channel_sector(channel, s);
    const sector_track_t *t = &track[s];
    if (!sec->dropped || sec->drop_bit <= 0 || sec->drop_bit >= sec->cw_len || !t->closed || t->beats_seen == 0)
      continue;
    int keep = t->seen[t->beats_seen - 1].tkeep;
    int bits = 4 * (t->beats_seen - 1) + (keep & 1) + (keep >> 1 & 1) + (keep >> 2 & 1) + (keep >> 3 & 1);
    if (bits < sec->drop_bit) {
      snprintf(text, sizeof(text), "sector %d: gate fell at codeword bit %d, packet holds %d bits", s,
               sec->drop_bit, bits);
      fail(text);
    } else if (verbose) {
      printf("det top: sector %d: gate fell at codeword bit %d, packet holds %d bits\n", s, sec->drop_bit, bits);
    }
  }
  if (latency_limit > 0.0) {
    if (latency.count == 0) fail("no latency measured");
    if (latency.max_abs > latency_limit) fail("latency above the limit");
  }
  return failures;
}

double tgt_metric(int which) {
  switch (which) {
    case 0: return wrc_ber_value(&ber);
    case 1: return wrc_mi_value(&mi);
    case 2: return wrc_stat_rms(&acq_error);
    case 3: return (double)slips;
    case 4: return latency.max_abs;
    case 5: return wrc_stat_rms(&acq_first);
    case 6: return wrc_stat_rms(&acq_learned);
    case 7: return bit80_worst;
    default: return NAN;
  }
}
