#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sova_model.h"
#include "svdpi.h"

#define TABLE_SETS 6
#define MAX_FAILS 20

typedef struct {
  wrc_sova_in_t in;
  int table_index;
} pair_t;

typedef struct {
  wrc_sova_out_t out;
} expect_t;

static uint64_t rng_state;
static wrc_np_coef_t coef[TABLE_SETS];
static int target[TABLE_SETS][2];
static wrc_sova_table_t table[TABLE_SETS];
static uint32_t packed[TABLE_SETS][WRC_SOVA_TABLE_WORDS];

static pair_t *pairs;
static int pair_count;
static int pair_alloc;
static int pair_next;

static wrc_sova_engine_t engine;
static expect_t *expected;
static int expect_head;
static int expect_tail;
static int64_t *entered;
static int entered_count;

static int windows;
static int resets;
static int failures;
static long long compared_bits;
static long long compared_pairs;
static long long erased_bits;
static long long prior_bits;

static int corners;
static int table_jobs;
static int table_job_next;
static int table_checked;
static wrc_np_coef_t job_coef;
static int job_g1;
static int job_g2;
static int64_t job_start = -1;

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
  if (failures <= MAX_FAILS) printf("sova tb: %s\n", text);
}

static void push_pair(const pair_t *pair) {
  if (pair_count == pair_alloc) {
    pair_alloc = pair_alloc ? 2 * pair_alloc : 4096;
    pairs = realloc(pairs, (size_t)pair_alloc * sizeof(pair_t));
  }
  pairs[pair_count++] = *pair;
}

static void random_coef(wrc_np_coef_t *c, int *g1, int *g2, int plain) {
  wrc_np_coef_reset(c);
  *g1 = uniform(-20, 90);
  *g2 = uniform(-30, 40);
  if (plain) return;
  for (int i = 0; i < WRC_SOVA_PATTERNS; i++) {
    c->p1[i] = uniform(-160, 160);
    c->p2[i] = uniform(-120, 120);
    c->var[i] = uniform(30, 72);
  }
}

/* a field at one of its register limits, or anywhere between them */
static int limit_or_any(int lo, int hi) {
  int pick = uniform(0, 3);
  return pick == 0 ? lo : pick == 1 ? hi : uniform(lo, hi);
}

/*
 * sets 0 to 3 put every field at a limit of its register: all lowest, all
 * highest, the corners mixed by pattern, and the largest variance with any
 * predictor; later sets draw each field at a limit or across its whole range
 */
static void corner_coef(wrc_np_coef_t *c, int *g1, int *g2, int set) {
  for (int i = 0; i < WRC_SOVA_PATTERNS; i++) {
    switch (set) {
      case 0:
        c->p1[i] = -512;
        c->p2[i] = -512;
        c->var[i] = 0;
        break;
      case 1:
        c->p1[i] = 511;
        c->p2[i] = 511;
        c->var[i] = 0;
        break;
      case 2:
        c->p1[i] = i & 1 ? 511 : -512;
        c->p2[i] = i & 2 ? -512 : 511;
        c->var[i] = i & 4 ? 0 : 127;
        break;
      case 3:
        c->p1[i] = limit_or_any(-512, 511);
        c->p2[i] = limit_or_any(-512, 511);
        c->var[i] = 127;
        break;
      default:
        c->p1[i] = limit_or_any(-512, 511);
        c->p2[i] = limit_or_any(-512, 511);
        c->var[i] = limit_or_any(0, 127);
        break;
    }
  }
  static const int target_limit[4][2] = {{-128, -128}, {127, 127}, {-128, 127}, {127, -128}};
  if (set < 4) {
    *g1 = target_limit[set][0];
    *g2 = target_limit[set][1];
  } else {
    *g1 = limit_or_any(-128, 127);
    *g2 = limit_or_any(-128, 127);
  }
}

static int clip(double v) {
  long r = lround(v);
  if (r > 127) r = 127;
  if (r < -127) r = -127;
  return (int)r;
}

enum { KIND_FIRST, KIND_MIDDLE, KIND_SHORT, KIND_ABORT, KIND_ERASED, KIND_PRIOR, KIND_WORST };

/* one window laid out as the bank would, with its own bits and samples */
static void add_window(int kind, int gap_cycles) {
  int t = uniform(0, TABLE_SETS - 1);
  int first_window = kind == KIND_FIRST || (kind == KIND_SHORT && uniform(0, 1));
  int data = 512;
  if (kind == KIND_SHORT || kind == KIND_ABORT) data = uniform(1, 511);
  int warm = first_window ? 0 : 64;
  int end = warm + data + 64;
  if (end & 1) end++;
  int abort_at = kind == KIND_ABORT ? warm + data - 1 : end;
  int bits = end;
  double sigma = uniform(3, 22);

  int *a = calloc((size_t)bits + 6, sizeof(int));
  int *y = calloc((size_t)bits + 6, sizeof(int));
  int *prior = calloc((size_t)bits + 6, sizeof(int));
  for (int i = 0; i < bits + 6; i++) a[i] = (int)(next_random() & 1);
  double g1 = target[t][0] / 64.0;
  double g2 = target[t][1] / 64.0;
  for (int i = 2; i < bits + 6; i++) {
    double level = 32.0 * ((a[i] ? 1 : -1) + g1 * (a[i - 1] ? 1 : -1) + g2 * (a[i - 2] ? 1 : -1));
    y[i] = clip(level + sigma * gauss());
  }
  /* index 4 is bit P0 */
  int base = 4;
  if (kind == KIND_ERASED) {
    for (int run = 0; run < 6; run++) {
      int at = uniform(0, bits - 1);
      int length = run < 3 ? 1 : uniform(2, 40);
      for (int i = at; i < at + length && i < bits; i++) y[base + i] = WRC_SOVA_ERASED;
    }
    if (uniform(0, 1)) y[base - 1] = WRC_SOVA_ERASED;
  }
  if (kind == KIND_PRIOR) {
    for (int i = 0; i < bits; i++) prior[base + i] = uniform(-32, 31);
  }
  if (kind == KIND_WORST) {
    for (int i = 0; i < bits + 6; i++) y[i] = (next_random() & 1) ? 127 : -127;
    for (int i = 0; i < bits; i++) {
      int agree = uniform(0, 3) == 0;
      int favours_zero = agree ? !a[base + i] : a[base + i];
      prior[base + i] = favours_zero ? 31 : -32;
    }
  }
  for (int i = abort_at + 1; i < bits; i++) y[base + i] = WRC_SOVA_ERASED;

  for (int g = 0; g < gap_cycles; g++) {
    pair_t idle;
    memset(&idle, 0, sizeof(idle));
    idle.table_index = -1;
    push_pair(&idle);
  }

  int state = a[base - 1] | a[base - 2] << 1 | a[base - 3] << 2 | a[base - 4] << 3;
  for (int n = 0; n < bits / 2; n++) {
    pair_t pair;
    memset(&pair, 0, sizeof(pair));
    pair.in.valid = 1;
    pair.in.first = n == 0;
    pair.in.last = n == bits / 2 - 1;
    pair.in.known = first_window && n == 0;
    pair.in.state = pair.in.first ? (first_window ? state : uniform(0, 15)) : uniform(0, 15);
    if (n == 0 && first_window) {
      pair.in.history[0] = y[base - 2];
      pair.in.history[1] = y[base - 1];
    } else if (n == 0) {
      pair.in.history[0] = WRC_SOVA_ERASED;
      pair.in.history[1] = WRC_SOVA_ERASED;
    } else {
      pair.in.history[0] = uniform(-128, 127);
      pair.in.history[1] = uniform(-128, 127);
    }
    for (int j = 0; j < 2; j++) {
      int p = 2 * n + j;
      pair.in.sample[j] = y[base + p];
      pair.in.prior[j] = prior[base + p];
      if (p >= warm && p < warm + data && p <= abort_at) pair.in.emit |= 1 << j;
      if (pair.in.emit >> j & 1) {
        erased_bits += y[base + p] == WRC_SOVA_ERASED;
        prior_bits += prior[base + p] != 0;
      }
    }
    pair.in.tag = windows & 0xff;
    pair.table_index = t;
    push_pair(&pair);
  }
  windows++;
  free(a);
  free(y);
  free(prior);
}

int sova_tb_init(int seed, int window_count, int jobs, int corner_sets) {
  setvbuf(stdout, NULL, _IOLBF, 0);
  rng_state = 0x9e3779b97f4a7c15ull ^ (uint64_t)seed * 0x100000001b3ull;
  for (int i = 0; i < 8; i++) next_random();
  corners = corner_sets;
  for (int t = 0; t < TABLE_SETS; t++) {
    if (corners)
      corner_coef(&coef[t], &target[t][0], &target[t][1], t);
    else
      random_coef(&coef[t], &target[t][0], &target[t][1], t == 0);
    wrc_sova_derive(&coef[t], target[t][0], target[t][1], &table[t]);
    wrc_sova_pack(&table[t], packed[t]);
  }

  /* the opening windows cover each kind once, then a random mix */
  int kinds[] = {KIND_FIRST, KIND_MIDDLE, KIND_SHORT,  KIND_ABORT, KIND_ERASED,
                 KIND_PRIOR, KIND_WORST,  KIND_MIDDLE, KIND_FIRST};
  int fixed = (int)(sizeof(kinds) / sizeof(kinds[0]));
  for (int w = 0; w < window_count; w++) {
    int kind = w < fixed ? kinds[w] : uniform(KIND_FIRST, KIND_WORST);
    int gap = (w > fixed && uniform(0, 7) == 0) ? uniform(1, 30) : 0;
    add_window(kind, gap);
  }
  for (int g = 0; g < WRC_SOVA_LATENCY + 8; g++) {
    pair_t idle;
    memset(&idle, 0, sizeof(idle));
    idle.table_index = -1;
    push_pair(&idle);
  }
  expected = calloc((size_t)pair_count + 64, sizeof(expect_t));
  entered = calloc((size_t)pair_count + 64, sizeof(int64_t));
  wrc_sova_init(&engine);
  table_jobs = jobs;
  printf("sova tb: seed %d, %d windows, %d cycles of input, %d table derivations%s\n", seed, windows,
         pair_count, jobs, corners ? ", coefficients at their limits" : "");
  return 0;
}

/* inputs of cycle `cycle`; returns 0 once every pair has been sent */
int sova_tb_drive(long long cycle, svBit *valid, svBit *first, svBit *last, svBit *known,
                  svBitVecVal *state, svBitVecVal *history, svBitVecVal *sample,
                  svBitVecVal *prior, svBitVecVal *emit, svBitVecVal *tag, svBitVecVal *table_bits) {
  if (pair_next >= pair_count) {
    *valid = 0;
    return 0;
  }
  pair_t *pair = &pairs[pair_next++];
  wrc_sova_in_t in = pair->in;
  if (pair->table_index >= 0) in.table = &table[pair->table_index];
  *valid = (svBit)in.valid;
  *first = (svBit)in.first;
  *last = (svBit)in.last;
  *known = (svBit)in.known;
  *state = (svBitVecVal)(in.state & 15);
  *history = (svBitVecVal)((in.history[0] & 0xff) | (in.history[1] & 0xff) << 8);
  *sample = (svBitVecVal)((in.sample[0] & 0xff) | (in.sample[1] & 0xff) << 8);
  *prior = (svBitVecVal)((in.prior[0] & 0x3f) | (in.prior[1] & 0x3f) << 6);
  *emit = (svBitVecVal)in.emit;
  *tag = (svBitVecVal)in.tag;
  /* the table bus carries a stale set outside in_first, as a bank would */
  int shown = pair->table_index >= 0 ? pair->table_index : 0;
  memcpy(table_bits, packed[shown], sizeof(packed[shown]));

  wrc_sova_out_t out;
  wrc_sova_step(&engine, &in, &out);
  if (out.valid) {
    expected[expect_tail++].out = out;
  }
  if (in.valid) entered[entered_count++] = cycle;
  return 1;
}

/*
 * rst_n was low: pairs in flight are lost and the rest of the open window is
 * skipped, because the first pair after a reset must open a window
 */
void sova_tb_reset(void) {
  expect_head = expect_tail;
  entered_count = expect_tail;
  while (pair_next < pair_count && !(pairs[pair_next].in.valid && pairs[pair_next].in.first))
    pair_next++;
  wrc_sova_init(&engine);
  resets++;
}

void sova_tb_check(long long cycle, svBit valid, svBit first, svBit last,
                   const svBitVecVal *emit, const svBitVecVal *tag, const svBitVecVal *llr,
                   const svBitVecVal *dec) {
  char text[240];
  if (!valid) return;
  if (expect_head >= expect_tail) {
    snprintf(text, sizeof(text), "cycle %lld: out_valid with no pair expected", cycle);
    fail(text);
    return;
  }
  int64_t entry = expect_head < entered_count ? entered[expect_head] : -1;
  wrc_sova_out_t *o = &expected[expect_head++].out;
  compared_pairs++;
  int seen_emit = (int)(*emit & 3);
  int seen_tag = (int)(*tag & 0xff);
  if (cycle - entry != WRC_SOVA_LATENCY) {
    snprintf(text, sizeof(text), "cycle %lld: pair of cycle %lld leaves after %lld cycles, expected %d",
             cycle, (long long)entry, cycle - entry, WRC_SOVA_LATENCY);
    fail(text);
  }
  if (first != o->first || last != o->last || seen_emit != o->emit || seen_tag != o->tag) {
    snprintf(text, sizeof(text),
             "cycle %lld window %d: first/last/emit/tag expected %d/%d/%d/%d seen %d/%d/%d/%d", cycle,
             o->tag, o->first, o->last, o->emit, o->tag, first, last, seen_emit, seen_tag);
    fail(text);
  }
  for (int i = 0; i < 2; i++) {
    if (!(o->emit >> i & 1)) continue;
    int seen_llr = (int)((*llr >> (6 * i)) & 0x3f);
    if (seen_llr >= 32) seen_llr -= 64;
    int seen_dec = (int)((*dec >> i) & 1);
    compared_bits++;
    if (seen_llr != o->llr[i] || seen_dec != o->dec[i]) {
      snprintf(text, sizeof(text),
               "cycle %lld window %d bit %d of the pair: llr/dec expected %d/%d seen %d/%d", cycle,
               o->tag, i, o->llr[i], o->dec[i], seen_llr, seen_dec);
      fail(text);
    }
  }
}

/* a table job: returns 1 with the inputs of a new derivation */
int sova_tb_table_job(svBitVecVal *p1, svBitVecVal *p2, svBitVecVal *var, svBitVecVal *g1,
                      svBitVecVal *g2) {
  if (table_job_next >= table_jobs) return 0;
  if (corners)
    corner_coef(&job_coef, &job_g1, &job_g2, table_job_next % (TABLE_SETS + 2));
  else
    random_coef(&job_coef, &job_g1, &job_g2, 0);
  if (table_job_next == 1 && !corners) {
    for (int c = 0; c < WRC_SOVA_PATTERNS; c++) {
      job_coef.p1[c] = c & 1 ? 511 : -512;
      job_coef.p2[c] = c & 2 ? -512 : 511;
      job_coef.var[c] = c & 4 ? 0 : 127;
    }
    job_g1 = -128;
    job_g2 = 127;
  }
  memset(p1, 0, 12);
  memset(p2, 0, 12);
  memset(var, 0, 8);
  for (int c = 0; c < WRC_SOVA_PATTERNS; c++) {
    for (int b = 0; b < 10; b++) {
      int bit = 10 * c + b;
      p1[bit >> 5] |= (svBitVecVal)((job_coef.p1[c] >> b) & 1) << (bit & 31);
      p2[bit >> 5] |= (svBitVecVal)((job_coef.p2[c] >> b) & 1) << (bit & 31);
    }
    for (int b = 0; b < 7; b++) {
      int bit = 7 * c + b;
      var[bit >> 5] |= (svBitVecVal)((job_coef.var[c] >> b) & 1) << (bit & 31);
    }
  }
  *g1 = (svBitVecVal)(job_g1 & 0xff);
  *g2 = (svBitVecVal)(job_g2 & 0xff);
  table_job_next++;
  return 1;
}

void sova_tb_table_started(long long cycle) { job_start = cycle; }

/* a reset during a derivation: that derivation never finishes */
void sova_tb_table_abandon(void) {
  if (job_start < 0) return;
  job_start = -1;
  table_jobs--;
  table_job_next--;
}

void sova_tb_table_done(long long cycle, const svBitVecVal *bits) {
  char text[200];
  if (job_start < 0) {
    snprintf(text, sizeof(text), "cycle %lld: table done with no start", cycle);
    fail(text);
    return;
  }
  if (cycle - job_start != 37) {
    snprintf(text, sizeof(text), "cycle %lld: table done %lld cycles after start, expected 37", cycle,
             cycle - job_start);
    fail(text);
  }
  wrc_sova_table_t want;
  wrc_sova_table_t seen;
  uint32_t words[WRC_SOVA_TABLE_WORDS];
  wrc_sova_derive(&job_coef, job_g1, job_g2, &want);
  for (int i = 0; i < WRC_SOVA_TABLE_WORDS; i++) words[i] = bits[i];
  wrc_sova_unpack(words, &seen);
  for (int c = 0; c < WRC_SOVA_PATTERNS; c++) {
    if (seen.s[c] != want.s[c] || seen.b1[c] != want.b1[c] || seen.b2[c] != want.b2[c] ||
        seen.l[c] != want.l[c]) {
      snprintf(text, sizeof(text),
               "table %d pattern %d: S/B1/B2/L expected %d/%d/%d/%d seen %d/%d/%d/%d", table_checked,
               c, want.s[c], want.b1[c], want.b2[c], want.l[c], seen.s[c], seen.b1[c], seen.b2[c],
               seen.l[c]);
      fail(text);
    }
  }
  for (int q = 0; q < WRC_SOVA_BRANCHES; q++) {
    if (seen.d[q] != want.d[q]) {
      snprintf(text, sizeof(text), "table %d branch pattern %d: D expected %d seen %d", table_checked,
               q, want.d[q], seen.d[q]);
      fail(text);
    }
  }
  table_checked++;
  job_start = -1;
}

int sova_tb_report(void) {
  if (expect_head != expect_tail) {
    char text[120];
    snprintf(text, sizeof(text), "%d expected pairs never left the engine", expect_tail - expect_head);
    fail(text);
  }
  if (table_checked != table_jobs) fail("not every table derivation finished");
  if (compared_bits == 0) fail("no bit compared");
  printf("sova tb: %lld pairs and %lld emitted bits compared (%lld erased, %lld with a prior)\n",
         compared_pairs, compared_bits, erased_bits, prior_bits);
  printf("sova tb: %d table sets compared, %d resets in mid-window\n", table_checked, resets);
  printf("sova tb: model spread %d (bound 1020), largest candidate gap %d (bound 1530), largest branch %d\n",
         engine.max_spread, engine.max_candidate_gap, engine.max_branch);
  if (engine.max_spread > 1020 || engine.max_candidate_gap > 1530 || engine.compare_faults)
    fail("model metrics left the stated bounds");
  return failures;
}
