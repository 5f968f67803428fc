#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "channel.h"
#include "detector_model.h"
#include "noise_model.h"
#include "replay_model.h"
#include "wrc_model.h"

#define REPORT_LIMIT 12
#define RESULTS_DUE 8
/* cycles by which the design may present a result after the chapter's t + 12 */
#define RESULT_LATE 0
/* cycles from a run's ns_last beat to its results, the noise-statistics chapter's t + 12 */
#define NS_RESULT_DELAY 12
#define QUEUE 16
#define MAX_WORDS (WRC_CW_MAX / 4 + 64)

/* the noise-statistics chapter's convergence tolerance, in codes */
#define WRC_NS_CONVERGE_P 8
#define WRC_NS_CONVERGE_V 2

/* what the loop-hold checks need of one cycle */
typedef struct {
  int64_t f_next;           /* front-end loop states during the next cycle */
  int64_t g_next;
  int64_t integrator;       /* timing integrator after the cycle */
  int hold;                 /* hangover counter above zero */
  int fe_erased;            /* rtl fe_ word with every lane erased */
  int tr_erased;            /* model tr_ group with every lane erased */
  int eq_erased;            /* model eq_ word with every lane at -128 */
  int vga;                  /* rtl afe codes */
  int offset;
  int64_t onset;            /* index of the asperity whose first affected sample is in this adc word, or -1 */
} cycle_log_t;

/* rtl beats of one packet, on m_axis_llr and on ns_* */
typedef struct {
  int count;
  int alloc;
  int closed;
  wrc_llr_beat_t *beat;
  int64_t *cycle;
} rtl_beats_t;

/* one sector of the closed-loop model's fr_ stream, with the zone fields that the bank takes for it */
typedef struct {
  int words;
  uint32_t data[MAX_WORDS];
  uint32_t sb[MAX_WORDS];
  uint64_t desc;
  wrc_np_coef_t coef;
  int modelled;
  wrc_det_packet_t packet;
  rtl_beats_t llr;
  rtl_beats_t ns;
  int llr_compared;
  int ns_compared;
} model_sector_t;

static struct {
  int enabled;
  int64_t cycle;
  model_sector_t *queue[QUEUE];
  int64_t head;             /* sectors retired */
  int64_t tail;             /* sectors started */
  int64_t llr_at;           /* sector of the next llr packet */
  int64_t ns_at;
  model_sector_t *open;
  model_sector_t *table_sector; /* sector whose table set the bank takes in table_cycle */
  int table_zone;
  int64_t table_cycle;
  long long llr_beats;
  long long ns_beats;
  long long erased_lanes;
  long long mismatches;
  int packets;

  /* probes of this cycle, set before the cycle is stepped */
  int ns_valid;
  int ns_dec;
  int ns_keep;
  int ns_first;
  int ns_last;
  int ns_tag;
  int pool_event;
  int results_probed;
  wrc_ns_out_t rtl;
  int rtl_evt_ta;

  /* noise statistics against the rtl's write-back and status ports */
  wrc_ns_model_t *ns;
  int known;
  long long records;
  long long reports;
  long long discards;
  long long withheld;
  long long ns_compared;
  long long ns_mismatches;
  long long ta_events;
  long long fresh;
  long long coarse_records;
  long long fine_records;
  long long regears;
  int zone_gear[WRC_ZONES]; /* gear of the zone's last commit: 0 none, 1 fine, 2 coarse */
  int commit_zone;          /* zone of the sector that commits in commit_cycle, or -1 */
  int64_t commit_cycle;
  wrc_ns_out_t last_report;

  /* slots of the sample buffer as the sectors take them, with the replays' flags */
  wrc_rp_table_t slots;
  int writing_slot;
  long long lost;
  long long lost_unwritten;

  /* sector starts of each seq as the register block sees them */
  int seq_starts[8];
  int seq_start_zone[8];
  int64_t seq_start_cycle[8];
  long long stale;

  /* model results not yet presented by the design, oldest first */
  wrc_ns_out_t due[RESULTS_DUE];
  int64_t due_cycle[RESULTS_DUE];
  int due_count;

  /* records of the converging zone, and the double-precision estimate of its sectors */
  int seq_zone[8];
  int records_in_zone;      /* reported sectors of the zone, each with its record or none */
  int record_alloc;
  uint8_t *record_sent;
  wrc_ns_coef_t *record;
  int64_t *record_cycle;
  int *record_snr;
  wrc_dns_t reference;
  int reference_sectors;

  /* per-cycle log for the loop-hold checks */
  int64_t log_count;
  int64_t log_alloc;
  uint8_t onset_seen[WRC_CHANNEL_MAX_ASPERITIES];
  cycle_log_t *log;
} nt;

extern wrc_channel_t *sp_channel_handle(void);
extern const wrc_rp_table_t *rp_slot_table(void);

static uint32_t ns_snr_seen;

static void mismatch(const char *what) {
  nt.mismatches++;
  if (nt.mismatches <= REPORT_LIMIT) {
    printf("MISMATCH noise %s\n", what);
  }
}

/* checks a case asks for, from the testbench before the models start */
static struct {
  int llr_model;            /* compare every llr and ns_ beat with the detector model */
  int converge_zone;        /* zone whose records must converge, or -1 */
  int converge_after;       /* records of that zone from this one on are checked */
  int asperities;           /* hold windows expected, or -1 */
  int unfreeze_within;      /* cycles after a hold in which f or g must move again, or 0 */
  int expect_none;          /* tag of a sector that must leave nothing, or -1 */
  int min_withheld;         /* records the case must see withheld, or -1 */
  int min_lost;             /* sectors the case must see lose their slot, or -1 */
  int min_coarse;           /* records made in a coarse gear, or -1 */
  int min_fine;             /* records made in a fine gear, or -1 */
  int min_regear;           /* commits in a coarse gear after one in the fine gear of the same zone, or -1 */
  int min_fresh;            /* records sent because the estimate was of an earlier epoch, or -1 */
  int min_stale;            /* records whose last beat comes after a later sector took their seq, or -1 */
  int min_lost_unwritten;   /* sectors lost although the word their beat needed was not written again, or -1 */
} want;

int wrc_noise_expect_none(int tag) { return want.expect_none >= 0 && tag == want.expect_none; }

void sp_noise_configure(int llr_model, int converge_zone, int converge_after, int asperities, int unfreeze_within,
                        int expect_none) {
  want.expect_none = expect_none;
  want.llr_model = llr_model;
  want.converge_zone = converge_zone;
  want.converge_after = converge_after;
  want.asperities = asperities;
  want.unfreeze_within = unfreeze_within;
  want.min_withheld = -1;
  want.min_lost = -1;
  want.min_coarse = -1;
  want.min_fine = -1;
  want.min_regear = -1;
  want.min_fresh = -1;
  want.min_stale = -1;
  want.min_lost_unwritten = -1;
}

int wrc_noise_case_expect(const char *key, int value) {
  if (!strcmp(key, "stale")) {
    want.min_stale = value;
  } else if (!strcmp(key, "lost_unwritten")) {
    want.min_lost_unwritten = value;
  } else {
    return -1;
  }
  return 0;
}

void sp_noise_expect(int min_withheld, int min_lost) {
  want.min_withheld = min_withheld;
  want.min_lost = min_lost;
}

void sp_noise_expect_gear(int min_coarse, int min_fine, int min_regear, int min_fresh) {
  want.min_coarse = min_coarse;
  want.min_fine = min_fine;
  want.min_regear = min_regear;
  want.min_fresh = min_fresh;
}

void wrc_noise_top_begin(void) {
  memset(&nt, 0, sizeof(nt));
  ns_snr_seen = 0;
  nt.enabled = want.llr_model;
  nt.commit_zone = -1;
  nt.ns = wrc_ns_new();
}

static void push_beat(rtl_beats_t *list, const wrc_llr_beat_t *beat, int64_t cycle) {
  if (list->count == list->alloc) {
    list->alloc = list->alloc ? 2 * list->alloc : 1024;
    list->beat = realloc(list->beat, (size_t)list->alloc * sizeof(*list->beat));
    list->cycle = realloc(list->cycle, (size_t)list->alloc * sizeof(*list->cycle));
  }
  list->beat[list->count] = *beat;
  list->cycle[list->count] = cycle;
  list->count++;
  list->closed = beat->tlast;
}

static void free_sector(model_sector_t *s) {
  if (!s) {
    return;
  }
  wrc_det_free(&s->packet);
  free(s->llr.beat);
  free(s->llr.cycle);
  free(s->ns.beat);
  free(s->ns.cycle);
  free(s);
}

static void compare_sector(model_sector_t *s) {
  char text[220];
  const wrc_det_packet_t *p = &s->packet;
  for (; s->llr_compared < s->llr.count; s->llr_compared++) {
    int k = s->llr_compared;
    const wrc_llr_beat_t *got = &s->llr.beat[k];
    const wrc_llr_beat_t *want = k < p->beats ? &p->beat[k] : NULL;
    nt.llr_beats++;
    if (!want || got->tdata != want->tdata || got->tkeep != want->tkeep || got->tlast != want->tlast ||
        got->tuser != want->tuser) {
      snprintf(text, sizeof(text), "llr cycle %lld tag %d beat %d: expected %08x/%x/%d/%04x, seen %08x/%x/%d/%04x",
               (long long)s->llr.cycle[k], p->tag, k, want ? want->tdata : 0, want ? want->tkeep : 0,
               want ? want->tlast : 0, want ? want->tuser : 0, got->tdata, got->tkeep, got->tlast, got->tuser);
      mismatch(text);
    }
    nt.erased_lanes += __builtin_popcount((got->tuser >> WRC_TUSER_ERASE_LSB) & 15);
  }
  for (; s->ns_compared < s->ns.count; s->ns_compared++) {
    int k = s->ns_compared;
    const wrc_llr_beat_t *got = &s->ns.beat[k];
    const wrc_llr_beat_t *want = k < p->beats ? &p->beat[k] : NULL;
    int first = k == 0;
    int last = want && want->tlast;
    nt.ns_beats++;
    if (!want || got->dec != want->dec || got->tkeep != want->tkeep || got->tdata != (uint32_t)first ||
        got->tlast != last || got->tuser != (want->tuser & 0xff)) {
      snprintf(text, sizeof(text),
               "ns cycle %lld tag %d beat %d: expected dec %x keep %x first %d last %d tag %d, seen dec %x keep %x "
               "first %d last %d tag %d",
               (long long)s->ns.cycle[k], p->tag, k, want ? want->dec : 0, want ? want->tkeep : 0, first, last,
               want ? want->tuser & 0xff : 0, got->dec, got->tkeep, got->tdata, got->tlast, got->tuser);
      mismatch(text);
    }
  }
}

/* compares what both sides have, and retires sectors whose packet is complete on both streams */
static void compare_all(void) {
  for (int64_t i = nt.head; i < nt.tail; i++) {
    model_sector_t *s = nt.queue[i % QUEUE];
    if (s->modelled) {
      compare_sector(s);
    }
  }
  while (nt.head < nt.tail) {
    model_sector_t *s = nt.queue[nt.head % QUEUE];
    if (!s->modelled || !s->llr.closed || !s->ns.closed) {
      return;
    }
    if (s->llr_compared != s->packet.beats || s->ns_compared != s->packet.beats) {
      char text[120];
      snprintf(text, sizeof(text), "tag %d: %d llr beats and %d ns beats, model %d", s->packet.tag,
               s->llr_compared, s->ns_compared, s->packet.beats);
      mismatch(text);
    }
    nt.packets++;
    free_sector(s);
    nt.queue[nt.head % QUEUE] = NULL;
    nt.head++;
  }
}

/* the model's samples and decisions of a complete sector into the double-precision estimate */
static void add_reference(const model_sector_t *s) {
  const wrc_det_packet_t *p = &s->packet;
  int n = p->received;
  if (p->aborted || n <= 0 || p->zone != want.converge_zone) {
    return;
  }
  double *sample = calloc((size_t)n + 4, sizeof(double));
  uint8_t *erased = calloc((size_t)n + 4, 1);
  uint8_t *bits = calloc((size_t)n + 4, 1);
  int state = wrc_desc_state(s->desc);
  for (int b = -4; b < n; b++) {
    int word = (b + WRC_HEAD_BITS) / 4;
    int lane = (b + WRC_HEAD_BITS) % 4;
    int y = word < s->words ? wrc_signed(s->data[word] >> (8 * lane), 8) : WRC_ERASED;
    sample[b + 4] = y;
    erased[b + 4] = y == WRC_ERASED;
    bits[b + 4] = b < 0 ? (uint8_t)((state >> (-b - 1)) & 1) : p->dec[b];
  }
  wrc_dns_add(&nt.reference, sample + 4, erased + 4, bits + 4, 0, n, wrc_desc_g1(s->desc), wrc_desc_g2(s->desc));
  nt.reference_sectors++;
  free(sample);
  free(erased);
  free(bits);
}

/*
 * Decision errors of the detector model against the written bits, and the
 * chapter's SNR estimate of the same samples from the written bits and from
 * the decisions, so that a sector with a low reported SNR shows whether its
 * samples or its decisions are at fault.
 */
static void log_sector(const model_sector_t *s) {
  const wrc_det_packet_t *p = &s->packet;
  wrc_channel_t *channel = sp_channel_handle();
  const wrc_sector_t *truth = NULL;
  for (int i = 0; channel && i < wrc_channel_sector_count(channel); i++) {
    if (wrc_channel_sector(channel, i)->tag == p->tag) {
      truth = wrc_channel_sector(channel, i);
    }
  }
  int n = p->received;
  if (p->aborted || n <= 0 || !truth || truth->cw_len < n) {
    return;
  }
  int g1 = wrc_desc_g1(s->desc);
  int g2 = wrc_desc_g2(s->desc);
  int state = wrc_desc_state(s->desc);
  long errors = 0;
  long used = 0;
  double se_truth = 0.0;
  double se_decided = 0.0;
  double si = 0.0;
  int64_t first_error = -1;
  int64_t last_error = -1;
  for (int b = 0; b < n; b++) {
    int a[2][3];
    int y[3];
    for (int j = 0; j < 3; j++) {
      int k = b - j;
      int word = (k + WRC_HEAD_BITS) / 4;
      int lane = (k + WRC_HEAD_BITS) % 4;
      y[j] = word < s->words ? wrc_signed(s->data[word] >> (8 * lane), 8) : WRC_ERASED;
      a[0][j] = k < 0 ? (state >> (-k - 1)) & 1 : truth->cw[k];
      a[1][j] = k < 0 ? (state >> (-k - 1)) & 1 : p->dec[k];
    }
    if (p->dec[b] != truth->cw[b]) {
      errors++;
      last_error = b;
      first_error = first_error < 0 ? b : first_error;
    }
    if (y[0] == WRC_ERASED || y[1] == WRC_ERASED || y[2] == WRC_ERASED) {
      continue;
    }
    double level[2];
    for (int t = 0; t < 2; t++) {
      level[t] = 64.0 * (2 * a[t][0] - 1) + g1 * (2 * a[t][1] - 1) + g2 * (2 * a[t][2] - 1);
    }
    se_truth += (2.0 * y[0] - level[0]) * (2.0 * y[0] - level[0]);
    se_decided += (2.0 * y[0] - level[1]) * (2.0 * y[0] - level[1]);
    si += level[1] * level[1];
    used++;
  }
  printf("noise sector: tag %d zone %d, %d bits, %ld decision errors of the detector model against the written bits "
         "(bits %lld to %lld), estimate %.2f dB from the written bits and %.2f dB from the decisions over %ld bits\n",
         p->tag, p->zone, n, errors, (long long)first_error, (long long)last_error,
         se_truth > 0 ? 10.0 * log10(si / se_truth) : 0.0, se_decided > 0 ? 10.0 * log10(si / se_decided) : 0.0,
         used);

  /* a slipped sector matches the written bits shifted by whole bits, block by block */
  if (errors * 8 > n) {
    printf("noise sector: tag %d, best shift of the written bits and its errors in blocks of 2,048 bits:", p->tag);
    for (int from = 0; from < n; from += 2048) {
      int best = 0;
      long fewest = -1;
      for (int shift = -48; shift <= 48; shift++) {
        long shifted = 0;
        for (int b = from; b < from + 2048 && b < n; b++) {
          int k = b + shift;
          shifted += k < 0 || k >= truth->cw_len || p->dec[b] != truth->cw[k];
        }
        if (fewest < 0 || shifted < fewest) {
          fewest = shifted;
          best = shift;
        }
      }
      printf(" %d/%ld", best, fewest);
    }
    printf("\n");
  }
}

/* every completed apb read of NS_SNR whose value changed, for the log */
void wrc_noise_top_apb(int write, int addr, uint32_t data) {
  if (write || addr != 0x160 || data == ns_snr_seen) {
    return;
  }
  ns_snr_seen = data;
  printf("noise register: NS_SNR reads 0x%08x in cycle %lld (seq %u, %.2f dB)\n", data, (long long)nt.cycle,
         data >> 16 & 7, wrc_signed(data & 0xffff, 16) / 16.0);
}

/*
 * The closed-loop model's fr_ word of this cycle, with the zone fields of this
 * cycle. The bank takes a sector's table set two cycles after its sos word.
 */
static void model_fr(const wrc_word_t *w, const wrc_np_coef_t zone_coef[WRC_ZONES]) {
  if (nt.table_sector && nt.cycle == nt.table_cycle) {
    nt.table_sector->coef = zone_coef[nt.table_zone];
    nt.table_sector = NULL;
  }
  if (!w->valid) {
    return;
  }
  if (wrc_sb_flag(w->sb, WRC_SB_SOS)) {
    if (nt.tail - nt.head == QUEUE) {
      mismatch("more than 16 sectors wait for their packets");
      return;
    }
    nt.open = calloc(1, sizeof(model_sector_t));
    nt.open->desc = w->desc;
    nt.table_sector = nt.open;
    nt.table_zone = wrc_sb_zone(w->sb);
    nt.table_cycle = nt.cycle + 2;
    nt.queue[nt.tail % QUEUE] = nt.open;
    nt.tail++;
  }
  model_sector_t *s = nt.open;
  if (!s) {
    return;
  }
  if (s->words < MAX_WORDS) {
    s->data[s->words] = (uint32_t)wrc_pack_lanes(w->data, WRC_LANES, 8);
    s->sb[s->words] = w->sb;
    s->words++;
  }
  if (wrc_sb_flag(w->sb, WRC_SB_EOS)) {
    wrc_det_sector_t in = {s->words, s->data, s->sb, s->desc, s->coef};
    if (wrc_det_sector(&in, &s->packet) != 0) {
      char text[200];
      snprintf(text, sizeof(text), "the detector model refused the model's fr_ sector: %s", s->packet.text);
      mismatch(text);
    }
    s->modelled = 1;
    if (want.converge_zone >= 0) {
      log_sector(s);
    }
    if (want.converge_zone >= 0 && nt.records_in_zone >= want.converge_after) {
      add_reference(s);
    }
    nt.open = NULL;
  }
}

/* the sector that the next beat of a stream belongs to */
static model_sector_t *stream_sector(int64_t *at, int ns) {
  while (*at < nt.tail) {
    model_sector_t *s = *at >= nt.head ? nt.queue[*at % QUEUE] : NULL;
    if (s && !(ns ? s->ns.closed : s->llr.closed)) {
      return s;
    }
    (*at)++;
  }
  return NULL;
}

void sp_noise_probe(int ns_valid, int ns_dec, int ns_keep, int ns_first, int ns_last, int ns_tag, int pool_event) {
  nt.ns_valid = ns_valid;
  nt.ns_dec = ns_dec;
  nt.ns_keep = ns_keep;
  nt.ns_first = ns_first;
  nt.ns_last = ns_last;
  nt.ns_tag = ns_tag;
  nt.pool_event = pool_event;
}

static int bus_field(const uint32_t *bus, int lsb, int width, int is_signed) {
  uint32_t value = 0;
  for (int i = 0; i < width; i++) {
    value |= ((bus[(lsb + i) >> 5] >> ((lsb + i) & 31)) & 1u) << i;
  }
  return is_signed ? wrc_signed(value, width) : (int)value;
}

/* the rtl's noise-statistics record, report and events of this cycle */
void sp_noise_results(int wb_valid, int wb_seq, const uint32_t *wb_p1, const uint32_t *wb_p2, const uint32_t *wb_var,
                      int stat_valid, int stat_seq, int stat_zone, int stat_snr, int stat_bits,
                      const uint32_t *stat_mse, int evt_done, int evt_discard, int evt_withheld, int evt_ta) {
  wrc_ns_out_t *o = &nt.rtl;
  memset(o, 0, sizeof(*o));
  o->wb.valid = wb_valid;
  o->wb.seq = wb_seq;
  for (int c = 0; c < WRC_NS_PATTERNS; c++) {
    o->wb.coef.p1[c] = bus_field(wb_p1, 10 * c, 10, 1);
    o->wb.coef.p2[c] = bus_field(wb_p2, 10 * c, 10, 1);
    o->wb.coef.var[c] = bus_field(wb_var, 7 * c, 7, 0);
    o->stat.mse[c] = (uint32_t)bus_field(stat_mse, 24 * c, 24, 0);
  }
  o->stat.valid = stat_valid;
  o->stat.seq = stat_seq;
  o->stat.zone = stat_zone;
  o->stat.snr = wrc_signed((uint32_t)stat_snr, 16);
  o->stat.bits = stat_bits;
  o->evt_done = evt_done;
  o->evt_discard = evt_discard;
  o->evt_withheld = evt_withheld;
  nt.rtl_evt_ta = evt_ta;
  nt.results_probed = 1;
}

static void ns_check(const char *field, int index, long long expected, long long seen) {
  nt.ns_compared++;
  if (expected != seen) {
    nt.ns_mismatches++;
    if (nt.ns_mismatches <= REPORT_LIMIT) {
      printf("MISMATCH noise ns cycle %lld %s", (long long)nt.cycle, field);
      if (index >= 0) {
        printf(" pattern %d", index);
      }
      printf(": expected %lld, seen %lld\n", expected, seen);
    }
  }
}

static void compare_results(const wrc_ns_out_t *model, const wrc_ns_out_t *rtl, int model_ta) {
  ns_check("wb_valid", -1, model->wb.valid, rtl->wb.valid);
  if (model->wb.valid && rtl->wb.valid) {
    ns_check("wb_seq", -1, model->wb.seq, rtl->wb.seq);
    for (int c = 0; c < WRC_NS_PATTERNS; c++) {
      ns_check("wb_p1", c, model->wb.coef.p1[c], rtl->wb.coef.p1[c]);
      ns_check("wb_p2", c, model->wb.coef.p2[c], rtl->wb.coef.p2[c]);
      ns_check("wb_var", c, model->wb.coef.var[c], rtl->wb.coef.var[c]);
    }
  }
  ns_check("stat_valid", -1, model->stat.valid, rtl->stat.valid);
  if (model->stat.valid && rtl->stat.valid) {
    ns_check("stat_seq", -1, model->stat.seq, rtl->stat.seq);
    ns_check("stat_zone", -1, model->stat.zone, rtl->stat.zone);
    ns_check("stat_snr", -1, model->stat.snr, rtl->stat.snr);
    ns_check("stat_bits", -1, model->stat.bits, rtl->stat.bits);
    for (int c = 0; c < WRC_NS_PATTERNS; c++) {
      ns_check("stat_mse", c, model->stat.mse[c], rtl->stat.mse[c]);
    }
  }
  ns_check("evt_done", -1, model->evt_done, rtl->evt_done);
  ns_check("evt_discard", -1, model->evt_discard, rtl->evt_discard);
  ns_check("evt_withheld", -1, model->evt_withheld, rtl->evt_withheld);
  ns_check("evt_ta", -1, model_ta, nt.rtl_evt_ta);
}

extern const wrc_channel_cycle_t *sp_channel_last(void);

static void log_cycle(const wrc_sp_t *sp, const wrc_sp_cycle_t *loop, const wrc_word_t *fe_rtl, int vga,
                      int offset) {
  if (nt.log_count == nt.log_alloc) {
    nt.log_alloc = nt.log_alloc ? 2 * nt.log_alloc : 65536;
    nt.log = realloc(nt.log, (size_t)nt.log_alloc * sizeof(cycle_log_t));
  }
  cycle_log_t *c = &nt.log[nt.log_count];
  memset(c, 0, sizeof(*c));
  c->hold = loop->fe.ta_hold;
  c->vga = vga;
  c->offset = offset;
  c->integrator = wrc_tr_integrator(wrc_sp_tr(sp));
  int all = fe_rtl->valid;
  for (int i = 0; i < WRC_LANES; i++) {
    all &= fe_rtl->erase[i];
  }
  c->fe_erased = all;
  all = loop->tr.word.valid && loop->tr.word.count > 0;
  for (int i = 0; i < loop->tr.word.count; i++) {
    all &= loop->tr.word.erase[i];
  }
  c->tr_erased = all;
  all = loop->eq.word.valid;
  for (int i = 0; i < WRC_LANES; i++) {
    all &= loop->eq.word.data[i] == WRC_ERASED;
  }
  c->eq_erased = all;

  /* the model has stepped, so these are the states during the next cycle */
  c->f_next = wrc_fe_state_f(wrc_sp_fe(sp));
  c->g_next = wrc_fe_state_g(wrc_sp_fe(sp));

  /* the adc word of this cycle holds the first sample at or after an onset */
  c->onset = -1;
  const wrc_channel_cycle_t *ch = sp_channel_last();
  wrc_channel_t *channel = sp_channel_handle();
  for (int i = 0; channel && ch && i < wrc_channel_asperity_count(channel) && i < WRC_CHANNEL_MAX_ASPERITIES; i++) {
    if (!nt.onset_seen[i] && ch->time[3] >= (double)wrc_channel_asperity(channel, i)->bit) {
      nt.onset_seen[i] = 1;
      c->onset = i;
    }
  }
  nt.log_count++;
}

/*
 * The slot that the sample buffer gives a sector at its sos word: the oldest
 * that no replay has locked or reserved, with the flags of the replay model.
 */
static void take_slot(int reset, const wrc_word_t *w) {
  if (reset) {
    wrc_rp_reset(&nt.slots);
    nt.writing_slot = -1;
    wrc_ns_slot(nt.ns, -1);
    return;
  }
  if (!w->valid) {
    return;
  }
  if (wrc_sb_flag(w->sb, WRC_SB_SOS)) {
    const wrc_rp_table_t *replays = rp_slot_table();
    for (int i = 0; i < WRC_RP_SLOTS; i++) {
      nt.slots.slot[i].locked = replays ? replays->slot[i].locked : 0;
      nt.slots.slot[i].reserved = replays ? replays->slot[i].reserved : 0;
    }
    nt.writing_slot = wrc_rp_sector_start(&nt.slots, wrc_sb_tag(w->sb), 0);
    wrc_ns_slot(nt.ns, nt.writing_slot);
  }
  if (wrc_sb_flag(w->sb, WRC_SB_EOS) && nt.writing_slot >= 0) {
    wrc_rp_sector_end(&nt.slots, nt.writing_slot, 1);
    nt.writing_slot = -1;
  }
}

void wrc_noise_top_cycle(int reset, const wrc_sp_t *sp, const wrc_sp_cycle_t *loop, const wrc_word_t *fe_rtl,
                         int vga, int offset, const wrc_settings_t *settings, wrc_regs_in_t *events) {
  /* noise statistics on the model's fr_ stream and the rtl's decisions */
  wrc_ns_beat_t beat = {nt.ns_valid, nt.ns_dec, nt.ns_keep, nt.ns_first, nt.ns_last};
  wrc_ns_out_t ns_out;
  take_slot(reset, &loop->fr.word);

  /* the sector start that a committing sector's record belongs to */
  if (reset) {
    memset(nt.seq_starts, 0, sizeof(nt.seq_starts));
  } else if (loop->fe.sos_pulse) {
    int seq = loop->fe.sos_seq & 7;
    nt.seq_starts[seq]++;
    nt.seq_start_zone[seq] = loop->fe.sos_zone & 3;
    nt.seq_start_cycle[seq] = nt.cycle;
    wrc_ns_sector_start(nt.ns, seq);
  }
  if (!reset && loop->fr.word.valid && wrc_sb_flag(loop->fr.word.sb, WRC_SB_SOS)) {
    int seq = wrc_sb_seq(loop->fr.word.sb);
    if (nt.known && nt.seq_starts[seq] > 0) {
      ns_check("zone of the latest sector start with the committing seq", -1, wrc_sb_zone(loop->fr.word.sb),
               nt.seq_start_zone[seq]);
    }
    wrc_ns_start(nt.ns, nt.seq_starts[seq]);
  }
  wrc_ns_step(nt.ns, &loop->fr.word, &beat, nt.pool_event, settings->np_zone, settings->ns_gear, &settings->ns,
              reset, &ns_out);
  if (reset) {
    nt.commit_zone = -1;
  } else if (loop->fr.word.valid && wrc_sb_flag(loop->fr.word.sb, WRC_SB_SOS)) {
    nt.seq_zone[wrc_sb_seq(loop->fr.word.sb)] = wrc_sb_zone(loop->fr.word.sb);
    nt.commit_zone = wrc_sb_zone(loop->fr.word.sb);
    nt.commit_cycle = nt.cycle + 2;
  } else if (nt.commit_zone >= 0 && nt.cycle == nt.commit_cycle) {
    int z = nt.commit_zone;
    int gear = settings->ns_gear[z].coarse ? 2 : 1;
    nt.commit_zone = -1;
    nt.regears += nt.zone_gear[z] == 1 && gear == 2;
    if (nt.zone_gear[z] != gear) {
      printf("noise gear: cycle %lld, zone %d commits in the %s gear (step %d, epoch %d)\n", (long long)nt.cycle, z,
             gear == 2 ? "coarse" : "fine",
             gear == 2 ? settings->ns_gear[z].coarse_step : settings->ns_gear[z].fine_step,
             settings->ns_gear[z].epoch);
    }
    nt.zone_gear[z] = gear;
  }

  /*
   * The design's results are matched in order with the model's, and the
   * register model takes each in the cycle the design presents it.
   */
  wrc_ns_out_t presented = ns_out;
  if (nt.known && !reset) {
    memset(&presented, 0, sizeof(presented));
    if (ns_out.wb.valid || ns_out.stat.valid || ns_out.evt_discard) {
      if (nt.due_count == RESULTS_DUE) {
        ns_check("model results waiting for the design", -1, RESULTS_DUE - 1, RESULTS_DUE);
      } else {
        nt.due[nt.due_count] = ns_out;
        nt.due_cycle[nt.due_count] = nt.cycle;
        nt.due_count++;
      }
    }
    const wrc_ns_out_t *r = &nt.rtl;
    int rtl_any = r->wb.valid || r->stat.valid || r->evt_done || r->evt_discard;
    int late = nt.due_count > 0 && nt.cycle - nt.due_cycle[0] >= RESULT_LATE;
    if (rtl_any && nt.due_count == 0) {
      ns_check("result presented with none due", -1, 0, 1);
    }
    if ((rtl_any || late) && nt.due_count > 0) {
      presented = nt.due[0];
      compare_results(&presented, r, loop->fe.evt_ta);
      memmove(&nt.due[0], &nt.due[1], (size_t)(nt.due_count - 1) * sizeof(nt.due[0]));
      memmove(&nt.due_cycle[0], &nt.due_cycle[1], (size_t)(nt.due_count - 1) * sizeof(nt.due_cycle[0]));
      nt.due_count--;
      if (!rtl_any) {
        memset(&presented, 0, sizeof(presented));
      }
    } else {
      ns_check("evt_ta", -1, loop->fe.evt_ta, nt.rtl_evt_ta);
    }
  } else {
    nt.due_count = 0;
  }
  events->ns = presented.wb;
  events->ns_reused = presented.evt_reused;
  events->ns_stat = presented.stat;
  events->events |= (uint32_t)loop->fe.evt_ta << WRC_IRQ_TA | (uint32_t)presented.evt_done << WRC_IRQ_NS_DONE |
                    (uint32_t)presented.evt_discard << WRC_IRQ_NS_DISCARD |
                    (uint32_t)presented.evt_withheld << WRC_IRQ_NS_WITHHELD;
  if (nt.known && !reset) {
    log_cycle(sp, loop, fe_rtl, vga, offset);
    if (presented.stat.valid && nt.seq_zone[presented.stat.seq & 7] == want.converge_zone) {
      if (nt.records_in_zone == nt.record_alloc) {
        nt.record_alloc = nt.record_alloc ? 2 * nt.record_alloc : 64;
        nt.record = realloc(nt.record, (size_t)nt.record_alloc * sizeof(*nt.record));
        nt.record_cycle = realloc(nt.record_cycle, (size_t)nt.record_alloc * sizeof(*nt.record_cycle));
        nt.record_snr = realloc(nt.record_snr, (size_t)nt.record_alloc * sizeof(*nt.record_snr));
        nt.record_sent = realloc(nt.record_sent, (size_t)nt.record_alloc);
      }
      nt.record_sent[nt.records_in_zone] = (uint8_t)presented.wb.valid;
      nt.record_snr[nt.records_in_zone] = presented.stat.snr;
      nt.record[nt.records_in_zone] = presented.wb.coef;
      nt.record_cycle[nt.records_in_zone] = nt.cycle;
      nt.records_in_zone++;
    }
    if (!nt.results_probed) {
      ns_check("results probed by the testbench", -1, 1, 0);
    }
    nt.records += presented.wb.valid;
    nt.reports += presented.stat.valid;
    nt.discards += presented.evt_discard;
    nt.withheld += presented.withheld;
    nt.lost += presented.lost;
    nt.lost_unwritten += presented.lost_unwritten;
    if (presented.evt_reused ||
        (presented.wb.valid && presented.wb.start != nt.seq_starts[presented.wb.seq & 7])) {
      int seq = presented.stat.seq & 7;
      nt.stale += nt.cycle - NS_RESULT_DELAY > nt.seq_start_cycle[seq];
      printf("noise stats: cycle %lld, record of seq %d (zone %d) %s, its last decision beat in cycle %lld, after "
             "the sector start of cycle %lld took seq %d for zone %d\n",
             (long long)nt.cycle, seq, presented.stat.zone, presented.evt_reused ? "dropped" : "presented",
             (long long)nt.cycle - NS_RESULT_DELAY, (long long)nt.seq_start_cycle[seq], seq, nt.seq_start_zone[seq]);
    }
    if (presented.lost_unwritten) {
      printf("noise stats: cycle %lld, the lost sector's beat needed a slot word that the later sector had not "
             "written\n", (long long)nt.cycle);
    }
    nt.fresh += presented.fresh;
    nt.coarse_records += presented.wb.valid && presented.coarse;
    nt.fine_records += presented.wb.valid && !presented.coarse;
    if (presented.fresh) {
      printf("noise stats: cycle %lld, record of seq %d (zone %d, snr %d/16 dB) sent, its zone's estimate of an earlier "
             "epoch would have withheld it\n",
             (long long)nt.cycle, presented.stat.seq, nt.seq_zone[presented.stat.seq & 7], presented.stat.snr);
    }
    if (presented.lost) {
      printf("noise stats: cycle %lld, a sector lost its slot to a later sector before its decisions arrived, "
             "discarded\n", (long long)nt.cycle);
    }
    if (presented.withheld) {
      printf("noise stats: cycle %lld, record of seq %d (zone %d, snr %d/16 dB) withheld\n", (long long)nt.cycle,
             presented.stat.seq, nt.seq_zone[presented.stat.seq & 7], presented.stat.snr);
    }
    nt.ta_events += loop->fe.evt_ta;
    if (presented.stat.valid) {
      nt.last_report = presented;
    }
  }
  nt.results_probed = 0;
  if (reset) {
    nt.known = 1;
  }

  if (!nt.enabled) {
    nt.cycle++;
    return;
  }
  wrc_np_coef_t zone_coef[WRC_ZONES];
  for (int z = 0; z < WRC_ZONES; z++) {
    memcpy(zone_coef[z].p1, settings->np_zone[z].p1, sizeof(zone_coef[z].p1));
    memcpy(zone_coef[z].p2, settings->np_zone[z].p2, sizeof(zone_coef[z].p2));
    memcpy(zone_coef[z].var, settings->np_zone[z].var, sizeof(zone_coef[z].var));
  }
  if (reset) {
    /* a reset ends every sector without its packet */
    for (; nt.head < nt.tail; nt.head++) {
      free_sector(nt.queue[nt.head % QUEUE]);
      nt.queue[nt.head % QUEUE] = NULL;
    }
    nt.open = NULL;
    nt.table_sector = NULL;
    nt.llr_at = nt.tail;
    nt.ns_at = nt.tail;
    nt.cycle++;
    return;
  }
  model_fr(&loop->fr.word, zone_coef);
  if (nt.ns_valid) {
    wrc_llr_beat_t beat = {(uint32_t)nt.ns_first, (uint8_t)nt.ns_keep, (uint8_t)nt.ns_last,
                           (uint16_t)nt.ns_tag, (uint8_t)nt.ns_dec};
    model_sector_t *s = stream_sector(&nt.ns_at, 1);
    if (s) {
      push_beat(&s->ns, &beat, nt.cycle);
    } else {
      mismatch("ns beat with no sector on the model's fr_ stream");
    }
  }
  compare_all();
  nt.cycle++;
}

void wrc_noise_top_beat(int data, int keep, int last, int user) {
  if (!nt.enabled) {
    return;
  }
  wrc_llr_beat_t beat = {(uint32_t)data, (uint8_t)keep, (uint8_t)last, (uint16_t)user, 0};
  model_sector_t *s = stream_sector(&nt.llr_at, 0);
  if (s) {
    push_beat(&s->llr, &beat, nt.cycle);
  } else {
    mismatch("llr beat with no sector on the model's fr_ stream");
  }
  compare_all();
}

static int check_failed(const char *what) {
  printf("NOISE CHECK %s\n", what);
  return 1;
}

/*
 * Every hold window of the closed-loop model against the rtl's fe_ stream and
 * afe codes, and the model's loop states over it.
 */
static int check_asperities(void) {
  char text[240];
  int bad = 0;
  int windows = 0;
  int unexplained = 0;
  uint8_t detected[WRC_CHANNEL_MAX_ASPERITIES];
  memset(detected, 0, sizeof(detected));
  wrc_channel_t *channel = sp_channel_handle();
  const cycle_log_t *l = nt.log;
  int64_t n = nt.log_count;
  for (int64_t u = 1; u < n; u++) {
    if (!l[u].hold || l[u - 1].hold) {
      continue;
    }
    int64_t h0 = u;
    int64_t h1 = u;
    while (h1 + 1 < n && l[h1 + 1].hold) {
      h1++;
    }
    windows++;

    /* a window belongs to an asperity whose onset is at most 16 cycles after it opens and less than
       its decay time in bits before it */
    int owner = -1;
    for (int64_t v = 0; v < n; v++) {
      if (l[v].onset >= 0 && channel) {
        double decay = wrc_channel_asperity(channel, (int)l[v].onset)->decay;
        if (h0 >= v - 16 && (double)h0 <= (double)v + decay) {
          owner = (int)l[v].onset;
        }
      }
    }
    if (owner < 0) {
      unexplained++;
      printf("noise ta: hold %lld to %lld with no asperity in the channel\n", (long long)h0, (long long)h1);
    } else {
      detected[owner] = 1;
    }
    if (h1 + 6 >= n) {
      printf("noise ta: hold from cycle %lld runs to the end of the run, not judged\n", (long long)h0);
      continue;
    }

    /* the rtl erases exactly the words that pass s9 while the model holds */
    int64_t e0 = h0 + 4;
    int64_t e1 = h1 + 4;
    int erased = 1;
    for (int64_t v = e0; v <= e1; v++) {
      erased &= l[v].fe_erased;
    }
    if (!erased || l[e0 - 1].fe_erased || l[e1 + 1].fe_erased) {
      snprintf(text, sizeof(text), "hold %lld to %lld: rtl fe_ words not erased exactly from %lld to %lld",
               (long long)h0, (long long)h1, (long long)e0, (long long)e1);
      bad += check_failed(text);
    }

    /* the word of the first affected sample is erased; the chapter erases the word before it too when
       the baseline crosses within three words of the onset */
    for (int64_t v = h0 - 16 > 0 ? h0 - 16 : 0; v <= h1; v++) {
      if (l[v].onset < 0) {
        continue;
      }
      int lead = v + 13 >= e0 && v + 13 <= e1;
      printf("noise ta: asperity %lld, first affected sample in the adc word of cycle %lld (fe_ cycle %lld), "
             "erased fe_ words %lld to %lld, flag %s%s\n",
             (long long)l[v].onset, (long long)v, (long long)v + 13, (long long)e0, (long long)e1,
             lead ? "leads the first affected sample" : "late",
             lead && v + 12 >= e0 ? ", the word before it erased too" : "");
      if (!lead) {
        bad += check_failed("the asperity flag does not lead the first affected sample");
      }
    }

    /* front-end loops held, and the rtl's afe codes with them */
    int held = 1;
    for (int64_t v = h0; v <= h1 + 1; v++) {
      held &= l[v - 1].f_next == l[h0 - 1].f_next && l[v - 1].g_next == l[h0 - 1].g_next;
    }
    int codes = 1;
    for (int64_t v = h0 + 1; v <= h1 + 2; v++) {
      codes &= l[v].vga == l[h0 + 1].vga && l[v].offset == l[h0 + 1].offset;
    }
    int64_t moved = -1;
    for (int64_t v = h1 + 2; v < n && moved < 0; v++) {
      if (l[v - 1].f_next != l[v - 2].f_next || l[v - 1].g_next != l[v - 2].g_next) {
        moved = v;
      }
    }
    printf("noise ta: hold %lld to %lld, f %lld and g %lld %s, afe codes %d and %d %s, loops move again in cycle "
           "%lld\n",
           (long long)h0, (long long)h1, (long long)l[h0 - 1].f_next, (long long)l[h0 - 1].g_next,
           held ? "held" : "NOT held",
           l[h0 + 1].vga, l[h0 + 1].offset, codes ? "held" : "NOT held", (long long)moved);
    if (!held) {
      bad += check_failed("front-end loop states changed during the hold");
    }
    if (!codes) {
      bad += check_failed("rtl afe codes changed during the hold");
    }
    if (want.unfreeze_within > 0 && (moved < 0 || moved > h1 + 1 + want.unfreeze_within)) {
      snprintf(text, sizeof(text), "front-end loops did not move within %d cycles after the hold",
               want.unfreeze_within);
      bad += check_failed(text);
    }

    /* timing integrator over the erased eq_ words, once the errors before them have landed */
    int64_t q0 = -1;
    for (int64_t v = h0; v < n && v <= h1 + 200 && q0 < 0; v++) {
      if (l[v].eq_erased) {
        q0 = v;
      }
    }
    if (q0 >= 0) {
      int64_t q1 = q0;
      while (q1 + 1 < n && l[q1 + 1].eq_erased) {
        q1++;
      }
      int integrator = 1;
      for (int64_t v = q0 + 12; v <= q1; v++) {
        integrator &= l[v].integrator == l[q0 + 12].integrator;
      }
      printf("noise ta: erased eq_ words %lld to %lld, timing integrator %s from %lld\n", (long long)q0,
             (long long)q1, q1 < q0 + 12 ? "not judged (run too short)" : integrator ? "held" : "NOT held",
             (long long)q0 + 12);
      if (q1 >= q0 + 12 && !integrator) {
        bad += check_failed("timing integrator changed while only erased samples reached it");
      }
    }
  }
  int found = 0;
  for (int i = 0; i < WRC_CHANNEL_MAX_ASPERITIES; i++) {
    found += detected[i];
  }
  printf("noise ta: %d hold windows, %d asperities detected, %d windows without an asperity\n", windows, found,
         unexplained);

  /* a detected asperity inside a codeword leaves erased lanes in tuser of the llr beats */
  int in_codeword = 0;
  for (int i = 0; channel && i < wrc_channel_asperity_count(channel) && i < WRC_CHANNEL_MAX_ASPERITIES; i++) {
    int64_t bit = wrc_channel_asperity(channel, i)->bit;
    for (int k = 0; detected[i] && k < wrc_channel_sector_count(channel); k++) {
      const wrc_sector_t *sec = wrc_channel_sector(channel, k);
      in_codeword |= bit >= sec->cw_bit && bit < sec->post_bit;
    }
  }
  if (in_codeword && nt.enabled && nt.erased_lanes == 0) {
    bad += check_failed("an asperity was detected inside a codeword and no llr beat carries an erased lane");
  }
  if (want.asperities >= 0 && (found != want.asperities || unexplained != 0)) {
    snprintf(text, sizeof(text), "%d asperities detected and %d windows without one, %d and none expected", found,
             unexplained, want.asperities);
    bad += check_failed(text);
  }
  return bad;
}

/*
 * Records of the converging zone's sectors from converge_after on stay within
 * the tolerance of the values at which the zone settles, the mean of the
 * records of later sectors, and those values against the double-precision
 * estimate. A sector whose record was withheld is listed and not judged.
 */
static int check_convergence(void) {
  char text[200];
  int bad = 0;
  int n = nt.records_in_zone;
  int from = want.converge_after + 1;
  int later = 0;
  for (int r = from; r < n; r++) {
    later += nt.record_sent[r];
  }
  if (later < 4) {
    snprintf(text, sizeof(text), "%d records of zone %d after sector %d, at least 4 needed", later,
             want.converge_zone, want.converge_after);
    return check_failed(text);
  }
  double settled[3][WRC_NS_PATTERNS];
  for (int c = 0; c < WRC_NS_PATTERNS; c++) {
    settled[0][c] = settled[1][c] = settled[2][c] = 0.0;
    for (int r = from; r < n; r++) {
      if (nt.record_sent[r]) {
        settled[0][c] += nt.record[r].p1[c] / (double)later;
        settled[1][c] += nt.record[r].p2[c] / (double)later;
        settled[2][c] += nt.record[r].var[c] / (double)later;
      }
    }
  }
  int first_within = -1;
  for (int r = 0; r < n; r++) {
    if (!nt.record_sent[r]) {
      printf("noise converge: sector %d of zone %d, cycle %lld, snr %.2f dB, record withheld\n", r,
             want.converge_zone, (long long)nt.record_cycle[r], nt.record_snr[r] / 16.0);
      continue;
    }
    double worst_p = 0.0;
    double worst_v = 0.0;
    for (int c = 0; c < WRC_NS_PATTERNS; c++) {
      double d1 = fabs(nt.record[r].p1[c] - settled[0][c]);
      double d2 = fabs(nt.record[r].p2[c] - settled[1][c]);
      double dv = fabs(nt.record[r].var[c] - settled[2][c]);
      worst_p = d1 > worst_p ? d1 : worst_p;
      worst_p = d2 > worst_p ? d2 : worst_p;
      worst_v = dv > worst_v ? dv : worst_v;
    }
    int within = worst_p <= WRC_NS_CONVERGE_P && worst_v <= WRC_NS_CONVERGE_V;
    printf("noise converge: sector %d of zone %d, cycle %lld, snr %.2f dB, worst distance %.2f predictor and %.2f "
           "variance codes%s\n",
           r, want.converge_zone, (long long)nt.record_cycle[r], nt.record_snr[r] / 16.0, worst_p, worst_v,
           within ? "" : ", outside");
    if (within && first_within < 0) {
      first_within = r;
    }
    if (!within) {
      first_within = -1;
    }
    if (r >= want.converge_after && !within) {
      bad++;
    }
  }
  printf("noise converge: settled p1");
  for (int c = 0; c < WRC_NS_PATTERNS; c++) printf(" %.1f", settled[0][c]);
  printf(", p2");
  for (int c = 0; c < WRC_NS_PATTERNS; c++) printf(" %.1f", settled[1][c]);
  printf(", var");
  for (int c = 0; c < WRC_NS_PATTERNS; c++) printf(" %.1f", settled[2][c]);
  printf("\nnoise converge: within %d predictor and %d variance codes from sector %d on, required from sector %d\n",
         WRC_NS_CONVERGE_P, WRC_NS_CONVERGE_V, first_within, want.converge_after);
  if (bad) {
    bad = check_failed("a record past the stated number of sectors is outside the tolerance");
  }

  /* the double-precision least-squares estimate of the same sectors */
  wrc_dns_result_t reference;
  wrc_ns_coef_t codes;
  wrc_dns_solve(&nt.reference, &reference);
  wrc_dns_codes(&reference, &codes);
  printf("noise converge: double-precision estimate over %d sectors, p1", nt.reference_sectors);
  for (int c = 0; c < WRC_NS_PATTERNS; c++) printf(" %d", codes.p1[c]);
  printf(", p2");
  for (int c = 0; c < WRC_NS_PATTERNS; c++) printf(" %d", codes.p2[c]);
  printf(", var");
  for (int c = 0; c < WRC_NS_PATTERNS; c++) printf(" %d", codes.var[c]);
  printf("\n");
  if (nt.reference_sectors == 0) {
    bad += check_failed("no sector entered the double-precision estimate");
  }
  return bad;
}

int wrc_noise_top_end(void) {
  int bad = 0;
  const char *error = wrc_ns_error(nt.ns);
  printf("noise stats: %lld records, %lld withheld, %lld reports, %lld discards (%lld of them lost slots), %lld "
         "asperities, %lld fields compared, %lld mismatches\n",
         nt.records, nt.withheld, nt.reports, nt.discards, nt.lost, nt.ta_events, nt.ns_compared, nt.ns_mismatches);
  printf("noise stats: %lld records whose last decision beat came after a later sector start took their seq, %lld "
         "sectors lost their slot although the word their beat needed was not written again\n", nt.stale,
         nt.lost_unwritten);
  if (want.min_stale >= 0 && nt.stale < want.min_stale) {
    printf("noise stats: %lld records whose last decision beat came after their seq was taken again, the case needs "
           "at least %d\n", nt.stale, want.min_stale);
    bad++;
  }
  if (want.min_lost_unwritten >= 0 && nt.lost_unwritten < want.min_lost_unwritten) {
    printf("noise stats: %lld sectors lost their slot to words not written again, the case needs at least %d\n",
           nt.lost_unwritten, want.min_lost_unwritten);
    bad++;
  }
  if (want.min_lost >= 0 && nt.lost < want.min_lost) {
    printf("noise stats: %lld sectors lost their slot, the case needs at least %d to exercise the rule\n", nt.lost,
           want.min_lost);
    bad++;
  }
  printf("noise gear: %lld records in a coarse gear, %lld in a fine gear, %lld returns to a coarse gear, %lld records "
         "sent past an estimate of an earlier epoch\n",
         nt.coarse_records, nt.fine_records, nt.regears, nt.fresh);
  const struct {
    int need;
    long long seen;
    const char *what;
  } gear_rules[] = {
      {want.min_coarse, nt.coarse_records, "records in a coarse gear"},
      {want.min_fine, nt.fine_records, "records in a fine gear"},
      {want.min_regear, nt.regears, "returns to a coarse gear"},
      {want.min_fresh, nt.fresh, "records sent past an estimate of an earlier epoch"},
  };
  for (unsigned i = 0; i < sizeof(gear_rules) / sizeof(gear_rules[0]); i++) {
    if (gear_rules[i].need >= 0 && gear_rules[i].seen < gear_rules[i].need) {
      printf("noise gear: %lld %s, the case needs at least %d to exercise the rule\n", gear_rules[i].seen,
             gear_rules[i].what, gear_rules[i].need);
      bad++;
    }
  }
  if (want.min_withheld >= 0 && nt.withheld < want.min_withheld) {
    printf("noise stats: %lld records withheld, the case needs at least %d to exercise the rule\n", nt.withheld,
           want.min_withheld);
    bad++;
  }
  if (nt.reports) {
    const wrc_ns_stat_t *r = &nt.last_report.stat;
    printf("noise stats: last report seq %d, snr %d/16 dB over %d bits, mse", r->seq, r->snr, r->bits);
    for (int c = 0; c < WRC_NS_PATTERNS; c++) {
      printf(" %u", r->mse[c]);
    }
    printf("\n");
  }
  if (nt.due_count > 0) {
    printf("noise stats: %d results of the model not presented by the end of the run\n", nt.due_count);
    bad++;
  }
  if (error) {
    printf("noise stats: the model refused its input, %s\n", error);
    bad++;
  }
  bad += nt.ns_mismatches != 0;
  bad += check_asperities();
  if (want.converge_zone >= 0) {
    bad += check_convergence();
  }
  free(nt.log);
  free(nt.record);
  free(nt.record_cycle);
  free(nt.record_snr);
  free(nt.record_sent);
  wrc_ns_free(nt.ns);
  nt.ns = NULL;
  if (!nt.enabled) {
    return bad;
  }
  bad += nt.mismatches != 0;
  int waiting = (int)(nt.tail - nt.head);
  printf("noise llr: %d packets, %lld llr beats and %lld ns beats compared with the detector model, %lld erased "
         "lanes, %d packets still open or waiting, %lld mismatches\n",
         nt.packets, nt.llr_beats, nt.ns_beats, nt.erased_lanes, waiting, nt.mismatches);
  if (nt.packets == 0) {
    printf("noise llr: no packet was compared\n");
    bad++;
  }
  for (; nt.head < nt.tail; nt.head++) {
    free_sector(nt.queue[nt.head % QUEUE]);
  }
  memset(&nt, 0, sizeof(nt));
  return bad;
}
