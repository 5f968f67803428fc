#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "afe.h"
#include "channel.h"
#include "wrc_model.h"

#define REPORT_LIMIT 12
#define MAX_SECTORS 4096

enum { S_AFE, S_FE, S_TR, S_EQ, S_REC, S_AL, S_FR, S_APB, S_COUNT };

/* mode a: each unit on the rtl's own input stream; mode b: the closed loop from the channel alone */
enum { MODE_UNIT, MODE_LOOP, MODES };

static const char *const stream_names[S_COUNT] = {"afe", "fe", "tr", "eq", "rec", "al", "fr", "apb"};
static const char *const mode_names[MODES] = {"unit", "loop"};

typedef struct {
  int64_t words;
  int64_t compared;
  int64_t mismatches;
  int64_t marked;           /* fe_ words that the design marked with fe_afe_step */
} stream_stat_t;

/* one sector as the rtl framer sent it */
typedef struct {
  int seq;
  int tag;
  int words;
  int aborted;
  int closed;
  int length;               /* L of fr_desc, which the stream comparison holds to the framer model */
  int end_count;            /* tr_count of the group that held the last codeword bit */
} fr_seen_t;

/* eq_count of the group of each sector sample, per seq */
#define TR_MAP_SAMPLES 40000
#define FIR_HISTORY 64

typedef struct {
  uint8_t count[TR_MAP_SAMPLES];
  int samples;
} tr_map_t;

typedef struct {
  int tag;
  int beats;
  int last_keep;
  int user;
} packet_t;

static struct {
  int started;
  int64_t cycle;
  int known;
  wrc_settings_t settings;

  wrc_fe_model_t *fe;
  wrc_tr_model_t *tr;
  wrc_al_model_t *al;
  wrc_eq_model_t *eq;
  wrc_fr_model_t *fr;
  wrc_sp_t *loop;
  wrc_regs_model_t *regs;
  int mode;
  stream_stat_t stat[MODES][S_COUNT];

  fr_seen_t fr_seen[MAX_SECTORS];
  int fr_count;
  int fr_open;

  int tr_tag_words[256];    /* unit-mode tr_ words off the model, by the tag in their sideband */

  tr_map_t tr_map[8];
  int tr_seq;
  int end_counts[6];

  packet_t packets[MAX_SECTORS];
  int packet_count;
  int packet_beats;
  int packet_open;

  /* static filter check on the design's own tr_ stream */
  int fir_check;
  int64_t fir_position;
  int fir_x[FIR_HISTORY];
  int fir_erased[FIR_HISTORY];
  int fir_taps[WRC_EQ_TAPS];
  int fir_ready;
  int64_t fir_pending[16];  /* first output position of the tr_ word of each cycle, -1 for none */
  int fir_count[16];
  int fir_sets[16][WRC_EQ_TAPS];
  int64_t fir_compared;
  int64_t fir_mismatches;
  int64_t fir_sectors;
} top;

extern wrc_channel_t *sp_channel_handle(void);
extern void rp_table_take(int tag, int zone, const wrc_ns_coef_t *at_sos, const wrc_ns_coef_t *at_take);
extern const wrc_channel_cycle_t *sp_channel_last(void);
extern int sp_sector_count(void);
extern int sp_sector_field(int index, const char *field);
extern double sp_sector_phase(int index);
extern double sp_sector_phase_wanted(int index);
extern double sp_channel_offset(void);
extern double sp_channel_lsb_per_unit(void);
extern void wrc_noise_top_begin(void);
extern void wrc_noise_top_cycle(int reset, const wrc_sp_t *sp, const wrc_sp_cycle_t *loop,
                                const wrc_word_t *fe_rtl, int vga, int offset, const wrc_settings_t *settings,
                                wrc_regs_in_t *events);
extern void wrc_noise_top_beat(int data, int keep, int last, int user);
extern int wrc_noise_top_end(void);
extern int wrc_noise_expect_none(int tag);
extern void sp_hold_read(int64_t cycle, int addr, uint32_t value);
extern int sp_hold_report(void);
extern void sp_gate_port(int read_gate, int tag);
extern void sp_fe_marks(int rst_n, int fe_valid, int fe_sb);
extern int sp_gate_report(void);

/* SOS words on the design's fr_ whose table set the detector bank has yet to take */
#define TABLE_DELAY 2
#define TABLE_QUEUE 4
static struct {
  int64_t due[TABLE_QUEUE];
  int tag[TABLE_QUEUE];
  int zone[TABLE_QUEUE];
  wrc_ns_coef_t at_sos[TABLE_QUEUE];
  int head;
  int tail;
} table;

int sp_top_begin(int fir_check) {
  memset(&top, 0, sizeof(top));
  memset(&table, 0, sizeof(table));
  top.fir_check = fir_check;
  for (int i = 0; i < 16; i++) {
    top.fir_pending[i] = -1;
  }
  for (int i = 0; i < FIR_HISTORY; i++) {
    top.fir_erased[i] = 1;
  }
  wrc_settings_reset(&top.settings);
  top.fe = wrc_fe_new();
  top.tr = wrc_tr_new();
  top.al = wrc_al_new();
  top.eq = wrc_eq_new();
  top.fr = wrc_fr_new();
  top.loop = wrc_sp_new(sp_channel_lsb_per_unit());
  top.regs = wrc_regs_new();
  top.fr_open = -1;
  top.started = top.fe && top.tr && top.al && top.eq && top.fr && top.loop && top.regs;
  wrc_noise_top_begin();
  return top.started ? 0 : -1;
}

static void report(int stream, const char *field, int lane, long long expected, long long seen) {
  stream_stat_t *stat = &top.stat[top.mode][stream];
  stat->mismatches++;
  if (stat->mismatches <= REPORT_LIMIT) {
    printf("MISMATCH %s %s cycle %lld %s", mode_names[top.mode], stream_names[stream], (long long)top.cycle,
           field);
    if (lane >= 0) {
      printf(" lane %d", lane);
    }
    printf(": expected %lld, seen %lld\n", expected, seen);
  }
}

static void check(int stream, const char *field, int lane, long long expected, long long seen) {
  top.stat[top.mode][stream].compared++;
  if (expected != seen) {
    report(stream, field, lane, expected, seen);
  }
}

enum { F_ERASE = 1, F_DEC = 2, F_DESC = 4, F_COUNT = 8, F_TRACK = 16, F_STEP = 32 };

static void compare_word(int stream, const wrc_word_t *model, const wrc_word_t *rtl, int fields) {
  check(stream, "valid", -1, model->valid, rtl->valid);
  if (!model->valid || !rtl->valid) {
    return;
  }
  top.stat[top.mode][stream].words++;
  int lanes = WRC_LANES;
  if (fields & F_COUNT) {
    check(stream, "count", -1, model->count, rtl->count);
    lanes = WRC_TR_LANES;
  }
  for (int i = 0; i < lanes; i++) {
    int used = !(fields & F_COUNT) || i < model->count;
    if (fields & F_ERASE) {
      check(stream, "erase", i, used ? model->erase[i] : 0, rtl->erase[i]);
    }
    if (!(fields & F_ERASE) || !used || !model->erase[i]) {
      check(stream, "data", i, used ? model->data[i] : 0, rtl->data[i]);
    }
    if (fields & F_DEC) {
      check(stream, "dec", i, used ? model->dec[i] : 0, rtl->dec[i]);
    }
    if (fields & F_TRACK) {
      check(stream, "track", i, used ? model->track[i] : 0, rtl->track[i]);
    }
  }
  check(stream, "sb", -1, model->sb, rtl->sb);
  if (fields & F_STEP) {
    check(stream, "afe_step", -1, model->afe_step, rtl->afe_step);
    top.stat[top.mode][stream].marked += rtl->afe_step != 0;
  }
  if (fields & F_DESC) {
    check(stream, "desc", -1, (long long)model->desc, (long long)rtl->desc);
  }
}

/* te_ and dd_ records of one cycle */
static void compare_records(const wrc_eq_out_t *model, const wrc_te_t *te, const wrc_dd_t *dd) {
  check(S_REC, "te_valid", -1, model->te.valid, te->valid);
  check(S_REC, "dd_valid", -1, model->dd.valid, dd->valid);
  if (model->te.valid && te->valid) {
    top.stat[top.mode][S_REC].words++;
    check(S_REC, "te_seq", -1, model->te.seq, te->seq);
    check(S_REC, "te_error", -1, model->te.error, te->error);
    check(S_REC, "te_count", -1, model->te.count, te->count);
  }
  if (model->dd.valid && dd->valid) {
    check(S_REC, "dd_seq", -1, model->dd.seq, dd->seq);
    check(S_REC, "dd_dc_error", -1, model->dd.dc_error, dd->dc_error);
    check(S_REC, "dd_agc_error", -1, model->dd.agc_error, dd->agc_error);
  }
}

static void unpack(wrc_word_t *word, int valid, long long data, int lanes, int erase, int sb, long long desc) {
  memset(word, 0, sizeof(*word));
  word->valid = valid;
  word->count = lanes;
  wrc_unpack_lanes((uint64_t)data, lanes, 8, word->data);
  for (int i = 0; i < lanes; i++) {
    word->erase[i] = (erase >> i) & 1;
  }
  word->sb = (uint32_t)sb;
  word->desc = (uint64_t)desc;
}

static void track_eq(const wrc_word_t *rtl) {
  if (!rtl->valid) {
    return;
  }
  if (wrc_sb_flag(rtl->sb, WRC_SB_SOS)) {
    top.tr_seq = wrc_sb_seq(rtl->sb);
    top.tr_map[top.tr_seq].samples = 0;
  }
  tr_map_t *map = &top.tr_map[top.tr_seq & 7];
  for (int j = 0; j < rtl->count && map->samples < TR_MAP_SAMPLES; j++) {
    map->count[map->samples++] = (uint8_t)rtl->count;
  }
}

/*
 * The last codeword bit sits at framer position c0 + L - 1, which the
 * aligner took as sector sample K + c0 + L - 1 counted from lane 0 of the
 * sos group on eq_; its group is the one the aligner packed it from.
 */
static int end_group_count(int seq, int c0, int length) {
  int keep = top.settings.al_skip < WRC_AL_MIN_SKIP ? WRC_AL_MIN_SKIP : top.settings.al_skip;
  int sample = keep + c0 + length - 1;
  const tr_map_t *map = &top.tr_map[seq & 7];
  return sample >= 0 && sample < map->samples ? map->count[sample] : 0;
}

/*
 * Sector spacing at the framer: the cycle of the al_ word that holds the
 * next sector's bit 0 against the cycle of the previous sector's last fr_
 * word, and the cycles between successive fr_ SOS words.
 */
static struct {
  int al_seq;
  int al_words;
  int bit0_seen;
  int fr_busy;
  int fr_sectors;
  int64_t fr_end;
  int64_t fr_sos;
  int pairs;
  int64_t least;
  int least_tag;
  int late;
  int64_t sos_least;
  int want;
  int want_sos;
  int pool_tag;
  int pool_events;
  int pool_other;
  uint32_t irq_raw;
  uint32_t drop_tags;
  int status_reads;
} spacing = {.want = -1, .want_sos = -1, .pool_tag = -1, .least = INT64_MAX, .sos_least = INT64_MAX};

void sp_top_spacing_expect(int cycles, int sos_cycles) {
  spacing.want = cycles;
  spacing.want_sos = sos_cycles;
}
void sp_top_pool_expect(int tag) { spacing.pool_tag = tag; }

/* channel sector whose line packet must lose beats in the line FIFO, -1 for none */
static int overflow_sector = -1;
void sp_top_overflow_expect(int sector) { overflow_sector = sector; }

/* with +llr_loss=1 a codeword may lose beats under the overflow flag or be dropped whole with its tag reported */
static struct {
  int allowed;
  int flagged;
  int dropped;
  uint8_t tag[256];
} llr_loss;

void sp_top_llr_loss(int allowed) { llr_loss.allowed = allowed; }

void sp_top_llr_drop(int rst_n, int valid, int tag) {
  if (rst_n && valid) llr_loss.tag[tag & 255] = 1;
}

void sp_top_pool_event(int rst_n, int valid, int tag) {
  if (!rst_n || !valid) return;
  printf("pool: cycle %lld: POOL_EXHAUSTED for tag %d\n", (long long)top.cycle, tag);
  if (tag == spacing.pool_tag) spacing.pool_events++;
  else spacing.pool_other++;
}

static void spacing_al(const wrc_word_t *al) {
  if (!al->valid) return;
  if (wrc_sb_flag(al->sb, WRC_SB_SOS)) {
    spacing.al_seq = wrc_sb_seq(al->sb);
    spacing.al_words = 0;
    spacing.bit0_seen = 0;
  }
  int seq;
  int c0 = wrc_fr_last_start(top.fr, &seq);
  if (!spacing.bit0_seen && seq == spacing.al_seq && c0 >= 0 && c0 < 4 * (spacing.al_words + 1)) {
    spacing.bit0_seen = 1;
    if (spacing.fr_busy) {
      spacing.late++;
      printf("spacing: cycle %lld: bit 0 of the sector of tag %d arrived while the previous sector was still sent\n",
             (long long)top.cycle, wrc_sb_tag(al->sb));
    } else if (spacing.fr_sectors > 0) {
      spacing.pairs++;
      if (top.cycle - spacing.fr_end < spacing.least) {
        spacing.least = top.cycle - spacing.fr_end;
        spacing.least_tag = wrc_sb_tag(al->sb);
      }
    }
  }
  spacing.al_words++;
}

static void spacing_fr(const wrc_word_t *fr) {
  if (!fr->valid) return;
  if (wrc_sb_flag(fr->sb, WRC_SB_SOS)) {
    printf("spacing: cycle %lld: fr_ SOS of tag %d\n", (long long)top.cycle, wrc_sb_tag(fr->sb));
    if (spacing.fr_sectors > 0 && top.cycle - spacing.fr_sos < spacing.sos_least)
      spacing.sos_least = top.cycle - spacing.fr_sos;
    spacing.fr_sos = top.cycle;
    spacing.fr_sectors++;
    spacing.fr_busy = 1;
  }
  if (wrc_sb_flag(fr->sb, WRC_SB_EOS)) {
    spacing.fr_busy = 0;
    spacing.fr_end = top.cycle;
  }
}

static int spacing_report(void) {
  int bad = 0;
  if (spacing.pairs)
    printf("spacing: %d sector pairs at the framer, the next bit 0 at least %lld cycles after the previous sector's "
           "last fr_ word (tag %d), fr_ SOS words at least %lld cycles apart\n",
           spacing.pairs, (long long)spacing.least, spacing.least_tag, (long long)spacing.sos_least);
  if (spacing.late) {
    printf("spacing: %d sectors whose bit 0 arrived before the previous sector's last fr_ word\n", spacing.late);
    if (spacing.want >= 0) bad++;
  }
  if (spacing.want >= 0 && (spacing.pairs == 0 || spacing.least != spacing.want)) {
    printf("SPACING: the case aims at %d cycles from the last fr_ word to the next bit 0, the run reached %lld\n",
           spacing.want, spacing.pairs ? (long long)spacing.least : -1LL);
    bad++;
  }
  if (spacing.want_sos >= 0 && (spacing.fr_sectors < 2 || spacing.sos_least != spacing.want_sos)) {
    printf("SPACING: the case aims at fr_ SOS words %d cycles apart, the run reached %lld\n", spacing.want_sos,
           spacing.fr_sectors < 2 ? -1LL : (long long)spacing.sos_least);
    bad++;
  }
  if (spacing.pool_tag >= 0) {
    printf("pool: %d POOL_EXHAUSTED events for tag %d, %d for other tags; IRQ_RAW 0x%08x and DROP_TAGS 0x%08x "
           "at the last of %d reads\n",
           spacing.pool_events, spacing.pool_tag, spacing.pool_other, spacing.irq_raw, spacing.drop_tags,
           spacing.status_reads);
    int want_drop = spacing.pool_tag < 256;
    if (spacing.pool_other || spacing.pool_events != want_drop) bad++;
    if (spacing.status_reads == 0) {
      printf("POOL: IRQ_RAW and DROP_TAGS were never read\n");
      bad++;
    } else if (want_drop && (!(spacing.irq_raw >> 8 & 1) || (int)(spacing.drop_tags >> 8 & 0xff) != spacing.pool_tag)) {
      printf("POOL: POOL_EXHAUSTED not set or DROP_TAGS.POOL_TAG not %d\n", spacing.pool_tag);
      bad++;
    } else if (!want_drop && (spacing.irq_raw >> 8 & 1)) {
      printf("POOL: POOL_EXHAUSTED set with no sector dropped\n");
      bad++;
    }
  }
  return bad;
}

static void track_fr(const wrc_word_t *rtl) {
  if (!rtl->valid) {
    return;
  }
  if (wrc_sb_flag(rtl->sb, WRC_SB_SOS)) {
    if (top.fr_count < MAX_SECTORS) {
      top.fr_open = top.fr_count++;
      fr_seen_t *seen = &top.fr_seen[top.fr_open];
      memset(seen, 0, sizeof(*seen));
      seen->seq = wrc_sb_seq(rtl->sb);
      seen->tag = wrc_sb_tag(rtl->sb);
      seen->length = (int)(rtl->desc >> 16 & 0xffff);
    }
  }
  if (top.fr_open < 0) {
    return;
  }
  fr_seen_t *seen = &top.fr_seen[top.fr_open];
  seen->words++;
  if (wrc_sb_flag(rtl->sb, WRC_SB_EOS)) {
    seen->closed = 1;
    seen->aborted = wrc_sb_flag(rtl->sb, WRC_SB_ABORT);
    top.fr_open = -1;
    int seq;
    int c0 = wrc_fr_last_start(top.fr, &seq);
    if (!seen->aborted && c0 >= 0 && seq == seen->seq) {
      seen->end_count = end_group_count(seq, c0, seen->length);
      top.end_counts[seen->end_count % 6]++;
    }
  }
}

/*
 * The static filter of the committed taps, on the design's own tr_ stream:
 * lane i of the eq_ word that matches a tr_ word starting at sample P holds
 * the filter output of sample P + i - 8. Only run while the adaptation is
 * frozen, where the two must agree bit for bit.
 */
static void fir_cycle(const wrc_word_t *tr, const wrc_word_t *eq, const wrc_settings_t *set, int reset) {
  int now = (int)(top.cycle & 15);
  int due = (int)((top.cycle - WRC_EQ_LATENCY) & 15);
  if (eq->valid && top.fir_pending[due] >= 0) {
    int64_t first = top.fir_pending[due];
    for (int i = 0; i < top.fir_count[due]; i++) {
      int64_t p = first + i;
      int span[WRC_EQ_TAPS];
      for (int j = 0; j < WRC_EQ_TAPS; j++) {
        span[j] = top.fir_x[(p + 8 - j) & (FIR_HISTORY - 1)];
      }
      int saturated;
      int y = top.fir_erased[p & (FIR_HISTORY - 1)] ? WRC_ERASED : wrc_eq_filter(top.fir_sets[due], span, &saturated);
      top.fir_compared++;
      if (y != eq->data[i]) {
        top.fir_mismatches++;
        if (top.fir_mismatches <= REPORT_LIMIT) {
          printf("MISMATCH static filter cycle %lld lane %d (sample %lld): filter %d, eq_data %d\n",
                 (long long)top.cycle, i, (long long)p, y, eq->data[i]);
        }
      }
    }
  }
  top.fir_pending[now] = -1;
  if (reset) {
    for (int i = 0; i < 16; i++) {
      top.fir_pending[i] = -1;
    }
    for (int i = 0; i < FIR_HISTORY; i++) {
      top.fir_erased[i] = 1;
      top.fir_x[i] = 0;
    }
    top.fir_ready = 0;
    return;
  }
  if (!tr->valid) {
    return;
  }
  if (wrc_sb_flag(tr->sb, WRC_SB_SOS)) {
    const wrc_eq_set_t *zone = &set->eq_zone[wrc_sb_zone(tr->sb)];
    memcpy(top.fir_taps, zone->taps, sizeof(top.fir_taps));
    top.fir_ready = 1;
    top.fir_sectors++;
  }
  for (int i = 0; i < tr->count && i < WRC_TR_LANES; i++) {
    int64_t n = top.fir_position + i;
    top.fir_x[n & (FIR_HISTORY - 1)] = tr->erase[i] ? 0 : tr->data[i];
    top.fir_erased[n & (FIR_HISTORY - 1)] = tr->erase[i] != 0;
  }
  if (top.fir_ready) {
    top.fir_pending[now] = top.fir_position - 8;
    top.fir_count[now] = tr->count;
    memcpy(top.fir_sets[now], top.fir_taps, sizeof(top.fir_taps));
  }
  top.fir_position += tr->count;
}

/*
 * First reads whose VGA_INIT the testbench sets below the held code. The n-th
 * sector start of the closed-loop model is case sector n, its fit and the
 * AFE mismatches up to the next start belong to it, and so does a read of
 * TR_LAST_FIT before the next start.
 */
#define FIRST_READ_MAX 256
#define FIRST_READ_COMMIT 6

typedef struct {
  int taken;
  int held;
  int vga_init;
  int before_commit;
  int after_commit;
  int fits;
  int fit;
  int reads;
  uint32_t read;
  long long afe_mismatches;
  double square;
  int instants;
} first_read_sector_t;

static struct {
  double limit;
  int vga_code;             /* closed-loop model's vga code in the last cycle */
  int starts;
  int64_t commit_cycle;
  first_read_sector_t sector[FIRST_READ_MAX];
} first_read = {.limit = -1.0, .commit_cycle = -1};

void sp_top_first_read_limit(double limit) { first_read.limit = limit; }

/* the code that the model holds now becomes the sector's held code; returns its VGA_INIT */
int sp_top_first_read_take(int sector, int below) {
  if (sector < 0 || sector >= FIRST_READ_MAX) return -1;
  first_read_sector_t *r = &first_read.sector[sector];
  r->taken = 1;
  r->held = first_read.vga_code;
  r->vga_init = first_read.vga_code - below;
  return r->vga_init;
}

static first_read_sector_t *first_read_current(void) {
  int n = first_read.starts - 1;
  return n >= 0 && n < FIRST_READ_MAX ? &first_read.sector[n] : NULL;
}

static void first_read_cycle(int reset, const wrc_sp_cycle_t *loop, long long afe_mismatches, const wrc_apb_t *access,
                             int pready, int pslverr, int prdata) {
  if (reset) return;
  first_read.vga_code = loop->fe.vga_code;
  if (loop->fe.sos_pulse) {
    first_read.starts++;
    first_read.commit_cycle = top.cycle + FIRST_READ_COMMIT;
    if (first_read_current()) first_read_current()->before_commit = loop->fe.vga_code;
  }
  first_read_sector_t *r = first_read_current();
  if (!r) return;
  if (top.cycle == first_read.commit_cycle) r->after_commit = loop->fe.vga_code;
  if (loop->tr.fit_valid) {
    r->fits++;
    r->fit = loop->tr.fit_freq;
  }
  r->afe_mismatches += afe_mismatches;
  if (access->valid && !access->write && pready && !pslverr && access->addr == 0x1c0) {
    r->reads++;
    r->read = (uint32_t)prdata;
  }
}

static void first_read_instant(int sector, double error) {
  if (sector < 0 || sector >= FIRST_READ_MAX) return;
  first_read.sector[sector].square += error * error;
  first_read.sector[sector].instants++;
}

static int first_read_report(void) {
  int bad = 0;
  int measured = 0;
  int failed = 0;
  double worst = 0.0;
  int worst_sector = -1;
  for (int i = 0; i < sp_sector_count() && i < FIRST_READ_MAX; i++) {
    const first_read_sector_t *r = &first_read.sector[i];
    if (!sp_sector_field(i, "measure")) continue;
    measured++;
    double phase = sp_sector_phase(i);
    double wanted = sp_sector_phase_wanted(i);
    double rms = r->instants ? sqrt(r->square / r->instants) : 0.0;
    uint32_t expected = ((uint32_t)r->fit & 0xffffu) | 1u << 31;
    char why[512] = "";
    size_t used = 0;
#define WHY(...) used += (size_t)snprintf(why + used, used < sizeof(why) ? sizeof(why) - used : 0, __VA_ARGS__)
    if (!r->taken) WHY(", no held code taken before the sector");
    else if (r->before_commit != r->held) WHY(", the code moved from %d to %d before the commit", r->held, r->before_commit);
    if (r->taken && r->after_commit != r->vga_init)
      WHY(", code %d after the commit, not VGA_INIT %d", r->after_commit, r->vga_init);
    if (wanted >= 0.0 && fabs(remainder(phase - wanted, 1.0)) > 0.002)
      WHY(", the sector starts at phase %.4f, the case wants %.4f", phase, wanted);
    if (r->fits != 1) WHY(", %d fits from the model, one expected", r->fits);
    if (r->reads == 0) WHY(", TR_LAST_FIT not read");
    else if (r->fits == 1 && r->read != expected)
      WHY(", TR_LAST_FIT read 0x%08x, the model's fit gives 0x%08x", r->read, expected);
    if (r->afe_mismatches) WHY(", %lld AFE code mismatches", r->afe_mismatches);
    if (r->instants == 0) WHY(", no instant near preamble bits 80 to 95");
    else if (!(rms < first_read.limit)) WHY(", rms not below %.4f T", first_read.limit);
#undef WHY
    /* shown next to the nearest sixteenth, so that a phase just below 1 reads as just below 0 */
    double shown = phase - floor(phase + 1.0 / 32.0);
    int k = (int)lround(shown * 16.0);
    printf("%s: offset %+.2f %% phase %d/16 (%.4f) VGA_INIT %d held %d TR_LAST_FIT %d rms %.4f T (sector %d, %d "
           "instants)%s\n",
           why[0] ? "ACQUISITION" : "acquisition", 100.0 * sp_channel_offset(), k, shown, r->vga_init, r->held,
           (int16_t)(r->read & 0xffffu), rms, i, r->instants, why);
    if (why[0]) {
      failed++;
      bad++;
    }
    if (rms >= worst) {
      worst = rms;
      worst_sector = i;
    }
  }
  if (measured) {
    printf("acquisition: %d first reads, %d failing, worst rms %.4f T in sector %d\n", measured, failed, worst,
           worst_sector);
  }
  if (measured && !(first_read.limit > 0.0)) {
    printf("ACQUISITION: no rms limit given (+acq_limit)\n");
    bad++;
  }
  return bad;
}

/*
 * Called at each clock edge with the inputs and outputs of the cycle that
 * ends there. Each unit model runs on the rtl's own input stream of that
 * unit, so a mismatch points at one unit.
 */
/* cycle slips of the design's interpolation instants, against the channel's sample times */
static struct {
  double *time;
  int64_t words;
  int64_t alloc;
  int64_t tr_words;
  int64_t bit_last[256];
  long long slips;
  long long instants;
  long long limit;
  int first_tag;
  int64_t first_bit;
  double square;
  long long acquired;
} slip = {.limit = -1, .first_tag = -1};

void sp_top_slip_limit(int limit) { slip.limit = limit; }

/* sample times of every adc word that the design takes, in order */
static void slip_word(int reset, const double *time) {
  if (reset) {
    slip.words = 0;
    slip.tr_words = 0;
    for (int i = 0; i < 256; i++) slip.bit_last[i] = -1;
    return;
  }
  if (!time) return;
  if (slip.words == slip.alloc) {
    slip.alloc = slip.alloc ? 2 * slip.alloc : 65536;
    slip.time = realloc(slip.time, (size_t)slip.alloc * 4 * sizeof(double));
  }
  memcpy(&slip.time[slip.words * 4], time, 4 * sizeof(double));
  slip.words++;
}

/* the k-th tr_ word interpolates within the k-th adc word the design took */
void sp_top_instants(int rst_n, int tr_valid, int count, int index, long long mu, int sb) {
  wrc_channel_t *ch = sp_channel_handle();
  if (!rst_n || !tr_valid || !ch) return;
  int64_t k = slip.tr_words++;
  if (k >= slip.words) return;
  int tag = (sb >> 14) & 0xff;
  const wrc_sector_t *sec = NULL;
  int sector = -1;
  for (int s = 0; s < wrc_channel_sector_count(ch) && !sec; s++)
    if (wrc_channel_sector(ch, s)->tag == tag) {
      sec = wrc_channel_sector(ch, s);
      sector = s;
    }
  if (!sec) return;
  double period = slip.time[k * 4 + 1] - slip.time[k * 4];
  for (int j = 0; j < (count & 7) && j < WRC_TR_LANES; j++) {
    int b = (index >> (3 * j)) & 7;
    if (b >= 4) b -= 8;
    double t = slip.time[k * 4] + (b + (double)((mu >> (8 * j)) & 0xff) / 256.0) * period;
    double nearest = floor(t + 0.5);
    if (nearest >= sec->start_bit + 80 && nearest <= sec->start_bit + 95) {
      slip.square += (t - nearest) * (t - nearest);
      slip.acquired++;
      first_read_instant(sector, t - nearest);
    }
    if (nearest <= sec->start_bit + 96 || nearest >= sec->gate_fall_time) continue;
    slip.instants++;
    int64_t *bit_last = &slip.bit_last[tag];
    if (*bit_last >= 0 && (int64_t)nearest != *bit_last + 1) {
      if (slip.slips++ == 0) {
        slip.first_tag = tag;
        slip.first_bit = (int64_t)nearest - sec->cw_bit;
      }
    }
    *bit_last = (int64_t)nearest;
  }
}

static int slip_report(void) {
  if (slip.limit < 0) return 0;
  printf("slips: %lld cycle slips over %lld instants after preamble bit 96 (at most %lld allowed), "
         "acquisition rms %.4f T over %lld instants\n",
         slip.slips, slip.instants, slip.limit, slip.acquired ? sqrt(slip.square / slip.acquired) : 0.0,
         slip.acquired);
  if (slip.slips) printf("slips: the first in the sector of tag %d, codeword bit %lld\n", slip.first_tag,
                         (long long)slip.first_bit);
  if (slip.instants == 0) {
    printf("slips: no instant checked\n");
    return 1;
  }
  return slip.slips > slip.limit;
}

void sp_top_cycle(int rst_n, int adc_valid, int adc_data, int read_gate, int sector_tag, int sector_zone,
                  int vga_code, int offset_code, int fe_valid, int fe_data, int fe_erase, int fe_sb,
                  int fe_afe_step, int tr_valid, int tr_count, long long tr_data, int tr_erase, int tr_track,
                  int tr_sb, int eq_valid, int eq_count, long long eq_data, int eq_dec, int eq_sb, long long eq_desc,
                  int te_valid, int te_seq, int te_error, int te_count, int dd_valid, int dd_seq, int dd_dc_error,
                  int dd_agc_error, int al_valid, int al_data, int al_dec, int al_sb, long long al_desc,
                  int fr_valid, int fr_data, int fr_sb, long long fr_desc, int psel, int penable, int pwrite,
                  int paddr, int pwdata, int pstrb, int pready, int prdata, int pslverr, int irq) {
  if (!top.started) {
    return;
  }
  wrc_word_t fe_rtl, tr_rtl, eq_rtl, al_rtl, fr_rtl;
  unpack(&fe_rtl, fe_valid, (unsigned)fe_data, WRC_LANES, fe_erase, fe_sb, 0);
  fe_rtl.afe_step = fe_afe_step & 1;
  unpack(&tr_rtl, tr_valid, tr_data, WRC_TR_LANES, tr_erase, tr_sb, 0);
  tr_rtl.count = tr_count;
  unpack(&eq_rtl, eq_valid, eq_data, WRC_TR_LANES, 0, eq_sb, eq_desc);
  eq_rtl.count = eq_count;
  unpack(&al_rtl, al_valid, (unsigned)al_data, WRC_LANES, 0, al_sb, al_desc);
  for (int i = 0; i < WRC_TR_LANES; i++) {
    tr_rtl.track[i] = (tr_track >> i) & 1;
    eq_rtl.dec[i] = (eq_dec >> i) & 1;
    al_rtl.dec[i] = i < WRC_LANES ? (al_dec >> i) & 1 : 0;
  }
  unpack(&fr_rtl, fr_valid, (unsigned)fr_data, WRC_LANES, 0, fr_sb, fr_desc);
  wrc_te_t te_rtl = {te_valid, te_seq & 7, wrc_signed((uint32_t)te_error, 24), te_count & 7};
  wrc_dd_t dd_rtl = {dd_valid, dd_seq & 7, wrc_signed((uint32_t)dd_dc_error, 13), wrc_signed((uint32_t)dd_agc_error, 13)};

  int reset = !rst_n;
  wrc_adc_in_t adc;
  adc.adc_valid = adc_valid;
  wrc_unpack_lanes((uint32_t)adc_data, WRC_LANES, 6, adc.adc);
  adc.read_gate = read_gate;
  adc.tag = sector_tag;
  adc.zone = sector_zone;

  sp_gate_port(read_gate, sector_tag);
  sp_fe_marks(rst_n, fe_valid, fe_sb);

  /* settings of this cycle from the register model */
  wrc_regs_settings(top.regs, &top.settings);
  const wrc_settings_t *set = &top.settings;

  /* table sets taken this cycle, with the zone fields of this cycle */
  if (reset) {
    table.head = table.tail;
  } else {
    for (; table.head < table.tail && table.due[table.head % TABLE_QUEUE] == top.cycle; table.head++) {
      int k = table.head % TABLE_QUEUE;
      rp_table_take(table.tag[k], table.zone[k], &table.at_sos[k], &set->np_zone[table.zone[k]]);
    }
    if (fr_rtl.valid && wrc_sb_flag(fr_rtl.sb, WRC_SB_SOS) && table.tail - table.head < TABLE_QUEUE) {
      int k = table.tail % TABLE_QUEUE;
      table.due[k] = top.cycle + TABLE_DELAY;
      table.tag[k] = wrc_sb_tag(fr_rtl.sb);
      table.zone[k] = wrc_sb_zone(fr_rtl.sb);
      table.at_sos[k] = set->np_zone[table.zone[k]];
      table.tail++;
    }
  }
  wrc_word_t idle;
  memset(&idle, 0, sizeof(idle));
  wrc_te_t no_te;
  memset(&no_te, 0, sizeof(no_te));

  /* mode a */
  wrc_fe_out_t fe_out;
  wrc_fe_step(top.fe, &adc, &dd_rtl, set->fe_zone, &set->fe, reset, &fe_out);
  wrc_tr_out_t tr_out;
  wrc_tr_step(top.tr, reset ? &idle : &fe_rtl, reset ? &no_te : &te_rtl, set->tr_zone, &set->tr, &tr_out);
  wrc_eq_out_t eq_out;
  wrc_eq_step(top.eq, reset ? &idle : &tr_rtl, set->eq_zone, &set->eq, &eq_out);
  wrc_al_out_t al_out;
  wrc_al_step(top.al, reset ? &idle : &eq_rtl, set->al_skip, &al_out);
  wrc_fr_out_t fr_out;
  wrc_fr_step(top.fr, reset ? &idle : &al_rtl, &set->fr, &fr_out);
  if (top.fir_check) {
    fir_cycle(&tr_rtl, &eq_rtl, set, reset);
  }

  /* mode b, on the channel samples behind this cycle's adc word */
  const wrc_channel_cycle_t *last = sp_channel_last();
  slip_word(reset, adc_valid && last ? last->time : NULL);
  double silent[WRC_LANES] = {0.0, 0.0, 0.0, 0.0};
  wrc_sp_cycle_t loop;
  wrc_sp_step(top.loop, last && adc_valid ? last->analog : silent, &adc, set, reset, &loop);

  /* registers, on the closed loop's events and records */
  int irq_known;
  int irq_model = wrc_regs_irq(top.regs, &irq_known);
  wrc_regs_in_t events;
  memset(&events, 0, sizeof(events));
  events.sos_pulse = loop.fe.sos_pulse;
  events.sos_zone = loop.fe.sos_zone;
  events.sos_seq = loop.fe.sos_seq;
  events.res_valid = loop.fr.res_valid;
  events.res_seq = loop.fr.res_seq;
  events.res_code = loop.fr.res_code;
  events.events = (uint32_t)loop.fr.evt_alternate << WRC_IRQ_ALTERNATE |
                  (uint32_t)loop.al.evt_overflow << WRC_IRQ_AL_OVERFLOW |
                  (uint32_t)loop.fe.evt_adc_gap << WRC_IRQ_ADC_GAP |
                  (uint32_t)loop.eq.saturation << WRC_IRQ_EQ_SATURATION |
                  (uint32_t)loop.tr.evt_freq_sat << WRC_IRQ_FREQ_SAT |
                  (uint32_t)loop.tr.evt_phase_sat << WRC_IRQ_PHASE_SAT |
                  (uint32_t)loop.tr.evt_fit_clamp << WRC_IRQ_TR_FIT_CLAMP |
                  (uint32_t)loop.tr.evt_wb_clamp << WRC_IRQ_TR_WB_CLAMP |
                  (uint32_t)loop.eq.adapt_limit << WRC_IRQ_EQ_ADAPT_LIMIT;
  events.fit_valid = loop.tr.fit_valid;
  events.fit_freq = loop.tr.fit_freq;
  events.fe = loop.fe.wb;
  events.tr = loop.tr.wb;
  events.eq = loop.eq.wb;
  wrc_noise_top_cycle(reset, top.loop, &loop, &fe_rtl, vga_code, wrc_signed((uint32_t)offset_code, 7), set,
                      &events);
  wrc_apb_t setup = {psel && !penable, pwrite, paddr & 0xfff, (uint32_t)pwdata, pstrb & 15, 0, 0, 0};
  wrc_apb_t access = {psel && penable, pwrite, paddr & 0xfff, (uint32_t)pwdata, pstrb & 15, 0, 0, 0};
  if (reset) {
    wrc_regs_reset(top.regs);
  } else {
    wrc_regs_step(top.regs, &setup, &access, &events);
  }

  if (!reset && access.valid && !access.write && pready && !pslverr) {
    sp_hold_read(top.cycle, access.addr, (uint32_t)prdata);
    if (access.addr == 0x100) spacing.irq_raw = (uint32_t)prdata;
    if (access.addr == 0x110) {
      spacing.drop_tags = (uint32_t)prdata;
      spacing.status_reads++;
    }
  }
  long long afe_before = top.stat[MODE_UNIT][S_AFE].mismatches + top.stat[MODE_LOOP][S_AFE].mismatches;
  if (top.known && !reset) {
    top.mode = MODE_LOOP;
    if (access.valid) {
      top.stat[MODE_LOOP][S_APB].words++;
      check(S_APB, "pready in the access phase", -1, 1, pready);
      check(S_APB, "pslverr", -1, access.error, pslverr);
      if (!access.write && !access.error) {
        char what[48];
        snprintf(what, sizeof(what), "prdata of 0x%03x", access.addr);
        check(S_APB, what, -1, access.rdata & ~access.unknown, (uint32_t)prdata & ~access.unknown);
      }
    }
    if (irq_known) {
      check(S_APB, "irq", -1, irq_model, irq);
    }
  }

  if (top.known) {
    top.mode = MODE_UNIT;
    check(S_AFE, "vga_code", -1, fe_out.vga_code, vga_code);
    check(S_AFE, "offset_code", -1, fe_out.offset_code, wrc_signed((uint32_t)offset_code, 7));
    compare_word(S_FE, &fe_out.word, &fe_rtl, F_ERASE | F_STEP);
    int64_t tr_before = top.stat[MODE_UNIT][S_TR].mismatches;
    compare_word(S_TR, &tr_out.word, &tr_rtl, F_ERASE | F_COUNT | F_TRACK);
    if (top.stat[MODE_UNIT][S_TR].mismatches > tr_before && tr_rtl.valid) {
      top.tr_tag_words[wrc_sb_tag(tr_rtl.sb) & 255]++;
    }
    compare_word(S_EQ, &eq_out.word, &eq_rtl, F_COUNT | F_DEC | F_DESC);
    compare_records(&eq_out, &te_rtl, &dd_rtl);
    compare_word(S_AL, &al_out.word, &al_rtl, F_DEC | F_DESC);
    compare_word(S_FR, &fr_out.word, &fr_rtl, F_DESC);

    top.mode = MODE_LOOP;
    check(S_AFE, "vga_code", -1, loop.fe.vga_code, vga_code);
    check(S_AFE, "offset_code", -1, loop.fe.offset_code, wrc_signed((uint32_t)offset_code, 7));
    compare_word(S_FE, &loop.fe.word, &fe_rtl, F_ERASE | F_STEP);
    compare_word(S_TR, &loop.tr.word, &tr_rtl, F_ERASE | F_COUNT | F_TRACK);
    compare_word(S_EQ, &loop.eq.word, &eq_rtl, F_COUNT | F_DEC | F_DESC);
    compare_records(&loop.eq, &te_rtl, &dd_rtl);
    compare_word(S_AL, &loop.al.word, &al_rtl, F_DEC | F_DESC);
    compare_word(S_FR, &loop.fr.word, &fr_rtl, F_DESC);
  }
  first_read_cycle(reset, &loop,
                   top.stat[MODE_UNIT][S_AFE].mismatches + top.stat[MODE_LOOP][S_AFE].mismatches - afe_before,
                   &access, pready, pslverr, prdata);
  if (top.known && !reset) {
    track_eq(&eq_rtl);
    track_fr(&fr_rtl);
    spacing_fr(&fr_rtl);
    spacing_al(&al_rtl);
  }

  if (reset) {
    wrc_tr_reset(top.tr);
    wrc_eq_reset(top.eq);
    wrc_al_reset(top.al);
    wrc_fr_reset(top.fr);
    top.known = 1;
    top.fr_open = -1;
    top.packet_open = 0;
    spacing.fr_busy = 0;
    spacing.fr_sectors = 0;
    spacing.al_seq = -1;
  }
  top.cycle++;
}

/* one accepted beat of m_axis_llr */
void sp_top_llr_beat(int data, int keep, int last, int user) {
  wrc_noise_top_beat(data, keep, last, user);
  if (!top.packet_open) {
    if (top.packet_count == MAX_SECTORS) {
      return;
    }
    top.packet_open = 1;
    top.packet_beats = 0;
  }
  top.packet_beats++;
  if (last) {
    packet_t *packet = &top.packets[top.packet_count++];
    packet->tag = user & 0xff;
    packet->beats = top.packet_beats;
    packet->last_keep = keep;
    packet->user = user;
    top.packet_open = 0;
  }
}

static int stream_summary(void) {
  int bad = 0;
  for (int tag = 0; tag < 256; tag++) {
    if (top.tr_tag_words[tag]) {
      printf("unit tr: %d words of tag %d off the model\n", top.tr_tag_words[tag], tag);
    }
  }
  for (int mode = 0; mode < MODES; mode++) {
    for (int s = 0; s < S_COUNT; s++) {
      if (mode == MODE_UNIT && s == S_APB) {
        continue;
      }
      const stream_stat_t *stat = &top.stat[mode][s];
      printf("%s %-3s: %lld words, %lld fields compared, %lld mismatches", mode_names[mode], stream_names[s],
             (long long)stat->words, (long long)stat->compared, (long long)stat->mismatches);
      if (s == S_FE) {
        printf(", %lld words with fe_afe_step", (long long)stat->marked);
      }
      printf("\n");
      if (stat->mismatches) {
        bad++;
      }
      if (s != S_AFE && s != S_APB && stat->words == 0) {
        printf("%s %s: no word was compared\n", mode_names[mode], stream_names[s]);
        bad++;
      }
    }
  }
  return bad;
}

enum { EXPECT_NONE, EXPECT_HIT, EXPECT_ABORT, EXPECT_UNSURE };

static int popcount(uint32_t x) {
  int n = 0;
  for (; x; x >>= 1) {
    n += (int)(x & 1);
  }
  return n;
}

/*
 * Expected outcome of a sector from the channel alone: the marks as written
 * against the thresholds, and where the gate fell. The flush, the padding and
 * the gate's cycle granularity bring about 4 to 16 more bits to the framer,
 * so the last bit of an aborted sector is held to five words around 8 bits
 * past the fall, and a fall within a few bits of bit 0 is not judged.
 */
static int expect_sector(const wrc_sector_t *sec, int length, int margin, int *last_bit) {
  if (wrc_noise_expect_none(sec->tag)) {
    return EXPECT_NONE;
  }
  const wrc_fr_cfg_t *fr = &top.settings.fr;
  int primary_errors = popcount(sec->primary_written ^ fr->primary_mark);
  int alternate_errors = popcount(sec->alternate_written ^ fr->alternate_mark);
  int primary = primary_errors <= fr->primary_threshold;
  int alternate = alternate_errors <= fr->alternate_threshold;

  /* a decision error in the mark can cross the threshold when the margin is small */
  if (margin > 0 && (abs(primary_errors - fr->primary_threshold) <= margin ||
                     (!primary && abs(alternate_errors - fr->alternate_threshold) <= margin))) {
    return EXPECT_UNSURE;
  }
  if (!primary && !alternate) {
    return EXPECT_NONE;
  }
  /* gate fall in codeword bits, whether dropped or at the end of the written sector */
  int fall = sec->dropped ? sec->drop_bit : sec->cw_len + WRC_TAIL_BITS;
  *last_bit = length + WRC_TAIL_BITS - 1;
  if (fall > *last_bit) {
    return EXPECT_HIT;
  }
  *last_bit = fall + 8;
  if (*last_bit < -12) {
    return EXPECT_NONE;
  }
  return *last_bit < 24 || *last_bit > length + WRC_TAIL_BITS - 24 ? EXPECT_UNSURE : EXPECT_ABORT;
}

/* the nth framer sector and packet with a tag, for cases that read a tag again */
static const fr_seen_t *find_fr(int tag, int nth) {
  for (int i = 0; i < top.fr_count; i++) {
    if (top.fr_seen[i].tag == tag && nth-- == 0) {
      return &top.fr_seen[i];
    }
  }
  return NULL;
}

static const packet_t *find_packet(int tag, int nth) {
  for (int i = 0; i < top.packet_count; i++) {
    if (top.packets[i].tag == tag && nth-- == 0) {
      return &top.packets[i];
    }
  }
  return NULL;
}

static int near(int seen, int expected, int slack) { return seen >= expected - slack && seen <= expected + slack; }

/* a channel sector with the framer sector that it matches and what is expected of it */
typedef struct {
  int kind;
  int nth;
  int length;
  int last_bit;
} sector_expect_t;

/*
 * The n-th sector of a tag with output matches the n-th framer sector of that
 * tag, and takes its codeword length from that sector's fr_desc, because
 * FR_LENGTH can change between sectors. A sector without framer output is
 * judged with the last setting.
 */
static void expect_sectors(wrc_channel_t *ch, int sectors, int margin, sector_expect_t *expect) {
  int fallback = wrc_fr_codeword_length(top.settings.fr.codeword_length);
  for (int i = 0; i < sectors; i++) {
    const wrc_sector_t *sec = wrc_channel_sector(ch, i);
    sector_expect_t *e = &expect[i];
    e->kind = EXPECT_NONE;
    e->nth = 0;
    e->length = fallback;
    e->last_bit = 0;
    for (int j = 0; j < i; j++) {
      e->nth += wrc_channel_sector(ch, j)->tag == sec->tag &&
                (expect[j].kind == EXPECT_HIT || expect[j].kind == EXPECT_ABORT);
    }
    if (sec->gate_fall_cycle < 0) {
      continue;
    }
    const fr_seen_t *seen = find_fr(sec->tag, e->nth);
    if (seen && seen->length > 0) {
      e->length = seen->length;
    }
    e->kind = expect_sector(sec, e->length, margin, &e->last_bit);
  }
}

static int sector_summary(int want_llr, int first_sector, int margin) {
  wrc_channel_t *ch = sp_channel_handle();
  int bad = 0;
  int sectors = ch ? wrc_channel_sector_count(ch) : 0;
  int checked[4] = {0, 0, 0, 0};
  int overflow_checked = 0;
  sector_expect_t *expect = calloc(sectors > 0 ? (size_t)sectors : 1, sizeof(*expect));
  if (!expect) {
    printf("sectors: out of memory\n");
    return 1;
  }
  expect_sectors(ch, sectors, margin, expect);
  for (int i = first_sector; i < sectors; i++) {
    const wrc_sector_t *sec = wrc_channel_sector(ch, i);
    if (sec->gate_fall_cycle < 0) {
      continue;
    }
    int kind = expect[i].kind;
    int nth = expect[i].nth;
    int length = expect[i].length;
    int last_bit = expect[i].last_bit;
    checked[kind]++;
    if (kind == EXPECT_UNSURE) {
      continue;
    }
    const fr_seen_t *seen = find_fr(sec->tag, nth);
    const packet_t *packet = find_packet(sec->tag, nth);
    int words = 9 + last_bit / 4;
    int slack = kind == EXPECT_ABORT ? 5 : 0;

    if (kind == EXPECT_NONE) {
      if (seen) {
        printf("SECTOR %d tag %d: framer sent %d words, expected none\n", i, sec->tag, seen->words);
        bad++;
      }
      if (want_llr && packet) {
        printf("SECTOR %d tag %d: packet of %d beats on m_axis_llr, expected none\n", i, sec->tag, packet->beats);
        bad++;
      }
      continue;
    }
    if (!seen) {
      printf("SECTOR %d tag %d: no framer output\n", i, sec->tag);
      bad++;
    } else if (!seen->closed || seen->aborted != (kind == EXPECT_ABORT) || !near(seen->words, words, slack)) {
      printf("SECTOR %d tag %d: framer sent %d words (closed %d, aborted %d), expected %d%s\n", i, sec->tag,
             seen->words, seen->closed, seen->aborted, words, kind == EXPECT_ABORT ? " within 5, aborted" : "");
      bad++;
    }
    if (!want_llr) {
      continue;
    }
    if (sec->tag == spacing.pool_tag) {
      if (packet) {
        printf("SECTOR %d tag %d: packet of %d beats on m_axis_llr, expected none after POOL_EXHAUSTED\n", i,
               sec->tag, packet->beats);
        bad++;
      }
      continue;
    }
    if (llr_loss.allowed && packet && llr_loss.tag[sec->tag]) {
      printf("SECTOR %d tag %d: packet of %d beats on m_axis_llr after the codeword was dropped\n", i, sec->tag,
             packet->beats);
      bad++;
      continue;
    }
    if (llr_loss.allowed && (packet ? packet->user >> WRC_TUSER_OVERFLOW & 1 : llr_loss.tag[sec->tag])) {
      llr_loss.flagged += packet != NULL;
      llr_loss.dropped += packet == NULL;
      continue;
    }
    int data_bits = kind == EXPECT_HIT || last_bit >= length ? length : last_bit + 1;
    int beats = (data_bits + 3) / 4;
    if (!packet) {
      printf("SECTOR %d tag %d: no packet on m_axis_llr\n", i, sec->tag);
      bad++;
    } else if (kind == EXPECT_HIT && i == overflow_sector) {
      overflow_checked = 1;
      int keep = (1 << (length % 4 ? length % 4 : 4)) - 1;
      if (packet->beats >= beats || packet->last_keep != keep || (packet->user & 0x3000) != 1 << WRC_TUSER_OVERFLOW) {
        printf("SECTOR %d tag %d: packet of %d beats, last tkeep 0x%x, tuser 0x%x; expected fewer than %d beats, "
               "tkeep 0x%x, overflow and no abort\n",
               i, sec->tag, packet->beats, packet->last_keep, packet->user, beats, keep);
        bad++;
      } else {
        printf("SECTOR %d tag %d: packet of %d of %d beats with the overflow flag, as the case expects\n", i,
               sec->tag, packet->beats, beats);
      }
    } else if (kind == EXPECT_HIT) {
      int keep = (1 << (length % 4 ? length % 4 : 4)) - 1;
      if (packet->beats != beats || packet->last_keep != keep || (packet->user & 0x3000)) {
        printf("SECTOR %d tag %d: packet of %d beats, last tkeep 0x%x, tuser 0x%x; expected %d beats, "
               "tkeep 0x%x, no abort or overflow\n",
               i, sec->tag, packet->beats, packet->last_keep, packet->user, beats, keep);
        bad++;
      }
    } else if (!near(packet->beats, beats, 5) || !(packet->user & (1 << WRC_TUSER_ABORT))) {
      printf("SECTOR %d tag %d: packet of %d beats, tuser 0x%x; expected about %d beats with abort\n", i, sec->tag,
             packet->beats, packet->user, beats);
      bad++;
    }
  }
  printf("sectors: %d complete, %d aborted and %d without output expected, %d not judged; %d framer sectors "
         "and %d llr packets seen\n",
         checked[EXPECT_HIT], checked[EXPECT_ABORT], checked[EXPECT_NONE], checked[EXPECT_UNSURE], top.fr_count,
         top.packet_count);
  if (llr_loss.allowed) {
    printf("sectors: %d packets with the overflow flag and %d codewords dropped whole with LLR_DROP not judged\n",
           llr_loss.flagged, llr_loss.dropped);
  }
  if (overflow_sector >= 0 && !overflow_checked) {
    printf("sectors: sector %d was to overflow the line FIFO, but it was not checked as a complete sector\n",
           overflow_sector);
    bad++;
  }
  if (checked[EXPECT_HIT] + checked[EXPECT_ABORT] == 0) {
    printf("sectors: no sector with output to check\n");
    bad++;
  }
  free(expect);
  return bad;
}

/*
 * want_end_count: 3 or 5 when a sector must end its codeword in such a group,
 * else 0; margin: marks this close to their threshold are not judged
 */
int sp_top_end(int want_llr, int first_sector, int want_end_count, int margin) {
  if (!top.started) {
    printf("top: models did not start\n");
    return 1;
  }
  int bad = stream_summary();
  bad += wrc_noise_top_end();
  bad += sector_summary(want_llr, first_sector, margin);
  bad += sp_hold_report();
  bad += sp_gate_report();
  bad += slip_report();
  bad += spacing_report();
  bad += first_read_report();
  if (top.fir_check) {
    printf("static filter: %lld samples of %lld sectors compared, %lld mismatches\n", (long long)top.fir_compared,
           (long long)top.fir_sectors, (long long)top.fir_mismatches);
    if (top.fir_mismatches || top.fir_compared < 36864) {
      bad++;
    }
  }
  printf("codeword ends in a group of 3, 4, 5 samples: %d, %d, %d\n", top.end_counts[3], top.end_counts[4],
         top.end_counts[5]);
  if (want_end_count && top.end_counts[want_end_count % 6] == 0) {
    printf("no codeword ended in a group of %d samples\n", want_end_count);
    bad++;
  }
  wrc_fe_free(top.fe);
  wrc_tr_free(top.tr);
  wrc_sp_free(top.loop);
  wrc_regs_free(top.regs);
  wrc_al_free(top.al);
  wrc_eq_free(top.eq);
  wrc_fr_free(top.fr);
  top.started = 0;
  return bad;
}

/* listed registers for the testbench's sweep; returns 0 past the end */
int sp_regs_list(int index, int *addr, int *access, int *reset) {
  uint32_t value;
  uint32_t mask;
  int listed = wrc_regs_list(index, addr, access, &value, &mask);
  *reset = (int)value;
  return listed;
}

/* cycles until the framer model's next SOS word leaves on fr_, for a packet timed against it */
int sp_top_fr_sos_due(int *tag) { return top.started && top.known ? wrc_fr_sos_due(top.fr, tag) : -1; }

/* generation, applied noise records and noise epoch of a zone in the register model */
void sp_top_zone_counts(int zone, int *generation, int *records, int *epoch) {
  wrc_settings_t settings;
  *generation = 0;
  *records = 0;
  *epoch = 0;
  if (!top.regs || zone < 0 || zone >= WRC_ZONES) {
    return;
  }
  wrc_regs_settings(top.regs, &settings);
  *generation = (int)((wrc_regs_peek(top.regs, 0x010) >> (8 * zone)) & 0xff);
  *records = (int)((wrc_regs_peek(top.regs, 0x1c4) >> (8 * zone)) & 0xff);
  *epoch = settings.ns_gear[zone].epoch;
}
