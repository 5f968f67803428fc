#include <stdlib.h>
#include <string.h>

#include "wrc_model.h"

#define GLOBAL_WORDS 64
#define SEQS 8

enum { UNIT_FE, UNIT_TR, UNIT_EQ, UNIT_NS, UNITS };

typedef struct {
  int addr;
  int access;
  uint32_t reset;
  uint32_t mask;
} reg_entry_t;

/* global and status registers as the interface specification lists them */
static const reg_entry_t global_table[] = {
    {0x000, WRC_ACCESS_RO, 0x57524303u, 0xffffffffu},  /* ID */
    {0x004, WRC_ACCESS_RW, 0x00000000u, 0xffffffffu},  /* SCRATCH */
    {0x008, WRC_ACCESS_RW, 0x00000000u, 0x0000000fu},  /* CTRL */
    {0x00c, WRC_ACCESS_W1S, 0x00000000u, 0x0000000fu}, /* ZONE_UPDATE */
    {0x010, WRC_ACCESS_RO, 0x00000000u, 0xffffffffu},  /* ZONE_GEN */
    {0x020, WRC_ACCESS_RW, 0x00000014u, 0x000003ffu},  /* FE_CTRL */
    {0x024, WRC_ACCESS_RW, 0x00000040u, 0x000000ffu},  /* AL_SKIP */
    {0x030, WRC_ACCESS_RW, 0x00000051u, 0x00000053u},  /* TR_CTRL */
    {0x034, WRC_ACCESS_RW, 0x0000045eu, 0x00071fffu},  /* TR_ACQ */
    {0x038, WRC_ACCESS_RW, 0x00000200u, 0x00000fffu},  /* TR_TRK_GEAR */
    {0x040, WRC_ACCESS_RW, 0xa3c59e0fu, 0xffffffffu},  /* FR_PRIMARY_MARK */
    {0x044, WRC_ACCESS_RW, 0x4d2bf1c6u, 0xffffffffu},  /* FR_ALTERNATE_MARK */
    {0x048, WRC_ACCESS_RW, 0x00000303u, 0x00003f3fu},  /* FR_THRESHOLD */
    {0x04c, WRC_ACCESS_RW, 0x000000a0u, 0x00000fffu},  /* FR_SEARCH_WINDOW */
    {0x050, WRC_ACCESS_RW, 0x00009000u, 0x0000ffffu},  /* FR_CODEWORD_LENGTH */
    {0x060, WRC_ACCESS_RW, 0x00000c4au, 0x0000ffffu},  /* TR_FREQ_CLAMP */
    {0x070, WRC_ACCESS_RW, 0x00000000u, 0x00000007u},  /* EQ_CTRL */
    {0x080, WRC_ACCESS_RW, 0x04080000u, 0x0f0f0001u},  /* NS_CTRL */
    {0x084, WRC_ACCESS_RW, 0x00401c00u, 0x03ff1ff1u},  /* TA_CTRL */
    {0x100, WRC_ACCESS_W1C, 0x00000000u, WRC_IRQ_BITS}, /* IRQ_RAW */
    {0x104, WRC_ACCESS_RW, 0x00000000u, WRC_IRQ_BITS},  /* IRQ_MASK */
    {0x108, WRC_ACCESS_RO, 0x00000000u, WRC_IRQ_BITS},  /* IRQ_STATUS */
    {0x10c, WRC_ACCESS_RO, 0x00000000u, 0x00000137u},  /* LAST_RESULT */
    {0x110, WRC_ACCESS_RO, 0x00000000u, 0x0000ffffu},  /* DROP_TAGS */
    {0x114, WRC_ACCESS_WO, 0x00000000u, 0x0000003fu},  /* COUNT_CLEAR */
    {0x120, WRC_ACCESS_RO, 0x00000000u, 0xffffffffu},  /* SECTOR_COUNT */
    {0x124, WRC_ACCESS_RO, 0x00000000u, 0xffffffffu},  /* SYNC_MISS_COUNT */
    {0x128, WRC_ACCESS_RO, 0x00000000u, 0xffffffffu},  /* ABORT_COUNT */
    {0x12c, WRC_ACCESS_RO, 0x00000000u, 0xffffffffu},  /* LLR_OVERFLOW_COUNT */
    {0x130, WRC_ACCESS_RO, 0x00000000u, 0xffffffffu},  /* AL_OVERFLOW_COUNT */
    {0x140, WRC_ACCESS_RO, 0x00000000u, 0x003f3f3fu},  /* RP_SLOTS */
    {0x144, WRC_ACCESS_RO, 0x00000000u, 0x00ffffffu},  /* RP_SLOT_TAGS */
    {0x148, WRC_ACCESS_RO, 0x00000000u, 0x00ffffffu},  /* RP_EXT_TAGS */
    {0x14c, WRC_ACCESS_WO, 0x00000000u, 0x0000000fu},  /* RP_COUNT_CLEAR */
    {0x150, WRC_ACCESS_RO, 0x00000000u, 0xffffffffu},  /* RP_REPLAY_COUNT */
    {0x154, WRC_ACCESS_RO, 0x00000000u, 0xffffffffu},  /* RP_EXT_DROP_COUNT */
    {0x158, WRC_ACCESS_RO, 0x00000000u, 0xffffffffu},  /* RP_EXT_LENGTH_COUNT */
    {0x15c, WRC_ACCESS_RO, 0x00000000u, 0xffffffffu},  /* RP_NOT_REPLAYABLE_COUNT */
    {0x160, WRC_ACCESS_RO, 0x00000000u, 0x0337ffffu},  /* NS_SNR */
    {0x164, WRC_ACCESS_RO, 0x00000000u, 0x0001ffffu},  /* NS_BITS */
    {0x168, WRC_ACCESS_RO, 0x00000000u, 0xffffffffu},  /* TA_COUNT */
    {0x16c, WRC_ACCESS_W1C, 0x00000000u, 0x0000000fu}, /* NS_WITHHELD */
    {0x170, WRC_ACCESS_RO, 0x00000000u, 0xffffffffu},  /* NS_WITHHELD_COUNT0 to 3 follow */
    {0x174, WRC_ACCESS_RO, 0x00000000u, 0xffffffffu},
    {0x178, WRC_ACCESS_RO, 0x00000000u, 0xffffffffu},
    {0x17c, WRC_ACCESS_RO, 0x00000000u, 0xffffffffu},
    {0x180, WRC_ACCESS_RO, 0x00000000u, 0x00ffffffu},  /* NS_MSE0 to NS_MSE7 follow */
    {0x184, WRC_ACCESS_RO, 0x00000000u, 0x00ffffffu},
    {0x188, WRC_ACCESS_RO, 0x00000000u, 0x00ffffffu},
    {0x18c, WRC_ACCESS_RO, 0x00000000u, 0x00ffffffu},
    {0x190, WRC_ACCESS_RO, 0x00000000u, 0x00ffffffu},
    {0x194, WRC_ACCESS_RO, 0x00000000u, 0x00ffffffu},
    {0x198, WRC_ACCESS_RO, 0x00000000u, 0x00ffffffu},
    {0x19c, WRC_ACCESS_RO, 0x00000000u, 0x00ffffffu},
    {0x1c0, WRC_ACCESS_RO, 0x00000000u, 0x8000ffffu},  /* TR_LAST_FIT */
    {0x1c4, WRC_ACCESS_RO, 0x00000000u, 0xffffffffu},  /* NS_RECORDS */
};

/* zone bank layout, offsets from a bank base */
static const reg_entry_t bank_table[] = {
    {0x00, WRC_ACCESS_RW, 0x00000040u, 0x0000007fu}, /* VGA_INIT */
    {0x04, WRC_ACCESS_RW, 0x00000000u, 0x0000007fu}, /* OFFSET_INIT */
    {0x08, WRC_ACCESS_RW, 0x00000000u, 0x0000ffffu}, /* DC_FINE */
    {0x0c, WRC_ACCESS_RW, 0x00000000u, 0x000000ffu}, /* ASYM */
    {0x10, WRC_ACCESS_RW, 0x00004000u, 0x0000ffffu}, /* AGC_REF */
    {0x14, WRC_ACCESS_RW, 0x0a0e0906u, 0x1f1f1f1fu}, /* LOOP_SHIFT */
    {0x20, WRC_ACCESS_RW, 0x00000000u, 0x0001ffffu}, /* FREQ_INIT */
    {0x24, WRC_ACCESS_RW, 0x00000706u, 0x1f1f1f1fu}, /* ACQ_SHIFT */
    {0x28, WRC_ACCESS_RW, 0x014d01edu, 0x01ff01ffu}, /* TRK_KP */
    {0x2c, WRC_ACCESS_RW, 0x01540152u, 0x01ff01ffu}, /* TRK_KI */
    {0x30, WRC_ACCESS_RW, 0x00000000u, 0x0000ffffu}, /* FREQ_PROG */
    {0x40, WRC_ACCESS_RW, 0x00000000u, 0x00000fffu}, /* TAP0 to TAP15 follow */
    {0x44, WRC_ACCESS_RW, 0x00000000u, 0x00000fffu},
    {0x48, WRC_ACCESS_RW, 0x00000000u, 0x00000fffu},
    {0x4c, WRC_ACCESS_RW, 0x00000000u, 0x00000fffu},
    {0x50, WRC_ACCESS_RW, 0x00000000u, 0x00000fffu},
    {0x54, WRC_ACCESS_RW, 0x00000000u, 0x00000fffu},
    {0x58, WRC_ACCESS_RW, 0x00000000u, 0x00000fffu},
    {0x5c, WRC_ACCESS_RW, 0x00000000u, 0x00000fffu},
    {0x60, WRC_ACCESS_RW, 0x00000400u, 0x00000fffu},
    {0x64, WRC_ACCESS_RW, 0x00000000u, 0x00000fffu},
    {0x68, WRC_ACCESS_RW, 0x00000000u, 0x00000fffu},
    {0x6c, WRC_ACCESS_RW, 0x00000000u, 0x00000fffu},
    {0x70, WRC_ACCESS_RW, 0x00000000u, 0x00000fffu},
    {0x74, WRC_ACCESS_RW, 0x00000000u, 0x00000fffu},
    {0x78, WRC_ACCESS_RW, 0x00000000u, 0x00000fffu},
    {0x7c, WRC_ACCESS_RW, 0x00000000u, 0x00000fffu},
    {0x80, WRC_ACCESS_RW, 0x00000040u, 0x0000ffffu}, /* TARGET */
    {0x84, WRC_ACCESS_RW, 0x00000d0eu, 0x00001f1fu}, /* EQ_STEP */
    {0xa0, WRC_ACCESS_RW, 0x00000000u, 0x03ff03ffu}, /* NP_PRED0 to NP_PRED7 follow */
    {0xa4, WRC_ACCESS_RW, 0x00000000u, 0x03ff03ffu},
    {0xa8, WRC_ACCESS_RW, 0x00000000u, 0x03ff03ffu},
    {0xac, WRC_ACCESS_RW, 0x00000000u, 0x03ff03ffu},
    {0xb0, WRC_ACCESS_RW, 0x00000000u, 0x03ff03ffu},
    {0xb4, WRC_ACCESS_RW, 0x00000000u, 0x03ff03ffu},
    {0xb8, WRC_ACCESS_RW, 0x00000000u, 0x03ff03ffu},
    {0xbc, WRC_ACCESS_RW, 0x00000000u, 0x03ff03ffu},
    {0xc0, WRC_ACCESS_RW, 0x38383838u, 0x7f7f7f7fu}, /* NP_VAR0, NP_VAR1 */
    {0xc4, WRC_ACCESS_RW, 0x38383838u, 0x7f7f7f7fu},
    {0xc8, WRC_ACCESS_RW, 0x000b0402u, 0x00ff0707u}, /* NS_GEAR */
};

#define GLOBAL_COUNT ((int)(sizeof(global_table) / sizeof(global_table[0])))
#define BANK_COUNT ((int)(sizeof(bank_table) / sizeof(bank_table[0])))

/* irq sources and counters fed by units outside the sample path */
#define UNKNOWN_SOURCES ((1u << WRC_IRQ_LLR_OVERFLOW) | (1u << WRC_IRQ_LLR_DROP) | \
                         (1u << WRC_IRQ_POOL_EXHAUSTED) | (1u << WRC_IRQ_EXT_DROP) | (1u << WRC_IRQ_EXT_LENGTH) | \
                         (1u << WRC_IRQ_REPLAY_DONE) | (1u << WRC_IRQ_SLOT_LOST) | (1u << WRC_IRQ_NOT_REPLAYABLE))

typedef struct {
  int zone;
  int generation;
  int started;
  int ns_blocked;           /* started without a result, so no noise record of the seq lands */
  int has_result;
  int code;
} sector_entry_t;

typedef struct {
  int waiting;
  int seq;
  wrc_regs_in_t record;
} holder_t;

struct wrc_regs_model {
  uint32_t global[GLOBAL_WORDS];
  uint32_t staging[WRC_ZONES][WRC_REG_BANK_WORDS];
  uint32_t live[WRC_ZONES][WRC_REG_BANK_WORDS];
  int pending;
  int generation[WRC_ZONES];
  uint32_t irq_raw;
  uint32_t irq_mask;
  uint32_t last_result;
  uint32_t last_fit;
  uint32_t counter[5];
  sector_entry_t sectors[SEQS];
  holder_t holder[UNITS];
  wrc_apb_t setup;
  uint32_t ns_snr;
  uint32_t ns_bits;
  uint32_t ns_mse[WRC_NS_PATTERNS];
  uint32_t ta_count;
  uint32_t ns_withheld;
  uint32_t ns_withheld_count[WRC_ZONES];
  int ns_written[WRC_ZONES];
  int ns_records[WRC_ZONES];
  int ns_epoch[WRC_ZONES];
};

static const reg_entry_t *find_entry(int addr, int *bank_zone, int *live) {
  *bank_zone = -1;
  *live = 0;
  if (addr >= WRC_REG_STAGING && addr < WRC_REG_LIVE + WRC_ZONES * 0x100) {
    int base = addr >= WRC_REG_LIVE ? WRC_REG_LIVE : WRC_REG_STAGING;
    int zone = (addr - base) >> 8;
    if (zone >= WRC_ZONES) {
      return NULL;
    }
    for (int i = 0; i < BANK_COUNT; i++) {
      if (bank_table[i].addr == (addr & 0xff)) {
        *bank_zone = zone;
        *live = base == WRC_REG_LIVE;
        return &bank_table[i];
      }
    }
    return NULL;
  }
  for (int i = 0; i < GLOBAL_COUNT; i++) {
    if (global_table[i].addr == addr) {
      return &global_table[i];
    }
  }
  return NULL;
}

int wrc_regs_list(int index, int *addr, int *access, uint32_t *reset, uint32_t *mask) {
  const reg_entry_t *e;
  if (index < GLOBAL_COUNT) {
    e = &global_table[index];
    *addr = e->addr;
  } else {
    int bank = (index - GLOBAL_COUNT) / BANK_COUNT;
    int field = (index - GLOBAL_COUNT) % BANK_COUNT;
    if (bank >= 2 * WRC_ZONES) {
      return 0;
    }
    e = &bank_table[field];
    *addr = (bank < WRC_ZONES ? WRC_REG_STAGING + 0x100 * bank : WRC_REG_LIVE + 0x100 * (bank - WRC_ZONES)) + e->addr;
  }
  *access = e->access;
  if (*addr >= WRC_REG_LIVE) {
    *access = WRC_ACCESS_RO;
  }
  *reset = e->reset;
  *mask = e->mask;
  return 1;
}

wrc_regs_model_t *wrc_regs_new(void) {
  wrc_regs_model_t *m = malloc(sizeof(*m));
  if (m) {
    wrc_regs_reset(m);
  }
  return m;
}

void wrc_regs_free(wrc_regs_model_t *m) { free(m); }

void wrc_regs_reset(wrc_regs_model_t *m) {
  memset(m, 0, sizeof(*m));
  for (int i = 0; i < GLOBAL_COUNT; i++) {
    if (global_table[i].addr < 0x100) {
      m->global[global_table[i].addr >> 2] = global_table[i].reset;
    }
  }
  for (int z = 0; z < WRC_ZONES; z++) {
    for (int i = 0; i < BANK_COUNT; i++) {
      m->staging[z][bank_table[i].addr >> 2] = bank_table[i].reset;
      m->live[z][bank_table[i].addr >> 2] = bank_table[i].reset;
    }
  }
}

static uint32_t read_value(const wrc_regs_model_t *m, int addr, uint32_t *unknown) {
  int zone;
  int live;
  *unknown = 0;
  const reg_entry_t *e = find_entry(addr, &zone, &live);
  if (!e) {
    return 0;
  }
  if (zone >= 0) {
    return (live ? m->live : m->staging)[zone][(addr & 0xff) >> 2] & e->mask;
  }
  switch (addr) {
    case 0x00c:
      return (uint32_t)m->pending;
    case 0x010:
      return (uint32_t)(m->generation[0] & 0xff) | (uint32_t)(m->generation[1] & 0xff) << 8 |
             (uint32_t)(m->generation[2] & 0xff) << 16 | (uint32_t)(m->generation[3] & 0xff) << 24;
    case 0x100:
      *unknown = UNKNOWN_SOURCES;
      return m->irq_raw;
    case 0x104:
      return m->irq_mask;
    case 0x108:
      *unknown = UNKNOWN_SOURCES;
      return m->irq_raw & m->irq_mask;
    case 0x10c:
      return m->last_result;
    case 0x1c0:
      return m->last_fit;
    case 0x110:
      *unknown = 0xffff;
      return 0;
    case 0x114:
      return 0;
    case 0x120:
    case 0x124:
    case 0x128:
    case 0x130:
      return m->counter[(addr - 0x120) >> 2];
    case 0x12c:
      *unknown = 0xffffffffu;
      return 0;
    case 0x160:
      return m->ns_snr;
    case 0x16c:
      return m->ns_withheld;
    case 0x1c4:
      return (uint32_t)m->ns_records[0] | (uint32_t)m->ns_records[1] << 8 | (uint32_t)m->ns_records[2] << 16 |
             (uint32_t)m->ns_records[3] << 24;
    case 0x164:
      return m->ns_bits;
    case 0x168:
      return m->ta_count;
    case 0x14c:
      return 0;
    case 0x140:
    case 0x144:
    case 0x148:
    case 0x150:
    case 0x154:
    case 0x158:
    case 0x15c:
      /* the replay model checks these against its slot table */
      *unknown = e->mask;
      return 0;
    default:
      if (addr >= 0x170 && addr < 0x180) {
        return m->ns_withheld_count[(addr - 0x170) >> 2];
      }
      if (addr >= 0x180 && addr < 0x1a0) {
        return m->ns_mse[(addr - 0x180) >> 2];
      }
      return m->global[addr >> 2] & e->mask;
  }
}

uint32_t wrc_regs_peek(const wrc_regs_model_t *m, int addr) {
  uint32_t unknown;
  return read_value(m, addr, &unknown);
}

static uint32_t byte_mask(int strb) {
  uint32_t mask = 0;
  for (int i = 0; i < 4; i++) {
    if ((strb >> i) & 1) {
      mask |= 0xffu << (8 * i);
    }
  }
  return mask;
}

void wrc_regs_settings(const wrc_regs_model_t *m, wrc_settings_t *s) {
  memset(s, 0, sizeof(*s));
  const uint32_t *g = m->global;
  uint32_t fe_ctrl = g[0x020 >> 2];
  s->fe.pre_words = (int)(fe_ctrl & 0xff);
  s->fe.dc_freeze = (int)((fe_ctrl >> 8) & 1);
  s->fe.agc_freeze = (int)((fe_ctrl >> 9) & 1);
  uint32_t ta_ctrl = g[0x084 >> 2];
  s->fe.ta_en = (int)(ta_ctrl & 1);
  s->fe.ta_threshold = (int)((ta_ctrl >> 4) & 0x1ff);
  s->fe.ta_hangover = (int)((ta_ctrl >> 16) & 0x3ff);
  uint32_t ns_ctrl = g[0x080 >> 2];
  s->ns.freeze = (int)(ns_ctrl & 1);
  s->ns.var_shift = (int)((ns_ctrl >> 16) & 15);
  s->ns.snr_margin = (int)((ns_ctrl >> 24) & 15);
  s->al_skip = (int)(g[0x024 >> 2] & 0xff);
  uint32_t tr_ctrl = g[0x030 >> 2];
  uint32_t tr_acq = g[0x034 >> 2];
  s->tr.zps_skip = (int)(tr_ctrl & 3);
  s->tr.fit_en = (int)((tr_ctrl >> 4) & 1);
  s->tr.freq_clamp = (int)(g[0x060 >> 2] & 0xffff);
  s->tr.trk_en = (int)((tr_ctrl >> 6) & 1);
  s->tr.acq_bits = (int)(tr_acq & 0xff);
  s->tr.acq_gear = (int)((tr_acq >> 8) & 0x1f);
  s->tr.acq_comp = (int)((tr_acq >> 16) & 7);
  s->tr.trk_gear = (int)(g[0x038 >> 2] & 0xfff);
  s->fr.primary_mark = g[0x040 >> 2];
  s->fr.alternate_mark = g[0x044 >> 2];
  s->fr.primary_threshold = (int)(g[0x048 >> 2] & 0x3f);
  s->fr.alternate_threshold = (int)((g[0x048 >> 2] >> 8) & 0x3f);
  s->fr.search_window = (int)(g[0x04c >> 2] & 0xfff);
  s->fr.codeword_length = (int)(g[0x050 >> 2] & 0xffff);
  s->eq.adapt_taps = (int)(g[0x070 >> 2] & 1);
  s->eq.adapt_target = (int)((g[0x070 >> 2] >> 1) & 1);
  s->eq.freeze = (int)((g[0x070 >> 2] >> 2) & 1);

  for (int z = 0; z < WRC_ZONES; z++) {
    const uint32_t *b = m->live[z];
    wrc_fe_zone_t *fe = &s->fe_zone[z];
    fe->vga_init = (int)(b[0x00 >> 2] & 0x7f);
    fe->offset_init = wrc_signed(b[0x04 >> 2], 7);
    fe->dc_fine = wrc_signed(b[0x08 >> 2], 16);
    fe->asym = wrc_signed(b[0x0c >> 2], 8);
    fe->agc_ref = (int)(b[0x10 >> 2] & 0xffff);
    fe->dc_pre_shift = (int)(b[0x14 >> 2] & 0x1f);
    fe->dc_dd_shift = (int)((b[0x14 >> 2] >> 8) & 0x1f);
    fe->agc_pre_shift = (int)((b[0x14 >> 2] >> 16) & 0x1f);
    fe->agc_dd_shift = (int)((b[0x14 >> 2] >> 24) & 0x1f);
    wrc_tr_zone_t *tr = &s->tr_zone[z];
    tr->freq_init = wrc_signed(b[0x20 >> 2], 16);
    tr->freq_learned = (int)((b[0x20 >> 2] >> 16) & 1);
    tr->freq_prog = wrc_signed(b[0x30 >> 2], 16);
    tr->g1 = wrc_signed(b[0x80 >> 2], 8);
    tr->g2 = wrc_signed(b[0x80 >> 2] >> 8, 8);
    tr->acq_kp1 = (int)(b[0x24 >> 2] & 0x1f);
    tr->acq_kp2 = (int)((b[0x24 >> 2] >> 8) & 0x1f);
    tr->acq_ki1 = (int)((b[0x24 >> 2] >> 16) & 0x1f);
    tr->acq_ki2 = (int)((b[0x24 >> 2] >> 24) & 0x1f);
    tr->trk_kp1 = (int)(b[0x28 >> 2] & 0x1ff);
    tr->trk_kp2 = (int)((b[0x28 >> 2] >> 16) & 0x1ff);
    tr->trk_ki1 = (int)(b[0x2c >> 2] & 0x1ff);
    tr->trk_ki2 = (int)((b[0x2c >> 2] >> 16) & 0x1ff);
    wrc_eq_set_t *eq = &s->eq_zone[z];
    for (int j = 0; j < WRC_EQ_TAPS; j++) {
      eq->taps[j] = wrc_signed(b[(0x40 >> 2) + j], 12);
    }
    eq->g1 = wrc_signed(b[0x80 >> 2], 8);
    eq->g2 = wrc_signed(b[0x80 >> 2] >> 8, 8);
    wrc_ns_coef_t *np = &s->np_zone[z];
    for (int c = 0; c < WRC_NS_PATTERNS; c++) {
      np->p1[c] = wrc_signed(b[(0xa0 >> 2) + c], 10);
      np->p2[c] = wrc_signed(b[(0xa0 >> 2) + c] >> 16, 10);
      np->var[c] = (int)((b[(0xc0 >> 2) + c / 4] >> (8 * (c % 4))) & 0x7f);
    }
    eq->tap_shift = (int)(b[0x84 >> 2] & 0x1f);
    eq->target_shift = (int)((b[0x84 >> 2] >> 8) & 0x1f);
    wrc_ns_gear_t *gear = &s->ns_gear[z];
    gear->fine_step = (int)(b[0xc8 >> 2] & 7);
    gear->coarse_step = (int)((b[0xc8 >> 2] >> 8) & 7);
    gear->coarse = m->ns_records[z] < (int)((b[0xc8 >> 2] >> 16) & 0xff);
    gear->epoch = m->ns_epoch[z];
  }
}

int wrc_regs_irq(const wrc_regs_model_t *m, int *known) {
  uint32_t status = m->irq_raw & m->irq_mask;
  *known = !(m->irq_mask & UNKNOWN_SOURCES) || (status & ~UNKNOWN_SOURCES);
  return status != 0;
}

static void apply_record(wrc_regs_model_t *m, int unit, const wrc_regs_in_t *r, int zone) {
  uint32_t *b = m->live[zone];
  if (unit == UNIT_FE) {
    b[0x00 >> 2] = (uint32_t)r->fe.vga & 0x7f;
    b[0x04 >> 2] = (uint32_t)r->fe.offset & 0x7f;
    b[0x08 >> 2] = (uint32_t)r->fe.dc_fine & 0xffff;
  } else if (unit == UNIT_TR) {
    b[0x20 >> 2] = ((uint32_t)r->tr.freq & 0xffff) | 1u << 16;
  } else if (unit == UNIT_NS) {
    for (int c = 0; c < WRC_NS_PATTERNS; c++) {
      b[(0xa0 >> 2) + c] = ((uint32_t)r->ns.coef.p1[c] & 0x3ff) | ((uint32_t)r->ns.coef.p2[c] & 0x3ff) << 16;
    }
    for (int k = 0; k < 2; k++) {
      uint32_t word = 0;
      for (int i = 0; i < 4; i++) {
        word |= ((uint32_t)r->ns.coef.var[4 * k + i] & 0x7f) << (8 * i);
      }
      b[(0xc0 >> 2) + k] = word;
    }
  } else {
    for (int j = 0; j < WRC_EQ_TAPS; j++) {
      b[(0x40 >> 2) + j] = (uint32_t)r->eq.set.taps[j] & 0xfff;
    }
    b[0x80 >> 2] = ((uint32_t)r->eq.set.g1 & 0xff) | ((uint32_t)r->eq.set.g2 & 0xff) << 8;
  }
}

void wrc_regs_step(wrc_regs_model_t *m, const wrc_apb_t *setup, wrc_apb_t *access, const wrc_regs_in_t *in) {
  uint32_t events = in->events & ~((1u << WRC_IRQ_SECTOR) | (1u << WRC_IRQ_SYNC_MISS) | (1u << WRC_IRQ_ABORT) |
                                   (1u << WRC_IRQ_ABORT_EARLY));

  /* answer the access phase with the value read in its setup cycle */
  if (access && access->valid) {
    int zone;
    int live;
    const reg_entry_t *e = (access->addr & 3) ? NULL : find_entry(access->addr, &zone, &live);
    int refused = !e || (access->write && (live || e->access == WRC_ACCESS_RO));
    access->error = refused;
    access->rdata = refused || access->write ? 0 : m->setup.rdata;
    access->unknown = refused || access->write ? 0 : m->setup.unknown;
    if (e && !access->write && e->access == WRC_ACCESS_WO) {
      access->rdata = 0;
    }
  }
  if (setup && setup->valid) {
    m->setup = *setup;
    m->setup.rdata = (setup->addr & 3) ? 0 : read_value(m, setup->addr, &m->setup.unknown);
  }

  /* copies at this sector start, from the banks and bits before this cycle's writes */
  int copy_zone = -1;
  if (in->sos_pulse && ((m->pending >> in->sos_zone) & 1)) {
    copy_zone = in->sos_zone;
  }

  /* records stored before this cycle whose result is known are decided now */
  for (int unit = 0; unit < UNITS; unit++) {
    holder_t *h = &m->holder[unit];
    if (!h->waiting) {
      continue;
    }
    sector_entry_t *sec = &m->sectors[h->seq];
    if (!sec->has_result) {
      continue;
    }
    int enabled = (m->global[WRC_REG_CTRL >> 2] >> unit) & 1;
    if (unit == UNIT_NS && sec->ns_blocked) {
      enabled = 0;
    }
    if (enabled && sec->code == WRC_RES_HIT && m->generation[sec->zone] == sec->generation &&
        copy_zone != sec->zone) {
      apply_record(m, unit, &h->record, sec->zone);
      if (unit == UNIT_NS && m->ns_records[sec->zone] < 255) {
        m->ns_records[sec->zone]++;
      }
    }
    h->waiting = 0;
  }

  if (copy_zone >= 0) {
    memcpy(m->live[copy_zone], m->staging[copy_zone], sizeof(m->live[copy_zone]));
    m->generation[copy_zone] = (m->generation[copy_zone] + 1) & 0xff;
    m->pending &= ~(1 << copy_zone);

    /* a copy after a write to the zone's noise registers restarts its gear and epoch */
    if (m->ns_written[copy_zone]) {
      m->ns_records[copy_zone] = 0;
      m->ns_epoch[copy_zone] = (m->ns_epoch[copy_zone] + 1) & 7;
    }
    m->ns_written[copy_zone] = 0;
  }
  if (in->sos_pulse) {
    sector_entry_t *sec = &m->sectors[in->sos_seq & 7];
    /* the row now holds the later sector, while a noise record can still be the earlier one's */
    sec->ns_blocked = sec->started && !sec->has_result;
    if (sec->ns_blocked) {
      events |= 1u << WRC_IRQ_SEQ_OVERRUN;
    }
    for (int unit = 0; unit < UNITS; unit++) {
      if (m->holder[unit].waiting && m->holder[unit].seq == (in->sos_seq & 7)) {
        m->holder[unit].waiting = 0;
        events |= 1u << WRC_IRQ_WB_OVERRUN;
      }
    }
    sec->started = 1;
    sec->zone = in->sos_zone & 3;
    sec->generation = m->generation[sec->zone];
    sec->has_result = 0;
  }

  /* the write of the access phase, at the end of the cycle */
  uint32_t count_clear = 0;
  if (access && access->valid && access->write && !access->error) {
    int zone;
    int live;
    const reg_entry_t *e = find_entry(access->addr, &zone, &live);
    uint32_t bytes = byte_mask(access->strb);
    uint32_t data = access->wdata & bytes & e->mask;
    if (zone >= 0) {
      uint32_t *word = &m->staging[zone][(access->addr & 0xff) >> 2];
      *word = ((*word & ~bytes) | data) & e->mask;
      if ((access->addr & 0xff) >= 0xa0 && (access->addr & 0xff) <= 0xc4) {
        m->ns_written[zone] = 1;
      }
    } else if (e->access == WRC_ACCESS_W1S) {
      m->pending |= (int)data;
    } else if (access->addr == 0x16c) {
      m->ns_withheld &= ~data;
    } else if (e->access == WRC_ACCESS_W1C) {
      m->irq_raw &= ~data;
    } else if (e->access == WRC_ACCESS_WO) {
      count_clear = data;
    } else if (access->addr == WRC_REG_IRQ_MASK) {
      m->irq_mask = ((m->irq_mask & ~bytes) | data) & e->mask;
    } else {
      uint32_t *word = &m->global[access->addr >> 2];
      *word = ((*word & ~bytes) | data) & e->mask;
    }
  }
  for (int i = 0; i < 5; i++) {
    if ((count_clear >> i) & 1) {
      m->counter[i] = 0;
    }
  }
  if ((count_clear >> 5) & 1) {
    memset(m->ns_withheld_count, 0, sizeof(m->ns_withheld_count));
  }

  /* a noise record dropped by the unit counts as a discarded one */
  if (in->ns_reused) {
    events |= 1u << WRC_IRQ_WB_OVERRUN;
  }

  /* records and results of this cycle are stored for the next */
  const int valid[UNITS] = {in->fe.valid, in->tr.valid, in->eq.valid, in->ns.valid};
  const int seqs[UNITS] = {in->fe.seq, in->tr.seq, in->eq.seq, in->ns.seq};
  for (int unit = 0; unit < UNITS; unit++) {
    if (!valid[unit]) {
      continue;
    }
    holder_t *h = &m->holder[unit];
    if (h->waiting) {
      events |= 1u << WRC_IRQ_WB_OVERRUN;
    }
    /* a record for the seq that a sector starts with in this cycle names an old sector */
    if (in->sos_pulse && (seqs[unit] & 7) == (in->sos_seq & 7)) {
      h->waiting = 0;
      events |= 1u << WRC_IRQ_WB_OVERRUN;
      continue;
    }
    h->waiting = 1;
    h->seq = seqs[unit] & 7;
    h->record = *in;
  }
  if (in->res_valid) {
    sector_entry_t *sec = &m->sectors[in->res_seq & 7];
    sec->has_result = 1;
    sec->code = in->res_code & 3;
    events |= 1u << WRC_IRQ_SECTOR;
    if (in->res_code >= 1) {
      events |= 1u << (WRC_IRQ_SECTOR + in->res_code);
    }
    m->last_result = (uint32_t)(in->res_seq & 7) | (uint32_t)(in->res_code & 3) << 4 | 1u << 8;
    m->counter[1] += in->res_code == WRC_RES_MISS;
    m->counter[2] += in->res_code == WRC_RES_ABORT || in->res_code == WRC_RES_ABORT_EARLY;
  }
  if (in->fit_valid) {
    m->last_fit = ((uint32_t)in->fit_freq & 0xffff) | 1u << 31;
  }
  m->counter[0] += in->sos_pulse != 0;
  m->counter[4] += (events >> WRC_IRQ_AL_OVERFLOW) & 1;
  m->ta_count += (events >> WRC_IRQ_TA) & 1;
  if ((events >> WRC_IRQ_NS_WITHHELD) & 1) {
    m->ns_withheld |= 1u << (in->ns_stat.zone & 3);
    m->ns_withheld_count[in->ns_stat.zone & 3]++;
  }
  if (in->ns_stat.valid) {
    m->ns_snr = ((uint32_t)in->ns_stat.snr & 0xffff) | (uint32_t)(in->ns_stat.seq & 7) << 16 |
                (uint32_t)(in->ns_stat.zone & 3) << 20 | 1u << 24 |
                (uint32_t)((events >> WRC_IRQ_NS_WITHHELD) & 1) << 25;
    m->ns_bits = (uint32_t)in->ns_stat.bits & 0x1ffff;
    for (int c = 0; c < WRC_NS_PATTERNS; c++) {
      m->ns_mse[c] = in->ns_stat.mse[c] & 0xffffff;
    }
  }
  m->irq_raw |= events & WRC_IRQ_BITS;
}
