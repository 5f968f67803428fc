#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "detector_model.h"
#include "svdpi.h"

#define MAX_FAILS 25
#define ERASED (-128)

enum { ABORT_NONE, ABORT_DATA, ABORT_TAIL };

typedef struct {
  int length;
  int abort_kind;
  int last_bit;             /* e */
  int tag;
  int zone;
  int seq;
  int g1;
  int g2;
  int words;
  uint32_t *data;
  uint32_t *sb;
  uint64_t desc;
  int64_t *word_cycle;
  int64_t sos_cycle;
  int modelled;
  wrc_det_packet_t packet;
} sector_t;

typedef struct {
  int sector;               /* -1 for an idle cycle */
  int word;
} slot_t;

static uint64_t rng_state;
static sector_t *sector;
static int sectors;
static slot_t *slot;
static int64_t slots;
static int64_t slot_alloc;
static int64_t slot_next;

static uint32_t zone_p1[10];
static uint32_t zone_p2[10];
static uint32_t zone_var[7];
static int zone_g[WRC_DET_ZONES][2];
static int64_t zone_change_every;
static int corners;

static int failures;
static int strict_overflow;
static int out_sector;      /* sector of the packet on the port */
static int out_beats;       /* beats received in that packet */
static int out_open;
static int ns_sector;
static int ns_beat;
static int drop_events;
static int overflow_events;
static int flagged_packets;
static int dropped_packets;
static int complete_packets;
static long long compared_beats;
static long long compared_ns;
static int *drop_tag;
static int drop_count;
static int64_t latency_max;
static long long latency_bits;
static int presented_sector;
static int presented_beat;

static uint64_t next_random(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static int uniform(int lo, int hi) { return lo + (int)(next_random() % (uint64_t)(hi - lo + 1)); }

static double gauss(void) {
  double u1 = ((next_random() >> 11) + 1.0) / 9007199254740993.0;
  double u2 = ((next_random() >> 11) + 1.0) / 9007199254740993.0;
  return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

static void fail(const char *text) {
  failures++;
  if (failures <= MAX_FAILS) printf("bank tb: %s\n", text);
}

static void put_bits(uint32_t *bus, int lsb, int width, int value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((value >> i) & 1)
      bus[bit >> 5] |= 1u << (bit & 31);
    else
      bus[bit >> 5] &= ~(1u << (bit & 31));
  }
}

/* a field at one of its register limits, or anywhere between them */
static int limit_or_any(int lo, int hi) {
  int pick = uniform(0, 3);
  return pick == 0 ? lo : pick == 1 ? hi : uniform(lo, hi);
}

static void random_zone(int zone) {
  for (int c = 0; c < 8; c++) {
    int plain = uniform(0, 3) == 0;
    if (corners) {
      put_bits(zone_p1, 80 * zone + 10 * c, 10, limit_or_any(-512, 511));
      put_bits(zone_p2, 80 * zone + 10 * c, 10, limit_or_any(-512, 511));
      put_bits(zone_var, 56 * zone + 7 * c, 7, limit_or_any(0, 127));
      continue;
    }
    put_bits(zone_p1, 80 * zone + 10 * c, 10, plain ? 0 : uniform(-160, 160));
    put_bits(zone_p2, 80 * zone + 10 * c, 10, plain ? 0 : uniform(-120, 120));
    put_bits(zone_var, 56 * zone + 7 * c, 7, plain ? 56 : uniform(36, 70));
  }
}

static void add_slot(int s, int word) {
  if (slots == slot_alloc) {
    slot_alloc = slot_alloc ? 2 * slot_alloc : 65536;
    slot = realloc(slot, (size_t)slot_alloc * sizeof(slot_t));
  }
  slot[slots].sector = s;
  slot[slots].word = word;
  slots++;
}

static int clip(double v) {
  long r = lround(v);
  if (r > 127) r = 127;
  if (r < -127) r = -127;
  return (int)r;
}

/* one sector in the framer's output format */
static void make_sector(sector_t *sec, int index) {
  int length = sec->length;
  int full = length + WRC_DET_TAIL_BITS;
  int e = full - 1;
  if (sec->abort_kind != ABORT_NONE) e = sec->last_bit;
  sec->last_bit = e;
  sec->tag = index & 0xff;
  sec->seq = index & 7;
  sec->g1 = zone_g[sec->zone][0];
  sec->g2 = zone_g[sec->zone][1];
  sec->words = 9 + e / 4;

  int count = WRC_DET_HEAD_BITS + full + 8;
  int *a = malloc((size_t)count * sizeof(int));
  int *y = malloc((size_t)count * sizeof(int));
  for (int i = 0; i < count; i++) a[i] = (int)(next_random() & 1);
  double sigma = uniform(4, 18);
  for (int i = 0; i < count; i++) {
    int a1 = i >= 1 ? a[i - 1] : 0;
    int a2 = i >= 2 ? a[i - 2] : 1;
    double level = 32.0 * ((a[i] ? 1 : -1) + sec->g1 / 64.0 * (a1 ? 1 : -1) +
                           sec->g2 / 64.0 * (a2 ? 1 : -1));
    y[i] = clip(level + sigma * gauss());
  }
  if (uniform(0, 2) == 0) {
    for (int run = 0; run < 4; run++) {
      int at = uniform(WRC_DET_HEAD_BITS - 4, count - 1);
      int span = run == 0 ? 1 : uniform(1, 30);
      for (int i = at; i < at + span && i < count; i++) y[i] = ERASED;
    }
  }
  int head = WRC_DET_HEAD_BITS;
  int state = a[head - 1] | a[head - 2] << 1 | a[head - 3] << 2 | a[head - 4] << 3;
  sec->desc = (uint64_t)(sec->g1 & 0xff) | (uint64_t)(sec->g2 & 0xff) << 8 |
              (uint64_t)(length & 0xffff) << 16 | (uint64_t)state << 32;

  sec->data = calloc((size_t)sec->words, sizeof(uint32_t));
  sec->sb = calloc((size_t)sec->words, sizeof(uint32_t));
  sec->word_cycle = calloc((size_t)sec->words, sizeof(int64_t));
  uint32_t common = (uint32_t)sec->seq << 9 | (uint32_t)sec->zone << 12 | (uint32_t)sec->tag << 14;
  int cwe_bit = (sec->abort_kind == ABORT_DATA && e < length - 1) ? e : length - 1;
  for (int k = 0; k < sec->words; k++) {
    uint32_t sb = common;
    for (int i = 0; i < 4; i++) {
      int b = 4 * k + i - head;
      int value = b <= e ? y[b + head] : ERASED;
      sec->data[k] |= (uint32_t)(value & 0xff) << (8 * i);
    }
    int first_bit = 4 * k - head;
    if (k == 0) sb |= WRC_DET_SB_SOS;
    if (k < 8) sb |= WRC_DET_SB_HEAD;
    if (k == 8) sb |= WRC_DET_SB_CWS;
    if (cwe_bit >= first_bit && cwe_bit < first_bit + 4)
      sb |= WRC_DET_SB_CWE | (uint32_t)(cwe_bit - first_bit) << 7;
    if (first_bit >= length) sb |= WRC_DET_SB_TAIL;
    if (k == sec->words - 1) {
      sb |= WRC_DET_SB_EOS;
      if (sec->abort_kind != ABORT_NONE) sb |= WRC_DET_SB_ABORT;
    }
    sec->sb[k] = sb;
  }
  free(a);
  free(y);
}

static void model_sector(int s, int64_t cycle) {
  sector_t *sec = &sector[s];
  wrc_det_sector_t in;
  in.words = sec->words;
  in.data = sec->data;
  in.sb = sec->sb;
  in.desc = sec->desc;
  wrc_det_zone_coef(zone_p1, zone_p2, zone_var, sec->zone, &in.coef);
  if (wrc_det_sector(&in, &sec->packet) != 0) {
    char text[200];
    snprintf(text, sizeof(text), "model refused sector %d: %s", s, sec->packet.text);
    fail(text);
  }
  sec->modelled = 1;
  sec->sos_cycle = cycle;
}

/* mode 0: mixed stream, mode 1: short aborted sectors at the minimum spacing */
int bank_tb_init(int seed, int count, int mode, int strict, int zone_period, int corner_fields) {
  setvbuf(stdout, NULL, _IOLBF, 0);
  rng_state = 0x2545f4914f6cdd1dull ^ (uint64_t)seed * 0x9e3779b97f4a7c15ull;
  for (int i = 0; i < 8; i++) next_random();
  strict_overflow = strict;
  zone_change_every = zone_period;
  corners = corner_fields;
  for (int z = 0; z < WRC_DET_ZONES; z++) {
    random_zone(z);
    zone_g[z][0] = corners ? limit_or_any(-128, 127) : uniform(-10, 80);
    zone_g[z][1] = corners ? limit_or_any(-128, 127) : uniform(-20, 40);
  }
  sectors = count;
  sector = calloc((size_t)count, sizeof(sector_t));
  drop_tag = calloc((size_t)count + 1, sizeof(int));

  /* directed lengths and aborts first, from the chapter's examples */
  static const int lengths[] = {1000, 36864, 36864, 1000, 512, 513, 2048, 1537, 36864, 4096};
  static const int kinds[] = {ABORT_NONE, ABORT_DATA, ABORT_DATA, ABORT_TAIL, ABORT_NONE,
                              ABORT_NONE, ABORT_DATA, ABORT_DATA, ABORT_DATA, ABORT_TAIL};
  static const int ends[] = {0, 470, 520, 1020, 0, 0, 2047, 0, 1, 4096 + 40};
  int directed = (int)(sizeof(lengths) / sizeof(lengths[0]));
  for (int s = 0; s < count; s++) {
    sector_t *sec = &sector[s];
    sec->zone = uniform(0, 3);
    if (mode == 1) {
      sec->length = uniform(512, 2000);
      sec->abort_kind = ABORT_DATA;
      sec->last_bit = uniform(0, 3);
    } else if (s < directed) {
      sec->length = lengths[s];
      sec->abort_kind = kinds[s];
      sec->last_bit = ends[s];
    } else {
      int pick = uniform(0, 9);
      sec->length = pick < 6 ? uniform(512, 3000) : pick < 9 ? 512 * uniform(1, 6) : uniform(3000, 9000);
      sec->abort_kind = uniform(0, 5) == 0 ? uniform(ABORT_DATA, ABORT_TAIL) : ABORT_NONE;
      if (sec->abort_kind == ABORT_DATA) {
        int window = uniform(0, (sec->length - 1) / 512);
        int offset = uniform(0, 3) == 0 ? uniform(0, 511) : uniform(440, 520);
        sec->last_bit = 512 * window + offset;
        if (sec->last_bit > sec->length - 1) sec->last_bit = sec->length - 1;
      } else if (sec->abort_kind == ABORT_TAIL) {
        sec->last_bit = sec->length - 1 + uniform(0, 63);
      }
    }
    make_sector(sec, s);
  }

  /* cycle plan: words with bubbles, gaps between sectors */
  int64_t last_cws = -1000;
  for (int s = 0; s < count; s++) {
    int gap = mode == 1 ? 48 : uniform(48, 160);
    for (int g = 0; g < gap; g++) add_slot(-1, 0);
    while (slots + 8 < last_cws + 56) add_slot(-1, 0);
    for (int k = 0; k < sector[s].words; k++) {
      if (k >= 9 && uniform(0, 15) == 0) add_slot(-1, 0);
      if (k == 8) last_cws = slots;
      add_slot(s, k);
    }
  }
  for (int g = 0; g < 64; g++) add_slot(-1, 0);
  printf("bank tb: seed %d mode %d, %d sectors over %lld cycles of input\n", seed, mode, count,
         (long long)slots);
  return 0;
}

/* inputs of cycle `cycle`; returns 0 once the plan is used up */
int bank_tb_drive(long long cycle, svBit *valid, svBitVecVal *data, svBitVecVal *sb,
                  svBitVecVal *desc, svBitVecVal *p1, svBitVecVal *p2, svBitVecVal *var) {
  if (zone_change_every > 0 && cycle % zone_change_every == 0) {
    int z = uniform(0, 3);
    random_zone(z);
  }
  memcpy(p1, zone_p1, sizeof(zone_p1));
  memcpy(p2, zone_p2, sizeof(zone_p2));
  memcpy(var, zone_var, sizeof(zone_var));
  if (slot_next >= slots) {
    *valid = 0;
    return 0;
  }
  slot_t *now = &slot[slot_next++];
  if (now->sector < 0) {
    *valid = 0;
    *data = 0;
    *sb = 0;
    desc[0] = 0;
    desc[1] = 0;
    return 1;
  }
  sector_t *sec = &sector[now->sector];
  if (now->word == 0) model_sector(now->sector, cycle);
  sec->word_cycle[now->word] = cycle;
  *valid = 1;
  *data = sec->data[now->word];
  *sb = sec->sb[now->word];
  desc[0] = (svBitVecVal)(sec->desc & 0xffffffffu);
  desc[1] = (svBitVecVal)(sec->desc >> 32);
  return 1;
}

static int beat_equal(const wrc_llr_beat_t *want, uint32_t tdata, int tkeep, int tlast, int tuser,
                      int overflow) {
  int expected_user = want->tuser | (overflow ? 1 << 13 : 0);
  return tdata == want->tdata && tkeep == want->tkeep && tlast == want->tlast &&
         tuser == expected_user;
}

static void skip_dropped(int tag) {
  /* packets that never appeared must have been reported as dropped whole */
  while (out_sector < sectors && sector[out_sector].tag != tag) {
    int found = 0;
    for (int i = 0; i < drop_count; i++) {
      if (drop_tag[i] == sector[out_sector].tag) {
        drop_tag[i] = -1;
        found = 1;
        break;
      }
    }
    if (!found) {
      char text[160];
      snprintf(text, sizeof(text), "sector %d (tag %d) gave no packet and no drop event", out_sector,
               sector[out_sector].tag);
      fail(text);
    } else {
      dropped_packets++;
    }
    out_sector++;
  }
}

void bank_tb_beat(long long cycle, int tdata, int tkeep, int tlast, int tuser) {
  char text[240];
  int tag = tuser & 0xff;
  if (!out_open) {
    skip_dropped(tag);
    if (out_sector >= sectors) {
      snprintf(text, sizeof(text), "cycle %lld: beat with tag %d after the last sector", cycle, tag);
      fail(text);
      return;
    }
    out_open = 1;
    out_beats = 0;
  }
  sector_t *sec = &sector[out_sector];
  wrc_det_packet_t *p = &sec->packet;
  int k = out_beats++;
  compared_beats++;
  if (k >= p->beats) {
    snprintf(text, sizeof(text), "cycle %lld sector %d: beat %d past the %d of the codeword", cycle,
             out_sector, k, p->beats);
    fail(text);
  } else if (!tlast || k == p->beats - 1) {
    /* data beats in order, or the natural closing beat */
    if (!beat_equal(&p->beat[k], (uint32_t)tdata, tkeep, tlast, tuser, 0)) {
      snprintf(text, sizeof(text),
               "cycle %lld sector %d beat %d (bits %d-%d): expected %08x/%x/%d/%04x seen %08x/%x/%d/%04x",
               cycle, out_sector, k, 4 * k, 4 * k + 3, p->beat[k].tdata, p->beat[k].tkeep,
               p->beat[k].tlast, p->beat[k].tuser, (uint32_t)tdata, tkeep, tlast, tuser);
      fail(text);
    }
  } else {
    /* a packet cut short ends on the codeword's own closing beat with the flag */
    const wrc_llr_beat_t *close = &p->beat[p->beats - 1];
    if (!beat_equal(close, (uint32_t)tdata, tkeep, tlast, tuser, 1)) {
      snprintf(text, sizeof(text),
               "cycle %lld sector %d: closing beat after %d beats expected %08x/%x/%d/%04x seen %08x/%x/%d/%04x",
               cycle, out_sector, k, close->tdata, close->tkeep, 1, close->tuser | 1 << 13,
               (uint32_t)tdata, tkeep, tlast, tuser);
      fail(text);
    }
    flagged_packets++;
    if (strict_overflow) {
      snprintf(text, sizeof(text), "cycle %lld sector %d: overflow in a run that allows none", cycle,
               out_sector);
      fail(text);
    }
  }
  if (tlast) {
    if (k == p->beats - 1) complete_packets++;
    out_open = 0;
    out_sector++;
  }
}

/* first presentation of each beat, for the latency from the fr_ word */
void bank_tb_present(long long cycle) {
  while (presented_sector < sectors &&
         (!sector[presented_sector].modelled || presented_beat >= sector[presented_sector].packet.beats)) {
    if (!sector[presented_sector].modelled) return;
    presented_sector++;
    presented_beat = 0;
  }
  if (presented_sector >= sectors) return;
  sector_t *sec = &sector[presented_sector];
  int k = presented_beat++;
  for (int i = 0; i < 4; i++) {
    int b = 4 * k + i;
    if (b >= sec->packet.received) break;
    int word = (b + WRC_DET_HEAD_BITS) / 4;
    int64_t latency = cycle - sec->word_cycle[word];
    if (latency > latency_max) latency_max = latency;
    latency_bits++;
  }
}

void bank_tb_ns(long long cycle, const svBitVecVal *dec, const svBitVecVal *keep, svBit first,
                svBit last, const svBitVecVal *tag) {
  char text[200];
  if (ns_sector >= sectors) {
    snprintf(text, sizeof(text), "cycle %lld: decision beat after the last sector", cycle);
    fail(text);
    return;
  }
  wrc_det_packet_t *p = &sector[ns_sector].packet;
  int k = ns_beat++;
  compared_ns++;
  const wrc_llr_beat_t *want = &p->beat[k < p->beats ? k : p->beats - 1];
  int want_first = k == 0;
  int want_last = k == p->beats - 1;
  if ((int)(*dec & 15) != want->dec || (int)(*keep & 15) != want->tkeep || first != want_first ||
      last != want_last || (int)(*tag & 0xff) != p->tag) {
    snprintf(text, sizeof(text),
             "cycle %lld sector %d decision beat %d: dec/keep/first/last/tag expected %x/%x/%d/%d/%d seen %x/%x/%d/%d/%d",
             cycle, ns_sector, k, want->dec, want->tkeep, want_first, want_last, p->tag,
             (int)(*dec & 15), (int)(*keep & 15), first, last, (int)(*tag & 0xff));
    fail(text);
  }
  if (last || k >= p->beats - 1) {
    ns_sector++;
    ns_beat = 0;
  }
}

void bank_tb_event(long long cycle, svBit overflow, svBit drop, const svBitVecVal *drop_tag_bits,
                   svBit pool) {
  char text[160];
  overflow_events += overflow;
  if (drop) {
    drop_events++;
    drop_tag[drop_count++] = (int)(*drop_tag_bits & 0xff);
    if (strict_overflow) {
      snprintf(text, sizeof(text), "cycle %lld: codeword dropped in a run that allows none", cycle);
      fail(text);
    }
  }
  if (pool) {
    snprintf(text, sizeof(text), "cycle %lld: table pool exhausted on a stream in the sector format",
             cycle);
    fail(text);
  }
}

int bank_tb_done(void) { return out_sector >= sectors && ns_sector >= sectors; }

int bank_tb_report(int latency_limit) {
  char text[200];
  skip_dropped(-1);
  if (ns_sector < sectors) {
    snprintf(text, sizeof(text), "decision beats of %d sectors missing", sectors - ns_sector);
    fail(text);
  }
  for (int i = 0; i < drop_count; i++) {
    if (drop_tag[i] >= 0) {
      snprintf(text, sizeof(text), "drop event for tag %d with no missing packet", drop_tag[i]);
      fail(text);
    }
  }
  if (overflow_events != flagged_packets + dropped_packets) {
    snprintf(text, sizeof(text), "%d overflow events for %d flagged and %d dropped codewords",
             overflow_events, flagged_packets, dropped_packets);
    fail(text);
  }
  printf("bank tb: %d sectors: %d complete packets, %d flagged for overflow, %d dropped whole\n",
         sectors, complete_packets, flagged_packets, dropped_packets);
  printf("bank tb: %lld llr beats and %lld decision beats compared\n", compared_beats, compared_ns);
  if (latency_limit > 0) {
    printf("bank tb: fr word to first presentation of its beat, max %lld cycles over %lld bits (chapter limit %d)\n",
           (long long)latency_max, latency_bits, latency_limit);
    if (latency_bits == 0 || latency_max > latency_limit) fail("latency above the chapter's figure");
  }
  if (compared_beats == 0) fail("no beat compared");
  return failures;
}
