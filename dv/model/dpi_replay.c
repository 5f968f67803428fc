#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "channel.h"
#include "replay_model.h"
#include "wrc_model.h"

#define RP_SECTORS 512
#define RP_PACKETS 1024
#define RP_WORDS (36864 / 4 + 64)
#define RP_LINE_LIMIT 4096
#define RP_REPORT_LIMIT 16
#define RP_STREAM_LINE 0
#define RP_STREAM_REPLAY 1

#define REG_IRQ_RAW 0x100
#define REG_LLR_OVERFLOW_COUNT 0x12c
#define REG_RP_SLOTS 0x140
#define REG_RP_SLOT_TAGS 0x144
#define REG_RP_EXT_TAGS 0x148
#define REG_RP_COUNT_CLEAR 0x14c
#define REG_RP_REPLAY_COUNT 0x150
#define REG_RP_EXT_DROP_COUNT 0x154
#define REG_RP_EXT_LENGTH_COUNT 0x158
#define REG_SETTLE 8
enum { EVENT_DONE, EVENT_DROP, EVENT_LENGTH, EVENT_START, EVENT_OVERFLOW, EVENT_KINDS };

extern wrc_channel_t *sp_channel_handle(void);
extern int sp_top_fr_sos_due(int *tag);

/* one sector as the sample buffer receives it from fr_* */
typedef struct {
  int tag;
  int zone;
  int words;
  uint32_t *data;
  uint32_t *sb;
  uint64_t desc;
  wrc_np_coef_t coef;
  int table_taken;
  int closed;
  int aborted;
  int slot;
  int channel_index;
  int modelled;
  wrc_det_packet_t line;
  /* observed line packet */
  int beats;
  int compared;
  int alloc;
  wrc_llr_beat_t *seen;
  int line_done;
  int order_done;
  int abandoned;
  int passes;
  int64_t line_end;
  int64_t sos_cycle;
  int overflowed;
  int dropped;
} rp_sector_t;

/* one extrinsic packet of the decoder model, and the replay it asks for */
typedef struct {
  int tag;
  int sector;               /* sector it names, -1 for a made-up tag */
  int pass;
  int beats;
  uint32_t *data;
  uint8_t keep_last;
  int prior_bits;
  int8_t *prior;
  int length_error;
  int64_t ready;
  int sent;
  int outcome;
  int slot;
  int presented;
  int64_t present_cycle;
  int looked_up;
  int started;
  int64_t first_accept;
  int64_t last_accept;
  int modelled;
  wrc_det_packet_t expect;
  int received;
  int order_done;
  int done;
  int abandoned;
  int64_t done_cycle;
  int replay_sector;        /* sector whose slot holds the replayed samples */
  int locked;
  int zero_prior;
  uint32_t *seen_data;
  int want_sos;             /* fr_ sector whose SOS word times the first beat, -1 for none */
  int want_offset;
  int placement_checked;
} rp_ext_t;

typedef struct {
  int64_t at;
  int tag;
  int sector;
  int beats;
  int extra;
  int prior;
  int after;
  int trigger;              /* sector whose line packet starts the clock, default the sector itself */
  int sos;                  /* fr_ sector whose SOS word the first beat is timed against */
  int offset;               /* cycles from that SOS word to the first beat */
  int used;
} rp_script_t;

static struct {
  int started;
  int64_t cycle;
  int in_reset;
  int resets;
  uint64_t seed;
  wrc_rp_table_t table;

  rp_sector_t sector[RP_SECTORS];
  int sectors;
  int fr_open;
  int line_open;

  rp_ext_t ext[RP_PACKETS];
  int exts;
  int ext_head;
  int ext_valid;
  int stall;
  uint64_t draws;

  /* decoder settings */
  int enabled;
  int share;
  int every;
  int min_bits;
  int repeat;
  int queue_max;
  int delay_min;
  int delay_max;
  int gap;
  int gap_max;
  int prior_mode;
  int iterations;
  int early;
  int after_reset;
  int expect_changed;
  int64_t max_time;
  int expect_better;
  int expect_replays;
  int expect_drops;
  int expect_length;
  int expect_reuse;
  int expect_late_fields;
  int reuses;
  int late_fields;          /* sectors whose zone fields changed between the SOS word and the take */
  int64_t hold;
  int64_t hold_start;
  int64_t hold_until;
  int64_t expect_ext_stall;
  int64_t ext_stall;
  int64_t ext_stall_max;
  long long line_equal_beats;
  int64_t event_cycle[EVENT_KINDS][RP_PACKETS];
  int events[EVENT_KINDS];
  int event_tag[EVENT_KINDS][RP_PACKETS];
  int64_t slot_event;
  int64_t flag_event[WRC_RP_SLOTS];
  long long register_checks;
  rp_script_t script[64];
  int scripts;

  /* results */
  int failures;
  int drops;
  int drops_unknown;
  int drops_unreplayable;
  int length_errors;
  int64_t first_drop;
  int64_t first_length;
  int replays;
  long long line_beats;
  long long replay_beats;
  long long changed_decisions;
  long long line_errors;
  long long replay_errors;
  int64_t replay_time_max;
  int64_t replay_load_max;
  int64_t replay_time_sum;
  int64_t replay_load_sum;
  int replay_times;
  int64_t last_irq_read;
  uint32_t last_irq_raw;
  int64_t last_reset_end;
  int probe;
  int64_t probe_accept;
  int order_packets[2];

  /* sector whose SOS word has yet to take its slot */
  int take_due;
  /* oldest sector whose table set the detector bank has yet to take */
  int table_next;

  /* replay_end was seen, and the lock falls after the take of its cycle */
  int release_due;

  /* line stream hold and line overflows */
  int llr_hold_sector;
  int64_t llr_hold_start;
  int llr_release_sector;
  int64_t llr_release_after;
  int64_t llr_hold_from;
  int64_t llr_hold_until;
  int expect_overflows;
  int overflow_after;
  int overflow_events;
  int64_t first_overflow_event;
  int overflow_packets;
  int overflow_drops;
  int64_t first_overflow;
  int expect_ready;
  int ready_reads;
  int overflow_pending;

  /* fr_ sector whose SOS word must come while a replay's extrinsic packet is taken */
  int expect_loading;
} rp;

static void fail(const char *text) {
  rp.failures++;
  if (rp.failures <= RP_REPORT_LIMIT) printf("REPLAY cycle %lld: %s\n", (long long)rp.cycle, text);
}

static uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

static int draw(int n) { return n <= 1 ? 0 : (int)(mix(rp.seed ^ 0x6c647063ULL << 32 ^ rp.draws++) % (uint64_t)n); }

/* case lines "replay <key=value ...>"; the sample-path loader skips them */
static int set_key(rp_script_t *request, const char *key, long value) {
  if (request) {
    if (!strcmp(key, "at")) request->at = value;
    else if (!strcmp(key, "tag")) request->tag = (int)value;
    else if (!strcmp(key, "sector")) request->sector = (int)value;
    else if (!strcmp(key, "beats")) request->beats = (int)value;
    else if (!strcmp(key, "extra")) request->extra = (int)value;
    else if (!strcmp(key, "prior")) request->prior = (int)value;
    else if (!strcmp(key, "after")) request->after = (int)value;
    else if (!strcmp(key, "trigger")) request->trigger = (int)value;
    else if (!strcmp(key, "sos")) request->sos = (int)value;
    else if (!strcmp(key, "offset")) request->offset = (int)value;
    else return -1;
    return 0;
  }
  if (!strcmp(key, "share")) rp.share = (int)value;
  else if (!strcmp(key, "every")) rp.every = (int)value;
  else if (!strcmp(key, "min_bits")) rp.min_bits = (int)value;
  else if (!strcmp(key, "repeat")) rp.repeat = (int)value;
  else if (!strcmp(key, "queue_max")) rp.queue_max = (int)value;
  else if (!strcmp(key, "delay_min")) rp.delay_min = (int)value;
  else if (!strcmp(key, "delay_max")) rp.delay_max = (int)value;
  else if (!strcmp(key, "gap")) rp.gap = (int)value;
  else if (!strcmp(key, "gap_max")) rp.gap_max = (int)value;
  else if (!strcmp(key, "prior")) rp.prior_mode = (int)value;
  else if (!strcmp(key, "iterations")) rp.iterations = (int)value;
  else if (!strcmp(key, "early")) rp.early = (int)value;
  else if (!strcmp(key, "after_reset")) rp.after_reset = (int)value;
  else if (!strcmp(key, "expect_changed")) rp.expect_changed = (int)value;
  else if (!strcmp(key, "max_time")) rp.max_time = value;
  else if (!strcmp(key, "expect_better")) rp.expect_better = (int)value;
  else if (!strcmp(key, "expect_replays")) rp.expect_replays = (int)value;
  else if (!strcmp(key, "expect_drops")) rp.expect_drops = (int)value;
  else if (!strcmp(key, "expect_length")) rp.expect_length = (int)value;
  else if (!strcmp(key, "expect_reuse")) rp.expect_reuse = (int)value;
  else if (!strcmp(key, "expect_late_fields")) rp.expect_late_fields = (int)value;
  else if (!strcmp(key, "hold")) rp.hold = value;
  else if (!strcmp(key, "hold_start")) rp.hold_start = value;
  else if (!strcmp(key, "expect_ext_stall")) rp.expect_ext_stall = value;
  else if (!strcmp(key, "seed")) rp.seed = (uint64_t)value;
  else if (!strcmp(key, "llr_hold_sector")) rp.llr_hold_sector = (int)value;
  else if (!strcmp(key, "llr_hold_start")) rp.llr_hold_start = value;
  else if (!strcmp(key, "llr_release_sector")) rp.llr_release_sector = (int)value;
  else if (!strcmp(key, "llr_release_after")) rp.llr_release_after = value;
  else if (!strcmp(key, "expect_overflows")) rp.expect_overflows = (int)value;
  else if (!strcmp(key, "overflow_after")) rp.overflow_after = (int)value;
  else if (!strcmp(key, "expect_ready")) rp.expect_ready = (int)value;
  else if (!strcmp(key, "expect_loading")) rp.expect_loading = (int)value;
  else return -1;
  return 0;
}

static int parse_line(char *rest) {
  char *save = NULL;
  char *kind = strtok_r(rest, " \t\r\n", &save);
  rp_script_t *request = NULL;
  if (!kind) return -1;
  if (!strcmp(kind, "request")) {
    if (rp.scripts == 64) return -1;
    request = &rp.script[rp.scripts++];
    memset(request, 0, sizeof(*request));
    request->at = -1;
    request->tag = -1;
    request->sector = -1;
    request->beats = -1;
    request->prior = -1;
    request->after = -1;
    request->trigger = -1;
    request->sos = -1;
  } else if (strcmp(kind, "decoder")) {
    return -1;
  }
  for (char *item = strtok_r(NULL, " \t\r\n", &save); item; item = strtok_r(NULL, " \t\r\n", &save)) {
    char *equals = strchr(item, '=');
    if (!equals) return -1;
    *equals = '\0';
    char *end = NULL;
    long value = strtol(equals + 1, &end, 0);
    if (*end != '\0' || set_key(request, item, value)) return -1;
  }
  return 0;
}

int rp_begin(const char *path, int seed) {
  for (int i = 0; i < rp.sectors; i++) {
    free(rp.sector[i].data);
    free(rp.sector[i].sb);
    free(rp.sector[i].seen);
    wrc_det_free(&rp.sector[i].line);
  }
  for (int i = 0; i < rp.exts; i++) {
    free(rp.ext[i].data);
    free(rp.ext[i].prior);
    free(rp.ext[i].seen_data);
    wrc_det_free(&rp.ext[i].expect);
  }
  memset(&rp, 0, sizeof(rp));
  rp.seed = (uint64_t)seed;
  rp.share = 100;
  rp.every = 1;
  rp.delay_min = 100;
  rp.delay_max = 1500;
  rp.gap = 5;
  rp.gap_max = 20;
  rp.iterations = 1;
  rp.fr_open = -1;
  rp.line_open = -1;
  rp.first_drop = -1;
  rp.first_length = -1;
  rp.last_irq_read = -1;
  rp.expect_replays = -1;
  rp.expect_drops = -1;
  rp.expect_length = -1;
  rp.hold_until = -1;
  rp.probe = -1;
  rp.probe_accept = -1;
  rp.take_due = -1;
  rp.llr_hold_sector = -1;
  rp.llr_release_sector = -1;
  rp.llr_hold_from = -1;
  rp.llr_hold_until = -1;
  rp.expect_overflows = -1;
  rp.overflow_after = -1;
  rp.first_overflow_event = -1;
  rp.first_overflow = -1;
  rp.expect_ready = -1;
  rp.expect_loading = -1;
  FILE *file = fopen(path, "r");
  if (!file) return -1;
  char line[512];
  int status = 0;
  while (status == 0 && fgets(line, sizeof(line), file)) {
    char *hash = strchr(line, '#');
    if (hash) *hash = '\0';
    char *rest = line + strspn(line, " \t");
    if (strncmp(rest, "replay", 6) || (rest[6] != ' ' && rest[6] != '\t')) continue;
    rp.enabled = 1;
    status = parse_line(rest + 7);
    if (status) printf("REPLAY: case line not understood: %s", line);
  }
  fclose(file);
  rp.started = status == 0;
  return status;
}

int rp_enabled(void) { return rp.enabled; }

static int channel_sector_of(int tag, int nth) {
  wrc_channel_t *ch = sp_channel_handle();
  int seen = 0;
  for (int i = 0; ch && i < wrc_channel_sector_count(ch); i++) {
    if (wrc_channel_sector(ch, i)->tag != tag) continue;
    if (seen++ == nth) return i;
  }
  return -1;
}

static void add_event(int kind, int tag) {
  if (rp.events[kind] < RP_PACKETS) {
    rp.event_cycle[kind][rp.events[kind]] = rp.cycle;
    rp.event_tag[kind][rp.events[kind]] = tag;
    rp.events[kind]++;
  }
}

static void compare_line(rp_sector_t *s);

static void rp_abandon_all(void) {
  for (int i = 0; i < rp.sectors; i++) {
    rp_sector_t *s = &rp.sector[i];
    if (!s->line_done) s->abandoned = 1;
  }
  for (int i = rp.ext_head; i < rp.exts; i++) rp.ext[i].abandoned = 1;
  for (int i = 0; i < rp.exts; i++) {
    if (rp.ext[i].outcome == WRC_EXT_REPLAY && !rp.ext[i].done) rp.ext[i].abandoned = 1;
  }
  rp.ext_head = rp.exts;
  rp.fr_open = -1;
  rp.line_open = -1;
  rp.ext_valid = 0;
  rp.stall = 0;
  rp.take_due = -1;
  rp.table_next = rp.sectors;
  rp.release_due = 0;
  rp.first_overflow = -1;
  rp.overflow_pending = 0;
  memset(rp.events, 0, sizeof(rp.events));
  rp.slot_event = rp.cycle;
  wrc_rp_reset(&rp.table);
}

static void check_placement(rp_ext_t *e) {
  char text[200];
  const rp_sector_t *s = &rp.sector[e->want_sos];
  int64_t got = e->present_cycle - s->sos_cycle;
  e->placement_checked = 1;
  if (got != e->want_offset) {
    snprintf(text, sizeof(text), "extrinsic packet tag %d first presented %lld cycles from the SOS word of fr_ "
             "sector %d, the case wants %d", e->tag, (long long)got, e->want_sos, e->want_offset);
    fail(text);
    return;
  }
  printf("replay: extrinsic packet tag %d first presented in cycle %lld, %lld cycles from the SOS word of fr_ "
         "sector %d (tag %d) in cycle %lld\n", e->tag, (long long)e->present_cycle, (long long)got, e->want_sos,
         s->tag, (long long)s->sos_cycle);
}

/* the SOS word of fr_ sector index, in the cycle before this one */
static void sos_seen(int index) {
  const rp_sector_t *s = &rp.sector[index];
  if (index == rp.llr_hold_sector) {
    rp.llr_hold_from = s->sos_cycle + rp.llr_hold_start;
    printf("replay: m_axis_llr held from cycle %lld\n", (long long)rp.llr_hold_from);
  }
  if (index == rp.llr_release_sector) {
    rp.llr_hold_until = s->sos_cycle + rp.llr_release_after;
    printf("replay: m_axis_llr released in cycle %lld, %lld cycles after the SOS word of fr_ sector %d\n",
           (long long)rp.llr_hold_until, (long long)rp.llr_release_after, index);
  }
  for (int i = 0; i < rp.exts; i++) {
    rp_ext_t *e = &rp.ext[i];
    if (e->want_sos == index && e->presented && !e->placement_checked) check_placement(e);
  }
}

/* a sector start has taken its slot */
static void take_slot(int index, int slot, int held) {
  char text[160];
  rp_sector_t *s = &rp.sector[index];
  int before = -1;
  s->slot = slot;
  if (s->slot >= 0 && index > 0 && rp.sector[index - 1].slot == s->slot) before = index - 1;
  rp.reuses += before >= 0;
  printf("replay: cycle %lld sector tag %d takes slot %d, slots held by replays 0x%x%s\n", (long long)s->sos_cycle,
         s->tag, s->slot, held, before >= 0 ? ", the slot of the sector before it" : "");
  rp.slot_event = rp.cycle;
  if (s->slot < 0) {
    snprintf(text, sizeof(text), "sector tag %d started with every slot held", s->tag);
    fail(text);
  }
}

/* the line packet of a closed sector whose table set is known */
static void model_line(rp_sector_t *s) {
  char text[200];
  wrc_det_sector_t in = {s->words, s->data, s->sb, s->desc, s->coef};
  if (wrc_det_sector(&in, &s->line) != 0) {
    snprintf(text, sizeof(text), "sector tag %d: the detector model refused the fr_ stream: %s", s->tag,
             s->line.text);
    fail(text);
  } else {
    s->modelled = 1;
  }
  compare_line(s);
}

/* fr_* word of the sector stream, as the sample buffer and the detector bank see it */
void rp_fr(int data, int sb, long long desc) {
  if (!rp.enabled || rp.in_reset) return;
  if (sb >> WRC_SB_SOS & 1) {
    if (rp.sectors == RP_SECTORS) return;
    rp.fr_open = rp.sectors++;
    rp_sector_t *s = &rp.sector[rp.fr_open];
    memset(s, 0, sizeof(*s));
    s->tag = wrc_sb_tag((uint32_t)sb);
    s->zone = wrc_sb_zone((uint32_t)sb);
    s->desc = (uint64_t)desc;
    s->data = calloc(RP_WORDS, sizeof(uint32_t));
    s->sb = calloc(RP_WORDS, sizeof(uint32_t));
    int earlier = 0;
    for (int i = 0; i < rp.fr_open; i++) earlier += rp.sector[i].tag == s->tag;
    s->channel_index = channel_sector_of(s->tag, earlier);
    s->slot = -1;
    s->sos_cycle = rp.cycle - 1;
    rp.take_due = rp.fr_open;
    sos_seen(rp.fr_open);
  }
  if (rp.fr_open < 0) return;
  rp_sector_t *s = &rp.sector[rp.fr_open];
  if (s->words < RP_WORDS) {
    s->data[s->words] = (uint32_t)data;
    s->sb[s->words] = (uint32_t)sb;
    s->words++;
  }
  if (sb >> WRC_SB_EOS & 1) {
    s->closed = 1;
    s->aborted = sb >> WRC_SB_ABORT & 1;

    /* a sector that ends before its table set is taken is modelled at the take */
    if (s->table_taken) model_line(s);
    wrc_rp_sector_end(&rp.table, s->slot, !s->aborted && (s->modelled || !s->table_taken));
    rp.slot_event = rp.cycle;
    rp.fr_open = -1;
  }
}

/*
 * The table set of the oldest waiting sector, with the zone fields of the
 * cycle in which the detector bank takes it, two cycles after the SOS word.
 */
void rp_table_take(int tag, int zone, const wrc_ns_coef_t *at_sos, const wrc_ns_coef_t *at_take) {
  char text[160];
  if (!rp.enabled || rp.in_reset) return;
  if (rp.table_next >= rp.sectors) {
    if (rp.sectors == RP_SECTORS) return;
    snprintf(text, sizeof(text), "table set of tag %d taken with no sector waiting for one", tag);
    fail(text);
    return;
  }
  rp_sector_t *s = &rp.sector[rp.table_next++];
  if (s->tag != tag || s->zone != zone) {
    snprintf(text, sizeof(text), "table set of tag %d zone %d taken for the sector of tag %d zone %d", tag, zone,
             s->tag, s->zone);
    fail(text);
    return;
  }
  memcpy(s->coef.p1, at_take->p1, sizeof(s->coef.p1));
  memcpy(s->coef.p2, at_take->p2, sizeof(s->coef.p2));
  memcpy(s->coef.var, at_take->var, sizeof(s->coef.var));
  s->table_taken = 1;
  if (memcmp(at_sos, at_take, sizeof(*at_take)) != 0) {
    rp.late_fields++;
    printf("replay: cycle %lld table set of tag %d taken with zone %d fields other than at its SOS word\n",
           (long long)rp.cycle, tag, zone);
  }
  if (s->closed) model_line(s);
}

static int same_beat(const wrc_llr_beat_t *a, const wrc_llr_beat_t *b) {
  return a->tdata == b->tdata && a->tkeep == b->tkeep && a->tlast == b->tlast && a->tuser == b->tuser;
}

static void compare_line(rp_sector_t *s) {
  char text[200];
  if (!s->modelled) return;
  for (; s->compared < s->beats; s->compared++) {
    int k = s->compared;
    const wrc_llr_beat_t *got = &s->seen[k];
    wrc_llr_beat_t closing;

    /* a packet that lost beats ends on the codeword's own last beat, flagged */
    int lost = got->tlast && (got->tuser >> WRC_TUSER_OVERFLOW & 1) && k < s->line.beats - 1;
    const wrc_llr_beat_t *want = lost ? &s->line.beat[s->line.beats - 1] : k < s->line.beats ? &s->line.beat[k] : NULL;
    if (want && got->tlast && (got->tuser >> WRC_TUSER_OVERFLOW & 1)) {
      closing = *want;
      closing.tuser |= 1u << WRC_TUSER_OVERFLOW;
      want = &closing;
    }
    if (!want || !same_beat(want, got)) {
      snprintf(text, sizeof(text), "line tag %d beat %d: expected %08x/%x/%d/%04x, seen %08x/%x/%d/%04x", s->tag,
               k, want ? want->tdata : 0, want ? want->tkeep : 0, want ? want->tlast : 0, want ? want->tuser : 0,
               got->tdata, got->tkeep, got->tlast, got->tuser);
      fail(text);
    }
  }
}

static void queue_ext(int tag, int sector, int pass, const int8_t *prior, int bits, int beats, int extra, int64_t ready) {
  if (rp.exts == RP_PACKETS) return;
  rp_ext_t *e = &rp.ext[rp.exts++];
  memset(e, 0, sizeof(*e));
  e->tag = tag;
  e->sector = sector;
  e->pass = pass;
  e->ready = ready;
  e->slot = -1;
  e->replay_sector = -1;
  e->want_sos = -1;
  int full = (bits + 3) / 4;
  if (beats < 0) beats = full;
  e->beats = beats + extra;
  if (e->beats < 1) e->beats = 1;
  e->data = calloc((size_t)e->beats, sizeof(uint32_t));
  e->prior = calloc((size_t)(4 * e->beats + 4), 1);
  e->keep_last = 0xf;
  if (e->beats == full && bits % 4) e->keep_last = (uint8_t)((1 << (bits % 4)) - 1);
  for (int k = 0; k < e->beats; k++) {
    for (int i = 0; i < 4; i++) {
      int b = 4 * k + i;
      int value = prior && b < bits ? prior[b] : 0;
      if (k == e->beats - 1 && !(e->keep_last >> i & 1)) value = 0;
      e->data[k] |= (uint32_t)(uint8_t)value << (8 * i);
      e->prior[b] = (int8_t)value;
    }
  }
  /* priors reach only the codeword bits that were sent */
  e->prior_bits = 4 * beats < bits ? 4 * beats : bits;
  e->length_error = beats != full || extra != 0;
}

static void request_replay(int index, int pass, const int8_t *llr, int64_t ready, int mode) {
  rp_sector_t *s = &rp.sector[index];
  int bits = s->line.received > 0 ? s->line.received : s->line.length;
  if (bits <= 0) return;
  int8_t *prior = calloc((size_t)bits, 1);
  const uint8_t *truth = NULL;
  wrc_channel_t *ch = sp_channel_handle();
  if (ch && s->channel_index >= 0) {
    const wrc_sector_t *sec = wrc_channel_sector(ch, s->channel_index);
    if (sec->cw_len >= bits) truth = sec->cw;
  }
  wrc_rp_priors(mode, rp.seed, s->tag, pass, llr, truth, bits, prior);
  queue_ext(s->tag, index, pass, prior, bits, -1, 0, ready);
  rp.ext[rp.exts - 1].zero_prior = mode == WRC_PRIOR_ZERO;
  s->passes = pass;
  free(prior);
}

/* packets not yet sent and replays still running */
static int queued(void) {
  int n = rp.exts - rp.ext_head;
  for (int i = 0; i < rp.ext_head; i++)
    n += rp.ext[i].outcome == WRC_EXT_REPLAY && rp.ext[i].started && !rp.ext[i].done && !rp.ext[i].abandoned;
  return n;
}

static void decide_line(int index) {
  rp_sector_t *s = &rp.sector[index];
  if (!rp.enabled || rp.early || rp.share == 0 || !s->modelled) return;
  if (rp.every > 1 && index % rp.every) return;
  if (s->line.received < rp.min_bits) return;
  if (rp.queue_max > 0 && queued() >= rp.queue_max) return;
  if (draw(100) >= rp.share) return;
  int64_t ready = rp.cycle + rp.delay_min + draw(rp.delay_max - rp.delay_min + 1);

  /* a packet sent again right behind the first reserves the locked slot, so the replays follow each other */
  for (int n = 0; n < (rp.repeat > 1 ? rp.repeat : 1); n++) request_replay(index, 1, s->line.llr, ready, rp.prior_mode);
}

/* an accepted beat of m_axis_llr */
void rp_line_beat(int data, int keep, int last, int user) {
  char text[160];
  if (!rp.enabled) return;
  rp.line_beats++;
  int tag = user & 0xff;
  if (rp.line_open < 0) {
    for (int i = 0; i < rp.sectors; i++) {
      rp_sector_t *s = &rp.sector[i];
      if (s->tag == tag && !s->line_done && !s->abandoned && s->beats == 0) {
        rp.line_open = i;
        break;
      }
    }
    if (rp.line_open < 0) {
      snprintf(text, sizeof(text), "line beat with tag %d matches no sector", tag);
      fail(text);
      return;
    }
    rp_sector_t *s = &rp.sector[rp.line_open];
    if (rp.early && rp.enabled && (rp.every <= 1 || rp.line_open % rp.every == 0) &&
        (rp.queue_max <= 0 || queued() < rp.queue_max)) {
      /* the sector is still being written: its priors cannot come from its llrs */
      int bits = (int)(s->desc >> 16 & 0xffff);
      int8_t *prior = calloc((size_t)bits, 1);
      wrc_rp_priors(WRC_PRIOR_HASH, rp.seed, s->tag, 1, NULL, NULL, bits, prior);
      queue_ext(s->tag, rp.line_open, 1, prior, bits, -1, 0, rp.cycle + rp.delay_min);
      s->passes = 1;
      free(prior);
    }
  }
  rp_sector_t *s = &rp.sector[rp.line_open];
  if (s->beats == s->alloc) {
    s->alloc = s->alloc ? 2 * s->alloc : 1024;
    s->seen = realloc(s->seen, (size_t)s->alloc * sizeof(wrc_llr_beat_t));
  }
  wrc_llr_beat_t *beat = &s->seen[s->beats++];
  memset(beat, 0, sizeof(*beat));
  beat->tdata = (uint32_t)data;
  beat->tkeep = (uint8_t)keep;
  beat->tlast = (uint8_t)last;
  beat->tuser = (uint16_t)user;
  compare_line(s);
  if (last) {
    s->line_done = 1;
    s->line_end = rp.cycle;
    if (user >> WRC_TUSER_OVERFLOW & 1) {
      s->overflowed = 1;
      rp.overflow_packets++;
      add_event(EVENT_OVERFLOW, s->tag);
      if (rp.first_overflow < 0) rp.first_overflow = rp.cycle;
      rp.slot_event = rp.cycle;
      wrc_rp_line_overflow(&rp.table, (int)(s - rp.sector));
      rp.overflow_pending = 0;
      printf("replay: cycle %lld line packet tag %d closed with the overflow flag after %d beats\n",
             (long long)rp.cycle, s->tag, s->beats);
    }
    if (s->modelled && s->compared < s->line.beats && !s->overflowed) {
      snprintf(text, sizeof(text), "line tag %d: packet of %d beats, %d expected", s->tag, s->beats, s->line.beats);
      fail(text);
    }
    rp.line_open = -1;
    decide_line((int)(s - rp.sector));
  }
}

static rp_ext_t *replay_head(void) {
  for (int i = 0; i < rp.exts; i++) {
    rp_ext_t *e = &rp.ext[i];
    if (e->outcome == WRC_EXT_REPLAY && e->started && !e->done && !e->abandoned) return e;
  }
  return NULL;
}

static void model_replay(rp_ext_t *e) {
  char text[240];
  const rp_sector_t *s = &rp.sector[e->replay_sector];
  wrc_det_sector_t in = {s->words, s->data, s->sb, s->desc, s->coef};
  if (wrc_rp_packet(&in, e->prior, e->prior_bits, e->length_error, &e->expect) != 0) {
    snprintf(text, sizeof(text), "replay of tag %d: model refused the slot: %s", e->tag, e->expect.text);
    fail(text);
    return;
  }
  e->modelled = 1;
}

/* an accepted beat of m_axis_rllr */
void rp_replay_beat(int data, int keep, int last, int user) {
  char text[200];
  if (!rp.started) return;
  rp.replay_beats++;
  if (!rp.enabled) {
    fail("replay beat in a run without extrinsic packets");
    return;
  }
  rp_ext_t *e = replay_head();
  if (!e) {
    snprintf(text, sizeof(text), "replay beat with tag %d while no replay was requested", user & 0xff);
    fail(text);
    return;
  }
  if (!e->modelled) model_replay(e);
  wrc_llr_beat_t got = {(uint32_t)data, (uint8_t)keep, (uint8_t)last, (uint16_t)user, 0};
  int k = e->received++;
  if (e->zero_prior) {
    e->seen_data = realloc(e->seen_data, (size_t)e->received * sizeof(uint32_t));
    e->seen_data[k] = (uint32_t)data;
  }
  const wrc_llr_beat_t *want = e->modelled && k < e->expect.beats ? &e->expect.beat[k] : NULL;
  if (!want || !same_beat(want, &got)) {
    snprintf(text, sizeof(text), "replay tag %d pass %d beat %d: expected %08x/%x/%d/%04x, seen %08x/%x/%d/%04x",
             e->tag, e->pass, k, want ? want->tdata : 0, want ? want->tkeep : 0, want ? want->tlast : 0,
             want ? want->tuser : 0, got.tdata, got.tkeep, got.tlast, got.tuser);
    fail(text);
  }
  if (!last) return;
  e->done = 1;
  e->done_cycle = rp.cycle;
  rp.replays++;
  add_event(EVENT_DONE, e->tag);
  if (e->modelled && e->received != e->expect.beats) {
    snprintf(text, sizeof(text), "replay tag %d: %d beats, %d expected", e->tag, e->received, e->expect.beats);
    fail(text);
  }
  if (e->locked) {
    e->locked = 0;
    rp.flag_event[e->slot] = rp.cycle;
    wrc_rp_unlock(&rp.table, e->slot);
  }

  /* decisions and the written bits, to show what the priors did */
  const rp_sector_t *s = &rp.sector[e->replay_sector];
  wrc_channel_t *ch = sp_channel_handle();
  const wrc_sector_t *sec = ch && s->channel_index >= 0 ? wrc_channel_sector(ch, s->channel_index) : NULL;
  for (int b = 0; e->modelled && b < e->expect.received && b < s->line.received; b++) {
    rp.changed_decisions += e->expect.dec[b] != s->line.dec[b];
    if (sec && b < sec->cw_len) {
      rp.line_errors += s->line.dec[b] != sec->cw[b];
      rp.replay_errors += e->expect.dec[b] != sec->cw[b];
    }
  }
  /* with zero priors the replay must repeat the design's own line packet (head word, tables, windows) */
  if (e->zero_prior && !e->length_error && e->replay_sector >= 0) {
    const rp_sector_t *line = &rp.sector[e->replay_sector];
    for (int k = 0; k < e->received && k < line->beats; k++) {
      rp.line_equal_beats++;
      if (line->seen[k].tdata != e->seen_data[k]) {
        snprintf(text, sizeof(text), "zero-prior replay of tag %d beat %d: %08x, the line packet had %08x", e->tag, k,
                 e->seen_data[k], line->seen[k].tdata);
        fail(text);
        break;
      }
    }
  }
  int64_t span = e->done_cycle - e->present_cycle;
  int64_t load = e->done_cycle - e->first_accept;
  if (span > rp.replay_time_max) rp.replay_time_max = span;
  if (load > rp.replay_load_max) rp.replay_load_max = load;
  rp.replay_time_sum += span;
  rp.replay_load_sum += load;
  rp.replay_times++;
  printf("replay: tag %d pass %d, %d beats, %lld cycles from the first extrinsic beat presented, %lld from its "
         "transfer\n",
         e->tag, e->pass, e->received, (long long)span, (long long)load);

  /* the next global iteration starts from this replay's extrinsic output */
  if (e->sector >= 0 && e->pass < rp.iterations && e->modelled) {
    int64_t ready = rp.cycle + rp.delay_min + draw(rp.delay_max - rp.delay_min + 1);
    request_replay(e->sector, e->pass + 1, e->expect.llr, ready, rp.prior_mode);
  }
}

/* the order checker closed a packet of bits codeword bits on one stream */
void rp_order_packet(int stream, int tag, int bits, int user) {
  char text[160];
  if (!rp.enabled) return;
  rp.order_packets[stream & 1]++;
  if (stream == RP_STREAM_LINE) {
    for (int i = 0; i < rp.sectors; i++) {
      rp_sector_t *s = &rp.sector[i];
      if (s->order_done || s->abandoned || !s->closed) continue;
      s->order_done = 1;
      int lost = user >> WRC_TUSER_OVERFLOW & 1;
      if (s->tag != tag || (s->modelled && (lost ? bits >= s->line.received : bits != s->line.received))) {
        snprintf(text, sizeof(text), "line packet tag %d of %d bits, next codeword is tag %d of %d bits", tag, bits,
                 s->tag, s->line.received);
        fail(text);
      }
      return;
    }
    snprintf(text, sizeof(text), "line packet tag %d of %d bits with no codeword due", tag, bits);
    fail(text);
    return;
  }
  for (int i = 0; i < rp.exts; i++) {
    rp_ext_t *e = &rp.ext[i];
    if (e->outcome != WRC_EXT_REPLAY || !e->started || e->order_done || e->abandoned) continue;
    e->order_done = 1;
    if (e->tag != tag || (e->modelled && bits != e->expect.received)) {
      snprintf(text, sizeof(text), "replay packet tag %d of %d bits, next replay is tag %d of %d bits", tag, bits,
               e->tag, e->expect.received);
      fail(text);
    }
    return;
  }
  snprintf(text, sizeof(text), "replay packet tag %d of %d bits with no replay due", tag, bits);
  fail(text);
}

static const char *outcome_name(int outcome) {
  return outcome == WRC_EXT_REPLAY ? "replayed"
         : outcome == WRC_EXT_DROP_UNKNOWN ? "dropped, no slot writing or ready holds the tag"
                                           : "dropped, slot not replayable when the packet started";
}

/* the lookup names its slot in the second cycle of the first beat on the port */
static void looked_up(rp_ext_t *e, int outcome, int slot) {
  e->looked_up = 1;
  e->outcome = outcome;
  e->slot = slot;
  if (e->slot >= 0) rp.flag_event[e->slot] = rp.cycle;
}

/* a replay starts only once the one before it has released its lock */
static void release_others(const rp_ext_t *e) {
  for (int i = 0; i < rp.exts; i++) {
    rp_ext_t *other = &rp.ext[i];
    if (other != e && other->outcome == WRC_EXT_REPLAY && other->locked) {
      other->locked = 0;
      rp.flag_event[other->slot] = rp.cycle;
      wrc_rp_unlock(&rp.table, other->slot);
    }
  }
}

static void packet_sent(rp_ext_t *e) {
  e->last_accept = rp.cycle;
  /* hold m_axis_rllr once, so that the replay keeps its lock while later traffic arrives */
  if (rp.hold > 0 && rp.hold_until < 0 && e->outcome == WRC_EXT_REPLAY) {
    rp.hold_until = rp.cycle + rp.hold;
    printf("replay: m_axis_rllr held from cycle %lld to %lld\n", (long long)rp.cycle, (long long)rp.hold_until);
  }
  if (e->length_error && e->outcome == WRC_EXT_REPLAY) {
    rp.length_errors++;
    add_event(EVENT_LENGTH, e->tag);
    if (rp.first_length < 0) rp.first_length = rp.cycle;
  }
}

/* the first beat is accepted: the replay locks its slot, or the packet is dropped */
static void start(rp_ext_t *e, int outcome) {
  char text[160];
  e->started = 1;
  e->first_accept = rp.cycle;
  e->outcome = outcome;
  if (e->slot >= 0) rp.flag_event[e->slot] = rp.cycle;
  if (e->outcome == WRC_EXT_REPLAY) {
    add_event(EVENT_START, e->tag);
    /* a consumer that breaks the dependency rule: no replay beat until the packet has been sent */
    if (rp.hold_start > 0 && rp.hold_until < 0) {
      rp.hold_until = rp.cycle + rp.hold_start;
      printf("replay: m_axis_rllr held from cycle %lld to %lld\n", (long long)rp.cycle, (long long)rp.hold_until);
    }
    e->locked = 1;
    e->replay_sector = rp.table.slot[e->slot].sector;
    if (e->sector >= 0 && e->replay_sector != e->sector) {
      snprintf(text, sizeof(text), "the decoder meant sector %d, tag %d is buffered from sector %d", e->sector,
               e->tag, e->replay_sector);
      printf("replay: %s\n", text);
    }
    model_replay(e);
  } else {
    rp.drops++;
    add_event(EVENT_DROP, e->tag);
    if (e->outcome == WRC_EXT_DROP_UNKNOWN) rp.drops_unknown++;
    else rp.drops_unreplayable++;
    if (rp.first_drop < 0) rp.first_drop = rp.cycle;
  }
  printf("replay: cycle %lld extrinsic packet tag %d pass %d, %d beats%s, %s\n", (long long)rp.cycle, e->tag,
         e->pass, e->beats, e->length_error ? " (length error)" : "", outcome_name(e->outcome));
}

/*
 * Requests of the previous cycle: the sector start of the SOS word on fr_ the
 * cycle before, the lookup, and the start of a packet whose first beat is
 * accepted now, decided then because tready comes from a register. Returns
 * that packet's outcome.
 */
static int settle_cycle(rp_ext_t *begin) {
  int64_t cycle_index = rp.cycle - 1;
  rp_ext_t *head = rp.ext_head < rp.exts ? &rp.ext[rp.ext_head] : NULL;
  rp_ext_t *lookup = NULL;
  wrc_rp_cycle_t cycle;
  memset(&cycle, 0, sizeof(cycle));
  int held = 0;
  for (int i = 0; i < WRC_RP_SLOTS; i++) held |= (rp.table.slot[i].locked || rp.table.slot[i].reserved) << i;
  if (rp.take_due >= 0 && rp.sector[rp.take_due].sos_cycle + 1 <= cycle_index) {
    cycle.take = 1;
    cycle.take_tag = rp.sector[rp.take_due].tag;
    cycle.take_sector = rp.take_due;
  }
  if (head && rp.ext_valid && head->presented && !head->looked_up && head->present_cycle + 1 <= cycle_index) {
    lookup = head;
    cycle.lookup = 1;
    cycle.lookup_tag = head->tag;
  }
  if (begin && begin->looked_up && begin->outcome == WRC_EXT_REPLAY) {
    release_others(begin);
    cycle.start = 1;
    cycle.start_slot = begin->slot;
  }
  wrc_rp_cycle(&rp.table, &cycle);
  if (cycle.take) {
    take_slot(rp.take_due, cycle.take_slot, held);
    rp.take_due = -1;
  }

  /* the lock falls at the edge that ends the cycle of replay_end, after that cycle's take */
  if (rp.release_due) {
    rp.release_due = 0;
    for (int i = 0; i < rp.exts; i++) {
      rp_ext_t *e = &rp.ext[i];
      if (e->outcome != WRC_EXT_REPLAY || !e->locked || e == begin) continue;
      e->locked = 0;
      rp.flag_event[e->slot] = rp.cycle;
      wrc_rp_unlock(&rp.table, e->slot);
    }
  }
  if (lookup) looked_up(lookup, cycle.lookup_outcome, cycle.lookup_slot);
  if (!begin) return -1;

  /* a first beat accepted right after its lookup starts after the lookup */
  if (!cycle.start && begin->looked_up && begin->outcome == WRC_EXT_REPLAY) {
    wrc_rp_cycle_t late;
    memset(&late, 0, sizeof(late));
    release_others(begin);
    late.start = 1;
    late.start_slot = begin->slot;
    wrc_rp_cycle(&rp.table, &late);
    return late.start_outcome;
  }
  return cycle.start ? cycle.start_outcome : begin->outcome;
}

/*
 * A packet timed against an SOS word: the framer model holds the word from
 * four cycles before it leaves, so the first beat can be placed up to three
 * cycles ahead of it. The placement is checked once both have been seen.
 */
static int place(rp_script_t *r) {
  char text[200];
  int tag = -1;
  if (rp.sectors > r->sos) {
    snprintf(text, sizeof(text), "the SOS word of fr_ sector %d left before its packet was placed", r->sos);
    fail(text);
    r->used = 1;
    return -1;
  }
  int due = sp_top_fr_sos_due(&tag);
  if (due < 0 || rp.sectors != r->sos) return -1;
  r->at = rp.cycle + due + r->offset;
  if (r->at < rp.cycle) {
    snprintf(text, sizeof(text), "the SOS word of fr_ sector %d is due in %d cycles, too late for an offset of %d",
             r->sos, due, r->offset);
    fail(text);
    r->used = 1;
    return -1;
  }
  printf("replay: the SOS word of fr_ sector %d (tag %d) is due in cycle %lld, the packet goes out in cycle %lld\n",
         r->sos, tag, (long long)(rp.cycle + due), (long long)r->at);
  return 0;
}

static void run_scripts(void) {
  for (int i = 0; i < rp.scripts; i++) {
    rp_script_t *r = &rp.script[i];
    if (r->used) continue;
    if (r->sos >= 0 && r->at < 0 && place(r) != 0) continue;
    int index = r->sector;
    int trigger = r->trigger >= 0 ? r->trigger : index;
    if (trigger >= 0) {
      /* the n-th sector seen on fr_*, once its line packet has left */
      if (trigger >= rp.sectors || !rp.sector[trigger].line_done) continue;
      if (r->at < 0 && rp.cycle < rp.sector[trigger].line_end + (r->after > 0 ? r->after : 0)) continue;
    }
    if (index >= rp.sectors) continue;
    if (r->at >= 0 && rp.cycle < r->at) continue;
    r->used = 1;
    if (index >= 0 && rp.sector[index].modelled) {
      rp_sector_t *s = &rp.sector[index];
      int bits = s->line.received;
      int8_t *prior = calloc((size_t)bits, 1);
      int mode = r->prior >= 0 ? r->prior : rp.prior_mode;
      const uint8_t *truth = NULL;
      wrc_channel_t *ch = sp_channel_handle();
      if (ch && s->channel_index >= 0 && wrc_channel_sector(ch, s->channel_index)->cw_len >= bits)
        truth = wrc_channel_sector(ch, s->channel_index)->cw;
      wrc_rp_priors(mode, rp.seed, s->tag, 1, s->line.llr, truth, bits, prior);
      queue_ext(r->tag >= 0 ? r->tag : s->tag, index, 1, prior, bits, r->beats, r->extra, rp.cycle);
      rp.ext[rp.exts - 1].zero_prior = mode == WRC_PRIOR_ZERO;
      free(prior);
    } else {
      int tag = r->tag >= 0 ? r->tag : 0xee;
      queue_ext(tag, -1, 1, NULL, r->beats > 0 ? 4 * r->beats : 64, r->beats, r->extra, rp.cycle);
    }
    rp.ext[rp.exts - 1].want_sos = r->sos;
    rp.ext[rp.exts - 1].want_offset = r->offset;
  }
}

void rp_tick(void) { rp.cycle++; }

/*
 * Called in the middle of every cycle with that cycle's reset and tready
 * (a register output), so it drives the beat of the same cycle and knows
 * already whether the coming edge transfers it.
 */
void rp_ext_cycle(int rst_n, int tready, int *valid, int *data, int *keep, int *last, int *user) {
  *valid = 0;
  *data = 0;
  *keep = 0xf;
  *last = 0;
  *user = 0;
  if (!rp.started) return;
  if (!rst_n) {
    if (!rp.in_reset) {
      rp.resets++;
      rp_abandon_all();
    }
    rp.in_reset = 1;
    return;
  }
  if (rp.in_reset) {
    rp.in_reset = 0;
    rp.last_reset_end = rp.cycle;
    rp.first_drop = -1;
    rp.first_length = -1;
    if (rp.enabled && rp.after_reset) {
      queue_ext(0xee, -1, 1, NULL, 16, 4, 0, 0);
      rp.probe = rp.exts - 1;
    }
  }
  run_scripts();
  rp_ext_t *head = rp.ext_head < rp.exts ? &rp.ext[rp.ext_head] : NULL;
  rp_ext_t *begin = rp.ext_valid && tready && head && head->sent == 0 ? head : NULL;
  int outcome = settle_cycle(begin);
  if (!rp.ext_valid) {
    if (rp.stall > 0) {
      rp.stall--;
      return;
    }
    if (rp.ext_head >= rp.exts || rp.ext[rp.ext_head].ready > rp.cycle) return;
    rp_ext_t *e = &rp.ext[rp.ext_head];
    if (rp.gap > 0 && (int)rp.ext_head != rp.probe && draw(100) < rp.gap) {
      rp.stall = draw(rp.gap_max);
      return;
    }
    if (!e->presented) {
      e->presented = 1;
      e->present_cycle = rp.cycle;
      if (e->want_sos >= 0 && e->want_sos < rp.sectors) check_placement(e);
    }
    rp.ext_valid = 1;
  }
  rp_ext_t *e = &rp.ext[rp.ext_head];
  *valid = 1;
  *data = (int)e->data[e->sent];
  *keep = e->sent == e->beats - 1 ? e->keep_last : 0xf;
  *last = e->sent == e->beats - 1;
  *user = e->tag;
  if (!tready) {
    if (e->started && ++rp.ext_stall > rp.ext_stall_max) rp.ext_stall_max = rp.ext_stall;
    return;
  }
  rp.ext_stall = 0;
  if (e->sent == 0 && e != begin) {
    /* tready is low in the cycle a first beat is presented, so this is a design fault */
    char text[160];
    snprintf(text, sizeof(text), "first beat of tag %d accepted in the cycle in which it was presented", e->tag);
    fail(text);
    wrc_rp_cycle_t late;
    memset(&late, 0, sizeof(late));
    late.lookup = 1;
    late.lookup_tag = e->tag;
    wrc_rp_cycle(&rp.table, &late);
    looked_up(e, late.lookup_outcome, late.lookup_slot);
    outcome = e->outcome;
  }
  if (e->sent == 0) start(e, outcome);
  if ((int)rp.ext_head == rp.probe && e->sent == 0) rp.probe_accept = rp.cycle;
  e->sent++;
  rp.ext_valid = 0;
  if (e->sent == e->beats) {
    packet_sent(e);
    rp.ext_head++;
  }
}

/* events of a kind up to a cycle */
static int events_until(int kind, int64_t cycle) {
  int n = 0;
  while (n < rp.events[kind] && rp.event_cycle[kind][n] <= cycle) n++;
  return n;
}

static void check_counter(int kind, const char *name, uint32_t seen) {
  char text[200];
  int low = events_until(kind, rp.cycle - REG_SETTLE);
  int high = events_until(kind, rp.cycle);
  rp.register_checks++;
  if ((int)seen < low || (int)seen > high) {
    snprintf(text, sizeof(text), "%s reads %u, the model counts %d events since the reset%s", name, seen, high,
             low != high ? " (some within the last cycles)" : "");
    fail(text);
  }
}

/* a tag register is checked once its last event has settled */
static void check_tag(int kind, const char *name, int seen) {
  char text[160];
  int n = rp.events[kind];
  if (n == 0 || rp.event_cycle[kind][n - 1] > rp.cycle - REG_SETTLE) return;
  rp.register_checks++;
  if (seen != rp.event_tag[kind][n - 1]) {
    snprintf(text, sizeof(text), "%s reads %d, the latest tag is %d", name, seen, rp.event_tag[kind][n - 1]);
    fail(text);
  }
}

static void check_slots(int addr, uint32_t data) {
  char text[200];
  if (rp.cycle - rp.slot_event <= REG_SETTLE || rp.in_reset) return;
  for (int s = 0; s < WRC_RP_SLOTS; s++) {
    const wrc_rp_slot_t *slot = &rp.table.slot[s];
    int field = (int)(data >> (8 * s) & 0xff);
    rp.register_checks++;
    if (addr == REG_RP_SLOT_TAGS) {
      if (slot->state != WRC_SLOT_FREE && field != slot->tag) {
        snprintf(text, sizeof(text), "RP_SLOT_TAGS slot %d reads tag %d, the model holds %d", s, field, slot->tag);
        fail(text);
      }
      continue;
    }
    int state = field & 3;
    int age = field >> 4 & 3;
    int want_age = slot->state == WRC_SLOT_FREE ? 0 : wrc_rp_age(&rp.table, s);

    /* the model learns which sector lost beats only from the flagged last beat */
    if (rp.overflow_pending) return;
    if (slot->state == WRC_SLOT_READY && state == WRC_SLOT_READY && slot->sector == rp.expect_ready &&
        rp.sector[slot->sector].line_done && (rp.expect_overflows < 0 || rp.overflow_packets >= rp.expect_overflows))
      rp.ready_reads++;
    if (state != slot->state || age != want_age) {
      snprintf(text, sizeof(text), "RP_SLOTS slot %d reads state %d age %d, the model has %s, age %d", s, state, age,
               wrc_rp_state_name(slot->state), want_age);
      fail(text);
    }

    /* the lock is certain while the packet is still taken and absent with no replay on the slot */
    if (rp.cycle - rp.flag_event[s] <= REG_SETTLE) continue;
    int locked = field >> 2 & 1;
    int reserved = field >> 3 & 1;
    int want_locked = 0;
    int sure = 1;
    for (int i = 0; i < rp.exts; i++) {
      const rp_ext_t *e = &rp.ext[i];
      if (!e->locked || e->slot != s || e->abandoned) continue;
      want_locked = 1;
      sure = e->sent < e->beats;
    }
    if ((sure && locked != want_locked) || reserved != slot->reserved) {
      snprintf(text, sizeof(text), "RP_SLOTS slot %d reads locked %d reserved %d, the model has locked %d%s, "
               "reserved %d", s, locked, reserved, want_locked, sure ? "" : " or released", slot->reserved);
      fail(text);
    }
  }
}

extern void wrc_noise_top_apb(int write, int addr, uint32_t data);

void rp_apb(int write, int addr, int data) {
  wrc_noise_top_apb(write, addr, (uint32_t)data);
  if (!rp.enabled) return;
  if (!write && addr == REG_IRQ_RAW) {
    rp.last_irq_read = rp.cycle;
    rp.last_irq_raw = (uint32_t)data;
  }
  if (write && addr == REG_IRQ_RAW) {
    if (data >> WRC_IRQ_LLR_OVERFLOW & 1) rp.first_overflow = -1;
    if (data >> WRC_IRQ_EXT_DROP & 1) rp.first_drop = -1;
    if (data >> WRC_IRQ_EXT_LENGTH & 1) rp.first_length = -1;
  }
  if (write) return;
  switch (addr) {
    case REG_RP_SLOTS:
    case REG_RP_SLOT_TAGS:
      check_slots(addr, (uint32_t)data);
      break;
    case REG_RP_EXT_TAGS:
      check_tag(EVENT_DROP, "RP_EXT_TAGS.DROP_TAG", data & 0xff);
      check_tag(EVENT_LENGTH, "RP_EXT_TAGS.LENGTH_TAG", data >> 8 & 0xff);
      check_tag(EVENT_START, "RP_EXT_TAGS.REPLAY_TAG", data >> 16 & 0xff);
      break;
    case REG_RP_REPLAY_COUNT:
      check_counter(EVENT_DONE, "RP_REPLAY_COUNT", (uint32_t)data);
      break;
    case REG_RP_EXT_DROP_COUNT:
      check_counter(EVENT_DROP, "RP_EXT_DROP_COUNT", (uint32_t)data);
      break;
    case REG_RP_EXT_LENGTH_COUNT:
      check_counter(EVENT_LENGTH, "RP_EXT_LENGTH_COUNT", (uint32_t)data);
      break;
    case REG_LLR_OVERFLOW_COUNT:
      if (!rp.overflow_pending) check_counter(EVENT_OVERFLOW, "LLR_OVERFLOW_COUNT", (uint32_t)data);
      break;
    default:
      break;
  }
}

/* work the decoder model still waits for: the watchdog fails a run that stops making progress on it */
int rp_pending(void) {
  int n = 0;
  for (int i = 0; i < rp.sectors; i++) n += rp.sector[i].closed && !rp.sector[i].line_done && !rp.sector[i].abandoned;
  for (int i = rp.ext_head; i < rp.exts; i++) n += !rp.ext[i].abandoned && rp.ext[i].ready <= rp.cycle;
  for (int i = 0; i < rp.exts; i++)
    n += rp.ext[i].outcome == WRC_EXT_REPLAY && rp.ext[i].started && !rp.ext[i].done && !rp.ext[i].abandoned;
  return n;
}

static void check_status_bit(int bit, int64_t first, const char *name) {
  char text[160];
  if (rp.last_irq_read < 0) return;
  int seen = rp.last_irq_raw >> bit & 1;
  if (first >= 0 && rp.last_irq_read > first + 16 && !seen) {
    snprintf(text, sizeof(text), "IRQ_RAW read in cycle %lld lacks %s, raised in cycle %lld",
             (long long)rp.last_irq_read, name, (long long)first);
    fail(text);
  }
  if (first < 0 && seen) {
    snprintf(text, sizeof(text), "IRQ_RAW read in cycle %lld has %s with no such packet since the reset",
             (long long)rp.last_irq_read, name);
    fail(text);
  }
}

int rp_end(void) {
  char text[200];
  if (!rp.started) {
    printf("REPLAY: decoder model not started\n");
    return 1;
  }
  if (!rp.enabled) return 0;
  int lost_line = 0;
  int lost_replay = 0;
  int unsent = 0;
  for (int i = 0; i < rp.sectors; i++) lost_line += rp.sector[i].closed && !rp.sector[i].line_done && !rp.sector[i].abandoned;
  for (int i = 0; i < rp.exts; i++) {
    const rp_ext_t *e = &rp.ext[i];
    if (e->abandoned) continue;
    if (i >= rp.ext_head) unsent++;
    if (e->outcome == WRC_EXT_REPLAY && e->started && !e->done) lost_replay++;
  }
  if (lost_line || lost_replay || unsent) {
    snprintf(text, sizeof(text), "%d line packets and %d replay packets missing, %d extrinsic packets not taken",
             lost_line, lost_replay, unsent);
    fail(text);
  }
  if (rp.after_reset && rp.resets > 0) {
    if (rp.probe_accept != rp.last_reset_end + 2) {
      snprintf(text, sizeof(text), "extrinsic beat presented in cycle %lld, the first after the release, accepted in "
               "%lld instead of the third cycle",
               (long long)rp.last_reset_end, (long long)rp.probe_accept);
      fail(text);
    } else {
      printf("replay: extrinsic beat presented in the first cycle after the release, accepted in the third\n");
    }
  }
  check_status_bit(WRC_IRQ_LLR_OVERFLOW, rp.first_overflow, "LLR_OVERFLOW");
  check_status_bit(WRC_IRQ_EXT_DROP, rp.first_drop, "EXT_DROP");
  check_status_bit(WRC_IRQ_EXT_LENGTH, rp.first_length, "EXT_LENGTH");
  if (rp.expect_changed && rp.changed_decisions == 0) fail("the priors changed no decision");
  if (rp.expect_better && !(rp.line_errors > 0 && rp.replay_errors < rp.line_errors))
    fail("the priors from the written bits did not lower the bit errors of the line pass");
  if (rp.max_time > 0 && (rp.replay_times == 0 || rp.replay_load_max > rp.max_time)) {
    snprintf(text, sizeof(text), "one-iteration replay time %lld cycles over %d replays, limit %lld",
             (long long)rp.replay_load_max, rp.replay_times, (long long)rp.max_time);
    fail(text);
  }
  if (rp.expect_replays >= 0 && rp.replays != rp.expect_replays) {
    snprintf(text, sizeof(text), "%d replays completed, the case expects %d", rp.replays, rp.expect_replays);
    fail(text);
  }
  if (rp.expect_ext_stall > 0) {
    printf("replay: longest stall of s_axis_ext inside a packet %lld cycles\n", (long long)rp.ext_stall_max);
    if (rp.ext_stall_max < rp.expect_ext_stall) {
      snprintf(text, sizeof(text), "s_axis_ext stalled at most %lld cycles inside a packet, the case expects %lld",
               (long long)rp.ext_stall_max, (long long)rp.expect_ext_stall);
      fail(text);
    }
  }
  if (rp.expect_length >= 0 && rp.length_errors != rp.expect_length) {
    snprintf(text, sizeof(text), "%d replays with a length error, the case expects %d", rp.length_errors,
             rp.expect_length);
    fail(text);
  }
  if (rp.reuses < rp.expect_reuse) {
    snprintf(text, sizeof(text), "%d sectors took the slot of the sector before them, the case expects at least %d",
             rp.reuses, rp.expect_reuse);
    fail(text);
  }
  if (rp.late_fields < rp.expect_late_fields) {
    snprintf(text, sizeof(text), "%d sectors took zone fields other than at their SOS word, the case expects at "
             "least %d", rp.late_fields, rp.expect_late_fields);
    fail(text);
  }
  for (int i = 0; i < rp.exts; i++) {
    const rp_ext_t *e = &rp.ext[i];
    if (e->want_sos >= 0 && !e->placement_checked && !e->abandoned) {
      snprintf(text, sizeof(text), "extrinsic packet tag %d was to be timed against fr_ sector %d, not checked",
               e->tag, e->want_sos);
      fail(text);
    }
  }
  for (int i = 0; i < rp.scripts; i++) {
    if (rp.script[i].sos >= 0 && !rp.script[i].used) {
      snprintf(text, sizeof(text), "the packet timed against fr_ sector %d was never placed", rp.script[i].sos);
      fail(text);
    }
  }
  if (rp.llr_hold_sector >= 0 && (rp.llr_hold_from < 0 || rp.llr_hold_until < 0)) fail("the m_axis_llr hold never ran");
  if (rp.expect_overflows >= 0 && rp.overflow_packets != rp.expect_overflows) {
    snprintf(text, sizeof(text), "%d line packets with the overflow flag, the case expects %d", rp.overflow_packets,
             rp.expect_overflows);
    fail(text);
  }
  if (rp.overflow_after >= 0) {
    const rp_sector_t *s = rp.overflow_after < rp.sectors ? &rp.sector[rp.overflow_after] : NULL;
    if (!s || rp.overflow_events == 0 || rp.first_overflow_event <= s->sos_cycle) {
      snprintf(text, sizeof(text), "the first line overflow (cycle %lld) is not after the SOS word of fr_ sector %d "
               "(cycle %lld)", (long long)rp.first_overflow_event, rp.overflow_after, s ? (long long)s->sos_cycle : -1LL);
      fail(text);
    } else {
      printf("replay: the first line overflow came %lld cycles after the SOS word of fr_ sector %d\n",
             (long long)(rp.first_overflow_event - s->sos_cycle), rp.overflow_after);
    }
  }
  if (rp.expect_ready >= 0) {
    printf("replay: %d RP_SLOTS reads show the slot of fr_ sector %d ready after its packet\n", rp.ready_reads,
           rp.expect_ready);
    if (rp.ready_reads == 0) {
      snprintf(text, sizeof(text), "no RP_SLOTS read after the line packets showed the slot of fr_ sector %d ready",
               rp.expect_ready);
      fail(text);
    }
  }
  if (rp.expect_loading >= 0) {
    const rp_sector_t *s = rp.expect_loading < rp.sectors ? &rp.sector[rp.expect_loading] : NULL;
    const rp_ext_t *loading = NULL;
    for (int i = 0; s && i < rp.exts; i++) {
      const rp_ext_t *e = &rp.ext[i];
      if (e->outcome == WRC_EXT_REPLAY && e->started && e->first_accept < s->sos_cycle &&
          (e->sent < e->beats || e->last_accept > s->sos_cycle))
        loading = e;
    }
    if (!loading) {
      snprintf(text, sizeof(text), "no replay's extrinsic packet was being taken at the SOS word of fr_ sector %d",
               rp.expect_loading);
      fail(text);
    } else {
      printf("replay: the extrinsic packet of tag %d was taken from cycle %lld to %lld, around the SOS word of fr_ "
             "sector %d (tag %d) in cycle %lld\n", loading->tag, (long long)loading->first_accept,
             (long long)loading->last_accept, rp.expect_loading, s->tag, (long long)s->sos_cycle);
    }
  }
  if (rp.expect_drops >= 0 && rp.drops != rp.expect_drops) {
    snprintf(text, sizeof(text), "%d extrinsic packets dropped, the case expects %d", rp.drops, rp.expect_drops);
    fail(text);
  }
  if (rp.line_equal_beats) printf("replay: %lld zero-prior replay beats equal to the line packet\n", rp.line_equal_beats);
  printf("replay: %d sectors on fr_, %lld line and %lld replay beats, %d replays, %d drops (%d not buffered, %d "
         "not replayable), %d length errors, %d resets\n",
         rp.sectors, rp.line_beats, rp.replay_beats, rp.replays, rp.drops, rp.drops_unknown, rp.drops_unreplayable,
         rp.length_errors, rp.resets);
  printf("replay: %d line packets with the overflow flag, %d line codewords dropped whole\n", rp.overflow_packets,
         rp.overflow_drops);
  printf("replay: %lld replay register fields checked\n", rp.register_checks);
  printf("replay: order checker closed %d line and %d replay packets\n", rp.order_packets[0], rp.order_packets[1]);
  printf("replay: %lld decisions changed by the priors; bit errors %lld on the line pass, %lld after replay\n",
         rp.changed_decisions, rp.line_errors, rp.replay_errors);
  if (rp.replay_times)
    printf("replay: one-iteration replay time, first extrinsic transfer to last replay beat: worst %lld cycles, "
           "mean %.0f, over %d replays (limit %lld); from the first beat presented: worst %lld\n",
           (long long)rp.replay_load_max, (double)rp.replay_load_sum / rp.replay_times, rp.replay_times,
           (long long)rp.max_time, (long long)rp.replay_time_max);
  printf("replay: %d failures\n", rp.failures);
  return rp.failures;
}

/* the slot table with the replays' locks and reservations, when the case has replays */
const wrc_rp_table_t *rp_slot_table(void) { return rp.enabled && !rp.in_reset ? &rp.table : NULL; }

int rp_rllr_hold(void) { return rp.hold_until >= 0 && rp.cycle < rp.hold_until; }

int rp_llr_hold(void) {
  return rp.llr_hold_from >= 0 && rp.cycle >= rp.llr_hold_from && (rp.llr_hold_until < 0 || rp.cycle < rp.llr_hold_until);
}

/* the detector bank's overflow event, a port of that unit, in the cycle before this one */
void rp_llr_overflow(void) {
  if (!rp.enabled || rp.in_reset) return;
  rp.overflow_events++;
  rp.overflow_pending = 1;
  if (rp.first_overflow_event < 0) rp.first_overflow_event = rp.cycle - 1;
  printf("replay: cycle %lld line overflow\n", (long long)(rp.cycle - 1));
}

/* the detector bank's replay_end, a port of that unit, in the cycle before this one */
void rp_replay_end(void) {
  if (!rp.enabled || rp.in_reset) return;
  rp.release_due = 1;
}

/* the detector bank's evt_llr_drop with its tag, in the cycle before this one: the oldest codeword of the tag
 * still without a line beat was dropped whole and gives no packet */
void rp_llr_drop(int tag) {
  char text[160];
  if (!rp.enabled || rp.in_reset) return;
  rp.overflow_pending = 0;
  for (int i = 0; i < rp.sectors; i++) {
    rp_sector_t *s = &rp.sector[i];
    if (s->tag != tag || s->line_done || s->abandoned || s->beats > 0) continue;
    s->dropped = 1;
    s->line_done = 1;
    s->order_done = 1;
    s->line_end = rp.cycle;
    rp.overflow_drops++;
    add_event(EVENT_OVERFLOW, s->tag);
    if (rp.first_overflow < 0) rp.first_overflow = rp.cycle;
    rp.slot_event = rp.cycle;
    wrc_rp_line_overflow(&rp.table, i);
    printf("replay: cycle %lld line codeword tag %d dropped whole\n", (long long)(rp.cycle - 1), tag);
    return;
  }
  snprintf(text, sizeof(text), "line codeword of tag %d dropped, but no codeword of that tag is due", tag);
  fail(text);
}
