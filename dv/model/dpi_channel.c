#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "afe.h"
#include "channel.h"
#include "wrc_model.h"

#define CASE_LINE 512
#define SCRIPT_MAX 1024
#define GAP_MAX 128
#define HOLD_MAX 16
#define HOLD_READS 4096

enum { SCRIPT_WRITE, SCRIPT_POLL, SCRIPT_RACE };

typedef struct {
  int kind;
  int addr;
  uint32_t data;
  int sector;
  int at;
} script_t;

/* adc words delivered with adc_valid low, placed at a codeword bit of a sector or after its gate fall */
typedef struct {
  int sector;
  int bit;
  int after_fall;           /* cycles from the gate's fall, -1 to place the gap at bit */
  int words;
  int placed;
  int64_t first;
} gap_t;

/* a register that must read the same from one sector start to the next */
typedef struct {
  int addr;
  int sector;
  int reads;
  uint32_t first_value;
  int changed;
  int64_t changed_cycle;
  uint32_t changed_value;
} hold_t;

/* a register that must take several values over the run, so a write-back is seen to land */
#define MOVES_MAX 8
#define MOVES_VALUES 64

typedef struct {
  int addr;
  int wanted;
  int reads;
  int distinct;
  uint32_t value[MOVES_VALUES];
} moves_t;

/*
 * gate-high and gate-low cycles that a case wants for a sector, the fe_ words between its EOS word and
 * the next SOS word, and what read_gate and fe_ showed
 */
#define GATE_MAX 256

typedef struct {
  int wanted;
  int want_high;
  int want_low;
  int want_between;
  int seen_high;
  int seen_low;
  int seen_between;
  int seen_tag;
  int64_t seen_rise;
} gate_t;

/* a sector that commits a VGA_INIT below the held code, whether it is measured, and its phase */
typedef struct {
  int vga_given;
  int vga_below;
  int measured;
  int phase_given;
  double phase;
} first_read_t;

typedef struct {
  wrc_channel_cfg_t channel_cfg;
  wrc_afe_cfg_t afe_cfg;
  wrc_channel_t *channel;
  wrc_afe_t afe;
  wrc_channel_cycle_t last;
  int codes[4];
  int64_t run_cycles;
  int adc_gaps;             /* words per thousand delivered with adc_valid low */
  uint64_t gap_draws;
  script_t script[SCRIPT_MAX];
  int script_count;
  gap_t gap[GAP_MAX];
  int gap_count;
  hold_t hold[HOLD_MAX];
  int hold_count;
  moves_t moves[MOVES_MAX];
  int moves_count;
  gate_t gate[GATE_MAX];
  int gate_wanted;
  int gate_before;
  int gate_rises;
  int gate_run;
  int64_t gate_cycle;
  int fe_ends;              /* EOS words seen on fe_ */
  int fe_between;           /* fe_ words since the last EOS word, -1 once the next SOS word came */
  first_read_t first_read[GATE_MAX];
  char override[CASE_LINE]; /* channel fields from the command line */
  char error[256];
} dpi_state_t;

static dpi_state_t state;

static int set_channel_field(wrc_channel_cfg_t *cfg, const char *key, double value) {
  if (!strcmp(key, "seed")) {
    cfg->seed = (uint64_t)value;
  } else if (!strcmp(key, "pw50")) {
    cfg->pw50 = value;
  } else if (!strcmp(key, "offset")) {
    cfg->offset = value;
  } else if (!strcmp(key, "phase")) {
    cfg->phase = value;
  } else if (!strcmp(key, "snr_db")) {
    cfg->use_snr = 1;
    cfg->snr_db = value;
  } else if (!strcmp(key, "jitter_share")) {
    cfg->jitter_share = value;
  } else if (!strcmp(key, "white_sigma")) {
    cfg->use_snr = 0;
    cfg->white_sigma = value;
  } else if (!strcmp(key, "jitter_sigma")) {
    cfg->use_snr = 0;
    cfg->jitter_sigma = value;
  } else if (!strcmp(key, "dc_offset")) {
    cfg->dc_offset = value;
  } else if (!strcmp(key, "asymmetry")) {
    cfg->asymmetry = value;
  } else if (!strcmp(key, "wander_amplitude")) {
    cfg->wander_amplitude = value;
  } else if (!strcmp(key, "wander_period")) {
    cfg->wander_period = value;
  } else if (!strcmp(key, "wander_phase")) {
    cfg->wander_phase = value;
  } else if (!strcmp(key, "coupling_corner")) {
    cfg->coupling_corner = value;
  } else if (!strcmp(key, "lead_bits")) {
    cfg->lead_bits = (int)value;
  } else if (!strcmp(key, "scramble_sideband")) {
    cfg->scramble_sideband = (int)value;
  } else {
    return -1;
  }
  return 0;
}

static int set_afe_field(wrc_afe_cfg_t *cfg, const char *key, double value) {
  if (!strcmp(key, "lsb_per_unit")) {
    cfg->lsb_per_unit = value;
  } else if (!strcmp(key, "reset_vga")) {
    cfg->reset_vga = (int)value;
  } else if (!strcmp(key, "reset_offset")) {
    cfg->reset_offset = (int)value;
  } else if (!strcmp(key, "latency")) {
    cfg->latency = (int)value;
  } else {
    return -1;
  }
  return 0;
}

static int set_sector_field(wrc_sector_cfg_t *sec, const char *key, double value) {
  if (!strcmp(key, "tag")) {
    sec->tag = (int)value;
  } else if (!strcmp(key, "zone")) {
    sec->zone = (int)value;
  } else if (!strcmp(key, "cw_len")) {
    sec->cw_len = (int)value;
  } else if (!strcmp(key, "gap_bits")) {
    sec->gap_bits = (int)value;
  } else if (!strcmp(key, "preamble_bits")) {
    sec->preamble_bits = (int)value;
  } else if (!strcmp(key, "primary_mark")) {
    sec->primary_mark = (uint32_t)(int64_t)value;
  } else if (!strcmp(key, "alternate_mark")) {
    sec->alternate_mark = (uint32_t)(int64_t)value;
  } else if (!strcmp(key, "primary_errors")) {
    sec->primary_errors = (int)value;
  } else if (!strcmp(key, "alternate_errors")) {
    sec->alternate_errors = (int)value;
  } else if (!strcmp(key, "drop_bit")) {
    sec->drop_bit = (int32_t)value;
  } else if (!strcmp(key, "data_seed")) {
    sec->data_seed = (uint64_t)value;
  } else if (!strcmp(key, "short_gap")) {
    sec->short_gap = (int)value;
  } else if (!strcmp(key, "cut")) {
    sec->cut = (int)value;
  } else if (!strcmp(key, "gate_bits")) {
    sec->gate_bits = (int)value;
  } else {
    return -1;
  }
  return 0;
}

/* onset either as a media bit or relative to a part of an earlier sector */
typedef struct {
  wrc_asperity_t ta;
  int sector;
  int part;                 /* 0 media bit, 1 preamble, 2 primary mark, 3 alternate mark, 4 codeword */
  int64_t at;
} asperity_place_t;

static int set_asperity_field(asperity_place_t *place, const char *key, double value) {
  wrc_asperity_t *ta = &place->ta;
  const char *const parts[] = {"preamble", "primary", "alternate", "codeword"};
  for (int i = 0; i < 4; i++) {
    if (!strcmp(key, parts[i])) {
      place->part = i + 1;
      place->at = (int64_t)value;
      return 0;
    }
  }
  if (!strcmp(key, "sector")) {
    place->sector = (int)value;
  } else if (!strcmp(key, "bit")) {
    ta->bit = (int64_t)value;
  } else if (!strcmp(key, "amplitude")) {
    ta->amplitude = value;
  } else if (!strcmp(key, "rise")) {
    ta->rise = value;
  } else if (!strcmp(key, "decay")) {
    ta->decay = value;
  } else {
    return -1;
  }
  return 0;
}

void sp_channel_defaults(void) {
  wrc_channel_free(state.channel);
  memset(&state, 0, sizeof(state));
  wrc_channel_defaults(&state.channel_cfg);
  wrc_afe_defaults(&state.afe_cfg);
}

int sp_channel_set(const char *key, double value) {
  if (set_channel_field(&state.channel_cfg, key, value) == 0) {
    return 0;
  }
  if (!strcmp(key, "adc_gaps")) {
    state.adc_gaps = (int)value;
    return 0;
  }
  return set_afe_field(&state.afe_cfg, key, value);
}

static int parse_pairs(char *text, int (*apply)(void *, const char *, double), void *target);
static int apply_channel(void *target, const char *key, double value);

/* channel fields that a run sets over the case's channel lines, as key=value pairs */
int sp_channel_override(const char *pairs) {
  char text[CASE_LINE];
  size_t used = strlen(state.override);
  snprintf(text, sizeof(text), "%s", pairs);
  if (parse_pairs(text, apply_channel, NULL) ||
      used + strlen(pairs) + 2 > sizeof(state.override)) {
    return -1;
  }
  snprintf(state.override + used, sizeof(state.override) - used, "%s%s", used ? " " : "", pairs);
  return 0;
}

int sp_channel_open(void) {
  if (state.override[0]) {
    char text[CASE_LINE];
    snprintf(text, sizeof(text), "%s", state.override);
    if (parse_pairs(text, apply_channel, NULL)) {
      return -1;
    }
    printf("channel: %s from the command line\n", state.override);
  }
  wrc_channel_free(state.channel);
  state.channel = wrc_channel_new(&state.channel_cfg);
  wrc_afe_init(&state.afe, &state.afe_cfg);
  return state.channel ? 0 : -1;
}

/* fields are given as key=value pairs separated by blanks */
static int parse_pairs(char *text, int (*apply)(void *, const char *, double), void *target) {
  char *save = NULL;
  for (char *item = strtok_r(text, " \t\r\n", &save); item; item = strtok_r(NULL, " \t\r\n", &save)) {
    char *equals = strchr(item, '=');
    if (!equals) {
      return -1;
    }
    *equals = '\0';
    char *end = NULL;
    double value = strtod(equals + 1, &end);
    if (end == equals + 1 || *end != '\0') {
      value = (double)strtoll(equals + 1, &end, 0);
      if (*end != '\0') {
        return -1;
      }
    }
    if (apply(target, item, value)) {
      return -1;
    }
  }
  return 0;
}

typedef struct {
  wrc_sector_cfg_t cfg;
  int want_high;
  int want_low;
  int want_between;
  first_read_t first_read;
} sector_line_t;

static int apply_sector(void *target, const char *key, double value) {
  sector_line_t *line = target;
  if (!strcmp(key, "gate_cycles")) {
    line->want_high = (int)value;
    return 0;
  }
  if (!strcmp(key, "low_cycles")) {
    line->want_low = (int)value;
    return 0;
  }
  if (!strcmp(key, "between_words")) {
    line->want_between = (int)value;
    return 0;
  }
  if (!strcmp(key, "vga_below")) {
    line->first_read.vga_given = 1;
    line->first_read.vga_below = (int)value;
    return value >= 0 ? 0 : -1;
  }
  if (!strcmp(key, "measure")) {
    line->first_read.measured = value != 0;
    return 0;
  }
  if (!strcmp(key, "phase")) {
    line->first_read.phase_given = 1;
    line->first_read.phase = value;
    return value >= 0 && value < 1 ? 0 : -1;
  }
  return set_sector_field(&line->cfg, key, value);
}

static int apply_asperity(void *target, const char *key, double value) {
  return set_asperity_field(target, key, value);
}

static int apply_channel(void *target, const char *key, double value) {
  (void)target;
  return sp_channel_set(key, value);
}

static int apply_script(void *target, const char *key, double value) {
  script_t *entry = target;
  if (!strcmp(key, "addr")) {
    entry->addr = (int)value;
  } else if (!strcmp(key, "data")) {
    entry->data = (uint32_t)(int64_t)value;
  } else if (!strcmp(key, "sector")) {
    entry->sector = (int)value;
  } else if (!strcmp(key, "at")) {
    entry->at = (int)value;
  } else {
    return -1;
  }
  return 0;
}

typedef struct {
  int count;
  uint64_t seed;
  int cw_min;
  int cw_max;
  int zones;
  int errors_max;
  int errors_far;           /* errors only from 0, 1, errors_max - 1 and errors_max */
  int drop_percent;
  int gap_min;
  int gap_max;
} random_sectors_t;

static int apply_random(void *target, const char *key, double value) {
  random_sectors_t *r = target;
  if (!strcmp(key, "count")) {
    r->count = (int)value;
  } else if (!strcmp(key, "seed")) {
    r->seed = (uint64_t)value;
  } else if (!strcmp(key, "cw_min")) {
    r->cw_min = (int)value;
  } else if (!strcmp(key, "cw_max")) {
    r->cw_max = (int)value;
  } else if (!strcmp(key, "zones")) {
    r->zones = (int)value;
  } else if (!strcmp(key, "errors_max")) {
    r->errors_max = (int)value;
  } else if (!strcmp(key, "errors_far")) {
    r->errors_far = (int)value;
  } else if (!strcmp(key, "drop_percent")) {
    r->drop_percent = (int)value;
  } else if (!strcmp(key, "gap_min")) {
    r->gap_min = (int)value;
  } else if (!strcmp(key, "gap_max")) {
    r->gap_max = (int)value;
  } else {
    return -1;
  }
  return 0;
}

/* draws from 0 to n - 1 on a counter-based stream */
static int draw_below(uint64_t seed, uint64_t *counter, int n) {
  return n <= 1 ? 0 : (int)(wrc_channel_mix(seed, (*counter)++) % (uint64_t)n);
}

static int add_random_sectors(const random_sectors_t *r) {
  uint64_t counter = 0;
  for (int i = 0; i < r->count; i++) {
    wrc_sector_cfg_t sec;
    wrc_sector_defaults(&sec);
    sec.tag = (wrc_channel_sector_count(state.channel) * 37 + 5) & 0xff;
    do {
      sec.zone = draw_below(r->seed, &counter, WRC_ZONES);
    } while (!((r->zones >> sec.zone) & 1));
    sec.cw_len = r->cw_min + draw_below(r->seed, &counter, r->cw_max - r->cw_min + 1);
    sec.gap_bits = r->gap_min + draw_below(r->seed, &counter, r->gap_max - r->gap_min + 1);
    sec.primary_errors = draw_below(r->seed, &counter, r->errors_max + 1);
    sec.alternate_errors = draw_below(r->seed, &counter, r->errors_max + 1);
    if (r->errors_far) {
      const int far[4] = {0, 1, r->errors_max - 1, r->errors_max};
      sec.primary_errors = far[sec.primary_errors & 3];
      sec.alternate_errors = far[sec.alternate_errors & 3];
    }
    if (draw_below(r->seed, &counter, 100) < r->drop_percent) {
      sec.drop_bit = draw_below(r->seed, &counter, sec.cw_len + 200) - 150;
    }
    if (wrc_channel_add_sector(state.channel, &sec) < 0) {
      return -1;
    }
  }
  return 0;
}

static int apply_gap(void *target, const char *key, double value) {
  gap_t *gap = target;
  if (!strcmp(key, "sector")) {
    gap->sector = (int)value;
  } else if (!strcmp(key, "bit")) {
    gap->bit = (int)value;
  } else if (!strcmp(key, "after_fall")) {
    gap->after_fall = (int)value;
  } else if (!strcmp(key, "words")) {
    gap->words = (int)value;
  } else {
    return -1;
  }
  return 0;
}

static int apply_moves(void *target, const char *key, double value) {
  moves_t *moves = target;
  if (!strcmp(key, "addr")) {
    moves->addr = (int)value;
  } else if (!strcmp(key, "values")) {
    moves->wanted = (int)value;
  } else {
    return -1;
  }
  return 0;
}

static int apply_hold(void *target, const char *key, double value) {
  hold_t *hold = target;
  if (!strcmp(key, "addr")) {
    hold->addr = (int)value;
  } else if (!strcmp(key, "sector")) {
    hold->sector = (int)value;
  } else {
    return -1;
  }
  return 0;
}

/* first channel cycle whose first sample is at or after the centre of codeword bit b */
static int64_t cycle_of_bit(const wrc_sector_t *sec, int bit) {
  double time = (double)(sec->cw_bit + bit);
  double step = 4.0 * (1.0 + state.channel_cfg.offset);
  int64_t n = (int64_t)((time - state.channel_cfg.phase) / step);
  while (n > 0 && state.channel_cfg.phase + (double)(n - 1) * step >= time) {
    n--;
  }
  while (state.channel_cfg.phase + (double)n * step < time) {
    n++;
  }
  return n;
}

static int resolve_gaps(void) {
  for (int i = 0; i < state.gap_count; i++) {
    const wrc_sector_t *sec = wrc_channel_sector(state.channel, state.gap[i].sector);
    if (!sec || state.gap[i].words <= 0) {
      return -1;
    }
    if (state.gap[i].after_fall < 0) {
      state.gap[i].first = cycle_of_bit(sec, state.gap[i].bit);
      state.gap[i].placed = 1;
    }
  }
  return 0;
}

/* counts of noise-statistics events that a case must produce */
extern int wrc_noise_case_expect(const char *key, int value);

static int apply_expect(void *target, const char *key, double value) {
  (void)target;
  return wrc_noise_case_expect(key, (int)value);
}

static int apply_run(void *target, const char *key, double value) {
  if (strcmp(key, "cycles")) {
    return -1;
  }
  *(int64_t *)target = (int64_t)value;
  return 0;
}

int sp_sector_add(const char *pairs) {
  sector_line_t line = {.want_high = -1, .want_low = -1, .want_between = -1};
  wrc_sector_defaults(&line.cfg);
  char text[CASE_LINE];
  snprintf(text, sizeof(text), "%s", pairs);
  if (!state.channel || parse_pairs(text, apply_sector, &line)) {
    return -1;
  }
  int index = wrc_channel_add_sector(state.channel, &line.cfg);
  if (index >= 0 && (line.first_read.vga_given || line.first_read.measured || line.first_read.phase_given)) {
    if (index >= GATE_MAX) {
      return -1;
    }
    state.first_read[index] = line.first_read;
  }
  if (index < 0 || (line.want_high < 0 && line.want_low < 0 && line.want_between < 0)) {
    return index;
  }
  if (index >= GATE_MAX) {
    return -1;
  }
  state.gate[index].wanted = 1;
  state.gate[index].want_high = line.want_high;
  state.gate[index].want_low = line.want_low;
  state.gate[index].want_between = line.want_between;
  state.gate_wanted++;
  return index;
}

int sp_asperity_add(const char *pairs) {
  asperity_place_t place = {{0, 0.0, 0.0, 100.0}, 0, 0, 0};
  char text[CASE_LINE];
  snprintf(text, sizeof(text), "%s", pairs);
  if (!state.channel || parse_pairs(text, apply_asperity, &place)) {
    return -1;
  }
  if (place.part) {
    const wrc_sector_t *sec = wrc_channel_sector(state.channel, place.sector);
    if (!sec) {
      return -1;
    }
    const int64_t base[4] = {sec->start_bit, sec->primary_bit, sec->alternate_bit, sec->cw_bit};
    place.ta.bit = base[place.part - 1] + place.at;
  }
  return wrc_channel_add_asperity(state.channel, &place.ta);
}

/* media bit of the onset of asperity n, or -1 */
long long sp_asperity_bit(int index) {
  const wrc_asperity_t *ta = state.channel ? wrc_channel_asperity(state.channel, index) : NULL;
  return ta ? (long long)ta->bit : -1;
}

/*
 * A case file holds lines of "channel", "sector", "sectors" (random ones),
 * "asperity", "write", "poll", "hold", "moves", "race", "expect" and "run",
 * each followed by key=value pairs. Channel lines come first; the channel
 * opens at the first sector or asperity line. Returns the run length in
 * cycles, or -1.
 */
int sp_case_load(const char *path) {
  FILE *file = fopen(path, "r");
  if (!file) {
    snprintf(state.error, sizeof(state.error), "cannot open %s", path);
    return -1;
  }
  char line[CASE_LINE];
  int number = 0;
  int status = 0;
  state.run_cycles = 0;
  while (status == 0 && fgets(line, sizeof(line), file)) {
    number++;
    char *hash = strchr(line, '#');
    if (hash) {
      *hash = '\0';
    }
    char *rest = line + strspn(line, " \t");
    size_t word = strcspn(rest, " \t\r\n");
    if (word == 0) {
      continue;
    }
    char keyword[16];
    snprintf(keyword, sizeof(keyword), "%.*s", (int)(word < 15 ? word : 15), rest);
    rest += word;
    if (!strcmp(keyword, "channel")) {
      status = parse_pairs(rest, apply_channel, NULL);
    } else if (!strcmp(keyword, "sector") || !strcmp(keyword, "asperity")) {
      if (!state.channel) {
        status = sp_channel_open();
      }
      if (status == 0) {
        status = keyword[0] == 's' ? (sp_sector_add(rest) < 0) : (sp_asperity_add(rest) < 0);
      }
    } else if (!strcmp(keyword, "sectors")) {
      random_sectors_t r = {1, 1, 512, 4096, 15, 0, 0, 0, 64, 256};
      if (!state.channel) {
        status = sp_channel_open();
      }
      if (status == 0) {
        status = parse_pairs(rest, apply_random, &r);
      }
      if (status == 0) {
        status = add_random_sectors(&r);
      }
    } else if (!strcmp(keyword, "replay")) {
      /* decoder model lines, read by the replay testbench */
    } else if (!strcmp(keyword, "run")) {
      status = parse_pairs(rest, apply_run, &state.run_cycles);
    } else if (!strcmp(keyword, "expect")) {
      status = parse_pairs(rest, apply_expect, NULL);
    } else if (!strcmp(keyword, "gap")) {
      if (state.gap_count == GAP_MAX) {
        status = -1;
      } else {
        gap_t *gap = &state.gap[state.gap_count++];
        memset(gap, 0, sizeof(*gap));
        gap->after_fall = -1;
        status = parse_pairs(rest, apply_gap, gap);
      }
    } else if (!strcmp(keyword, "hold")) {
      if (state.hold_count == HOLD_MAX || state.script_count == SCRIPT_MAX) {
        status = -1;
      } else {
        hold_t *hold = &state.hold[state.hold_count++];
        memset(hold, 0, sizeof(*hold));
        status = parse_pairs(rest, apply_hold, hold);
        /* the held register is polled like any other */
        script_t *entry = &state.script[state.script_count++];
        memset(entry, 0, sizeof(*entry));
        entry->kind = SCRIPT_POLL;
        entry->addr = hold->addr;
      }
    } else if (!strcmp(keyword, "moves")) {
      if (state.moves_count == MOVES_MAX || state.script_count == SCRIPT_MAX) {
        status = -1;
      } else {
        moves_t *moves = &state.moves[state.moves_count++];
        memset(moves, 0, sizeof(*moves));
        status = parse_pairs(rest, apply_moves, moves);
        script_t *entry = &state.script[state.script_count++];
        memset(entry, 0, sizeof(*entry));
        entry->kind = SCRIPT_POLL;
        entry->addr = moves->addr;
      }
    } else if (!strcmp(keyword, "write") || !strcmp(keyword, "poll") || !strcmp(keyword, "race")) {
      if (state.script_count == SCRIPT_MAX) {
        status = -1;
      } else {
        script_t *entry = &state.script[state.script_count++];
        memset(entry, 0, sizeof(*entry));
        entry->kind = keyword[0] == 'w' ? SCRIPT_WRITE : keyword[0] == 'p' ? SCRIPT_POLL : SCRIPT_RACE;
        status = parse_pairs(rest, apply_script, entry);
      }
    } else {
      status = -1;
    }
    if (status) {
      snprintf(state.error, sizeof(state.error), "%s line %d not understood", path, number);
    }
  }
  fclose(file);
  if (status == 0 && !state.channel) {
    status = sp_channel_open();
  }
  if (status == 0 && resolve_gaps()) {
    snprintf(state.error, sizeof(state.error), "%s: a gap line names no sector or no words", path);
    status = -1;
  }
  return status ? -1 : (int)state.run_cycles;
}

const char *sp_case_error(void) { return state.error; }

/*
 * Called at the edge that ends a cycle, with the afe codes seen in that
 * cycle. Returns the packed adc word of the next cycle.
 */
int sp_adc_cycle(int vga_code, int offset_code, int *valid, int *gate, int *tag, int *zone) {
  if (!state.channel) {
    return -1;
  }
  if (wrc_channel_cycle(state.channel) > 0) {
    wrc_afe_drive(&state.afe, state.last.cycle, vga_code, offset_code);
  }
  wrc_channel_step(state.channel, &state.last);
  wrc_afe_convert(&state.afe, state.last.cycle, state.last.analog, state.codes);
  *valid = state.adc_gaps == 0 ||
           wrc_channel_mix(state.channel_cfg.seed ^ 0x6761707300000000ULL, state.gap_draws++) % 1000 >=
               (uint64_t)state.adc_gaps;
  for (int i = 0; i < state.gap_count; i++) {
    gap_t *gap = &state.gap[i];
    if (!gap->placed) {
      const wrc_sector_t *sec = wrc_channel_sector(state.channel, gap->sector);
      if (sec->gate_fall_cycle >= 0) {
        gap->first = sec->gate_fall_cycle + gap->after_fall;
        gap->placed = 1;
      }
    }
    if (gap->placed && state.last.cycle >= gap->first && state.last.cycle < gap->first + gap->words) {
      *valid = 0;
    }
  }
  *gate = state.last.gate;
  *tag = state.last.tag;
  *zone = state.last.zone;
  return (int)wrc_afe_pack(state.codes);
}

int sp_sector_count(void) { return state.channel ? wrc_channel_sector_count(state.channel) : 0; }

int sp_sector_field(int index, const char *field) {
  const wrc_sector_t *sec = state.channel ? wrc_channel_sector(state.channel, index) : NULL;
  if (!sec) {
    return -1;
  }
  if (!strcmp(field, "tag")) return sec->tag;
  if (!strcmp(field, "zone")) return sec->zone;
  if (!strcmp(field, "cw_len")) return sec->cw_len;
  if (!strcmp(field, "dropped")) return sec->dropped;
  if (!strcmp(field, "drop_bit")) return sec->drop_bit;
  if (!strcmp(field, "rise_cycle")) return (int)sec->gate_rise_cycle;
  if (!strcmp(field, "fall_cycle")) return (int)sec->gate_fall_cycle;
  if (!strcmp(field, "vga_below")) {
    return index < GATE_MAX && state.first_read[index].vga_given ? state.first_read[index].vga_below : -1;
  }
  if (!strcmp(field, "measure")) return index < GATE_MAX && state.first_read[index].measured;
  return -1;
}

double sp_channel_offset(void) { return state.channel_cfg.offset; }

/* time of the first sample at or after preamble bit 0, less the time of that bit */
double sp_sector_phase(int index) {
  const wrc_sector_t *sec = state.channel ? wrc_channel_sector(state.channel, index) : NULL;
  if (!sec) {
    return -1.0;
  }
  double step = 1.0 + state.channel_cfg.offset;
  double n = ceil(((double)sec->start_bit - state.channel_cfg.phase) / step);
  return state.channel_cfg.phase + n * step - (double)sec->start_bit;
}

/* the phase that a sector line asks for, or -1 */
double sp_sector_phase_wanted(int index) {
  return index >= 0 && index < GATE_MAX && state.first_read[index].phase_given ? state.first_read[index].phase : -1.0;
}


wrc_channel_t *sp_channel_handle(void) { return state.channel; }

/* the channel samples and cycle behind the last adc word */
const wrc_channel_cycle_t *sp_channel_last(void) { return state.channel ? &state.last : NULL; }
double sp_channel_lsb_per_unit(void) { return state.afe_cfg.lsb_per_unit; }

/*
 * Testbench cycle of the access phase of a race entry: the front end's
 * sos_pulse comes one cycle after the cycle whose adc word first sees the
 * gate, and that word is channel cycle n in testbench cycle n + 1. This
 * holds while the frequency offset stays constant.
 */
static int64_t sos_pulse_cycle(int sector) {
  const wrc_sector_t *sec = state.channel ? wrc_channel_sector(state.channel, sector) : NULL;
  if (!sec) {
    return -1;
  }
  double step = 4.0 * (1.0 + state.channel_cfg.offset);
  int64_t n = (int64_t)((sec->gate_rise_time - state.channel_cfg.phase) / step);
  while (state.channel_cfg.phase + (double)n * step < sec->gate_rise_time) {
    n++;
  }
  while (n > 0 && state.channel_cfg.phase + (double)(n - 1) * step >= sec->gate_rise_time) {
    n--;
  }
  return n + 2;
}

int sp_script_count(void) { return state.script_count; }

/* kind 0 write, 1 poll, 2 race; cycle is the access phase of a race, else -1 */
int sp_script_entry(int index, int *kind, int *addr, int *data, int *cycle) {
  if (index < 0 || index >= state.script_count) {
    return -1;
  }
  const script_t *entry = &state.script[index];
  *kind = entry->kind;
  *addr = entry->addr;
  *data = (int)entry->data;
  *cycle = entry->kind == SCRIPT_RACE ? (int)(sos_pulse_cycle(entry->sector) + entry->at) : -1;
  return 0;
}

/*
 * Every completed register read, with the testbench cycle of its access
 * phase. A held register must read one value from 600 cycles after the
 * gate rise of its sector until 600 cycles after the next sector's rise,
 * which spans the sector's own write-back and nothing of its neighbours.
 */
void sp_hold_read(int64_t cycle, int addr, uint32_t value) {
  for (int i = 0; i < state.moves_count; i++) {
    moves_t *moves = &state.moves[i];
    if (moves->addr != addr) {
      continue;
    }
    moves->reads++;
    int seen = 0;
    for (int k = 0; k < moves->distinct; k++) {
      seen |= moves->value[k] == value;
    }
    if (!seen && moves->distinct < MOVES_VALUES) {
      moves->value[moves->distinct++] = value;
    }
  }
  for (int i = 0; i < state.hold_count; i++) {
    hold_t *hold = &state.hold[i];
    const wrc_sector_t *sec = wrc_channel_sector(state.channel, hold->sector);
    const wrc_sector_t *next = wrc_channel_sector(state.channel, hold->sector + 1);
    if (hold->addr != addr || !sec || !next || sec->gate_rise_cycle < 0 || next->gate_rise_cycle < 0) {
      continue;
    }
    if (cycle < sec->gate_rise_cycle + 600 || cycle > next->gate_rise_cycle + 600) {
      continue;
    }
    if (hold->reads == 0) {
      hold->first_value = value;
    } else if (value != hold->first_value && !hold->changed) {
      hold->changed = 1;
      hold->changed_cycle = cycle;
      hold->changed_value = value;
    }
    hold->reads++;
  }
}

int sp_hold_report(void) {
  int bad = 0;
  for (int i = 0; i < state.moves_count; i++) {
    const moves_t *moves = &state.moves[i];
    printf("%s 0x%03x: %d distinct values in %d reads, at least %d wanted\n",
           moves->distinct < moves->wanted ? "MOVES" : "moves", moves->addr, moves->distinct, moves->reads,
           moves->wanted);
    bad += moves->distinct < moves->wanted;
  }
  for (int i = 0; i < state.hold_count; i++) {
    const hold_t *hold = &state.hold[i];
    if (hold->reads < 2) {
      printf("HOLD 0x%03x over sector %d: %d reads in the window, at least 2 needed\n", hold->addr, hold->sector,
             hold->reads);
      bad++;
    } else if (hold->changed) {
      printf("HOLD 0x%03x over sector %d: read 0x%08x, then 0x%08x in cycle %lld\n", hold->addr, hold->sector,
             hold->first_value, hold->changed_value, (long long)hold->changed_cycle);
      bad++;
    } else {
      printf("hold 0x%03x over sector %d: %d reads, all 0x%08x\n", hold->addr, hold->sector, hold->reads,
             hold->first_value);
    }
  }
  return bad;
}

/*
 * read_gate and sector_tag as the design saw them in one cycle. The n-th
 * rise belongs to case sector n, and the low run after its fall ends at the
 * next rise.
 */
void sp_gate_port(int read_gate, int tag) {
  int rise = read_gate && !state.gate_before;
  int fall = !read_gate && state.gate_before;
  int last = state.gate_rises - 1;
  if (rise) {
    if (last >= 0 && last < GATE_MAX) {
      state.gate[last].seen_low = state.gate_run;
    }
    if (state.gate_rises < GATE_MAX) {
      state.gate[state.gate_rises].seen_tag = tag;
      state.gate[state.gate_rises].seen_rise = state.gate_cycle;
    }
    state.gate_rises++;
    state.gate_run = 0;
  } else if (fall) {
    if (last >= 0 && last < GATE_MAX) {
      state.gate[last].seen_high = state.gate_run;
    }
    state.gate_run = 0;
  }
  state.gate_run++;
  state.gate_before = read_gate;
  state.gate_cycle++;
}

/* the design's fe_ words outside reset: the n-th EOS word closes case sector n */
void sp_fe_marks(int rst_n, int fe_valid, int fe_sb) {
  if (!rst_n || !fe_valid) {
    return;
  }
  if (wrc_sb_flag((uint32_t)fe_sb, WRC_SB_SOS) && state.fe_ends > 0 && state.fe_between >= 0) {
    if (state.fe_ends - 1 < GATE_MAX) {
      state.gate[state.fe_ends - 1].seen_between = state.fe_between;
    }
    state.fe_between = -1;
  } else if (wrc_sb_flag((uint32_t)fe_sb, WRC_SB_EOS)) {
    state.fe_ends++;
    state.fe_between = 0;
  } else if (state.fe_ends > 0 && state.fe_between >= 0) {
    state.fe_between++;
  }
}

static int gate_matches(int want, int seen) { return want < 0 || want == seen; }

/* every sector with a wanted gate: its rise seen with its tag, and both runs as wanted */
int sp_gate_report(void) {
  int bad = 0;
  for (int i = 0; state.gate_wanted && i < GATE_MAX && state.channel; i++) {
    const gate_t *gate = &state.gate[i];
    const wrc_sector_t *sec = wrc_channel_sector(state.channel, i);
    if (!sec || !gate->wanted) {
      continue;
    }
    int risen = i < state.gate_rises;
    int high = risen && gate->seen_high > 0 ? gate->seen_high : -1;
    int low = i + 1 < state.gate_rises ? gate->seen_low : -1;
    int between = i + 1 < state.fe_ends || (i + 1 == state.fe_ends && state.fe_between < 0) ? gate->seen_between : -1;
    int good = risen && gate->seen_tag == sec->tag && gate_matches(gate->want_high, high) &&
               gate_matches(gate->want_low, low) && gate_matches(gate->want_between, between);
    printf("%s: sector %d tag %d: read_gate high from cycle %lld for %d cycles, then low for %d, the case wants "
           "%d and %d (-1 for none)",
           good ? "gate" : "GATE", i, risen ? gate->seen_tag : -1, risen ? (long long)gate->seen_rise : -1LL, high,
           low, gate->want_high, gate->want_low);
    if (gate->want_between >= 0) {
      printf("; %d fe_ words between its EOS word and the next SOS word, the case wants %d", between,
             gate->want_between);
    }
    printf("\n");
    bad += !good;
  }
  return bad;
}
