/* built from sw/wrc_regs.h, with the access types of the register map */

#include <stdio.h>

#include "wrc_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

int regs_count(void);
void regs_entry(int index, int *address, int *access, int *reset, int *mask);
const char *regs_name(int index);

#ifdef __cplusplus
}
#endif

enum access { ACC_RO = 0, ACC_RW = 1, ACC_W1C = 2, ACC_W1S = 3, ACC_WO = 4 };

struct reg {
  char name[40];
  unsigned address;
  int access;
  unsigned reset;
  unsigned mask;
};

#define MAX_REGS 400

static struct reg table[MAX_REGS];
static int count;

static void add(const char *name, unsigned address, int access, unsigned reset, unsigned mask) {
  struct reg *r = &table[count++];
  snprintf(r->name, sizeof r->name, "%s", name);
  r->address = address;
  r->access = access;
  r->reset = reset;
  r->mask = mask;
}

static void add_bank(int zone, int live) {
  unsigned base = live ? WRC_LIVE(zone) : WRC_STAGING(zone);
  int access = live ? ACC_RO : ACC_RW;
  const char *bank = live ? "LIVE" : "STAGING";
  char name[40];
  int i;

#define BANK_REG(label, offset, reset, mask)                        \
  do {                                                              \
    snprintf(name, sizeof name, "%s%d_%s", bank, zone, label);      \
    add(name, base + (offset), access, reset, mask);                \
  } while (0)

  BANK_REG("VGA_INIT", WRC_ZONE_VGA_INIT, WRC_ZONE_VGA_INIT_RESET, WRC_ZONE_VGA_INIT_VGA_MASK);
  BANK_REG("OFFSET_INIT", WRC_ZONE_OFFSET_INIT, WRC_ZONE_OFFSET_INIT_RESET,
           WRC_ZONE_OFFSET_INIT_OFFSET_MASK);
  BANK_REG("DC_FINE", WRC_ZONE_DC_FINE, WRC_ZONE_DC_FINE_RESET, WRC_ZONE_DC_FINE_DC_MASK);
  BANK_REG("ASYM", WRC_ZONE_ASYM, WRC_ZONE_ASYM_RESET, WRC_ZONE_ASYM_ASYM_MASK);
  BANK_REG("AGC_REF", WRC_ZONE_AGC_REF, WRC_ZONE_AGC_REF_RESET, WRC_ZONE_AGC_REF_REF_MASK);
  BANK_REG("LOOP_SHIFT", WRC_ZONE_LOOP_SHIFT, WRC_ZONE_LOOP_SHIFT_RESET,
           WRC_ZONE_LOOP_SHIFT_DC_PRE_MASK | WRC_ZONE_LOOP_SHIFT_DC_DD_MASK |
               WRC_ZONE_LOOP_SHIFT_AGC_PRE_MASK | WRC_ZONE_LOOP_SHIFT_AGC_DD_MASK);
  BANK_REG("FREQ_INIT", WRC_ZONE_FREQ_INIT, WRC_ZONE_FREQ_INIT_RESET,
           WRC_ZONE_FREQ_INIT_FREQ_MASK | WRC_ZONE_FREQ_INIT_LEARNED_MASK);
  BANK_REG("ACQ_SHIFT", WRC_ZONE_ACQ_SHIFT, WRC_ZONE_ACQ_SHIFT_RESET,
           WRC_ZONE_ACQ_SHIFT_KP1_MASK | WRC_ZONE_ACQ_SHIFT_KP2_MASK | WRC_ZONE_ACQ_SHIFT_KI1_MASK |
               WRC_ZONE_ACQ_SHIFT_KI2_MASK);
  BANK_REG("TRK_KP", WRC_ZONE_TRK_KP, WRC_ZONE_TRK_KP_RESET,
           WRC_ZONE_TRK_KP_KP1_MASK | WRC_ZONE_TRK_KP_KP2_MASK);
  BANK_REG("TRK_KI", WRC_ZONE_TRK_KI, WRC_ZONE_TRK_KI_RESET,
           WRC_ZONE_TRK_KI_KI1_MASK | WRC_ZONE_TRK_KI_KI2_MASK);
  BANK_REG("FREQ_PROG", WRC_ZONE_FREQ_PROG, WRC_ZONE_FREQ_PROG_RESET,
           WRC_ZONE_FREQ_PROG_PROG_MASK);
  for (i = 0; i < WRC_ZONE_TAPS; i++) {
    char label[16];
    snprintf(label, sizeof label, "TAP%d", i);
    BANK_REG(label, WRC_ZONE_TAP(i), WRC_ZONE_TAP_RESET(i), WRC_ZONE_TAP_TAP_MASK);
  }
  BANK_REG("TARGET", WRC_ZONE_TARGET, WRC_ZONE_TARGET_RESET,
           WRC_ZONE_TARGET_G1_MASK | WRC_ZONE_TARGET_G2_MASK);
  BANK_REG("EQ_STEP", WRC_ZONE_EQ_STEP, WRC_ZONE_EQ_STEP_RESET,
           WRC_ZONE_EQ_STEP_TAP_MASK | WRC_ZONE_EQ_STEP_TARGET_MASK);
  for (i = 0; i < WRC_ZONE_PATTERNS; i++) {
    char label[16];
    snprintf(label, sizeof label, "NP_PRED%d", i);
    BANK_REG(label, WRC_ZONE_NP_PRED(i), WRC_ZONE_NP_PRED_RESET,
             WRC_ZONE_NP_PRED_P1_MASK | WRC_ZONE_NP_PRED_P2_MASK);
  }
  for (i = 0; i < WRC_ZONE_PATTERNS / 4; i++) {
    char label[16];
    snprintf(label, sizeof label, "NP_VAR%d", i);
    BANK_REG(label, WRC_ZONE_NP_VAR(i), WRC_ZONE_NP_VAR_RESET,
             WRC_ZONE_NP_VAR_VAR_MASK(0) | WRC_ZONE_NP_VAR_VAR_MASK(1) |
                 WRC_ZONE_NP_VAR_VAR_MASK(2) | WRC_ZONE_NP_VAR_VAR_MASK(3));
  }
  BANK_REG("NS_GEAR", WRC_ZONE_NS_GEAR, WRC_ZONE_NS_GEAR_RESET,
           WRC_ZONE_NS_GEAR_FINE_MASK | WRC_ZONE_NS_GEAR_COARSE_MASK | WRC_ZONE_NS_GEAR_RECORDS_MASK);
#undef BANK_REG
}

static void build(void) {
  int zone;
  int pattern;

  if (count) return;
  add("ID", WRC_ID, ACC_RO, WRC_ID_RESET, WRC_ID_DEVICE_MASK | WRC_ID_VERSION_MASK);
  add("SCRATCH", WRC_SCRATCH, ACC_RW, WRC_SCRATCH_RESET, WRC_SCRATCH_VALUE_MASK);
  add("CTRL", WRC_CTRL, ACC_RW, WRC_CTRL_RESET,
      WRC_CTRL_WB_FE_MASK | WRC_CTRL_WB_TR_MASK | WRC_CTRL_WB_EQ_MASK | WRC_CTRL_WB_NS_MASK);
  add("ZONE_UPDATE", WRC_ZONE_UPDATE, ACC_W1S, WRC_ZONE_UPDATE_RESET,
      WRC_ZONE_UPDATE_PENDING_MASK);
  add("ZONE_GEN", WRC_ZONE_GEN, ACC_RO, WRC_ZONE_GEN_RESET,
      WRC_ZONE_GEN_GEN_MASK(0) | WRC_ZONE_GEN_GEN_MASK(1) | WRC_ZONE_GEN_GEN_MASK(2) |
          WRC_ZONE_GEN_GEN_MASK(3));
  add("FE_CTRL", WRC_FE_CTRL, ACC_RW, WRC_FE_CTRL_RESET,
      WRC_FE_CTRL_PRE_WORDS_MASK | WRC_FE_CTRL_DC_FREEZE_MASK | WRC_FE_CTRL_AGC_FREEZE_MASK);
  add("AL_SKIP", WRC_AL_SKIP, ACC_RW, WRC_AL_SKIP_RESET, WRC_AL_SKIP_SKIP_MASK);
  add("FR_PRIMARY_MARK", WRC_FR_PRIMARY_MARK, ACC_RW, WRC_FR_PRIMARY_MARK_RESET,
      WRC_FR_PRIMARY_MARK_MARK_MASK);
  add("FR_ALTERNATE_MARK", WRC_FR_ALTERNATE_MARK, ACC_RW, WRC_FR_ALTERNATE_MARK_RESET,
      WRC_FR_ALTERNATE_MARK_MARK_MASK);
  add("FR_THRESHOLD", WRC_FR_THRESHOLD, ACC_RW, WRC_FR_THRESHOLD_RESET,
      WRC_FR_THRESHOLD_PRIMARY_MASK | WRC_FR_THRESHOLD_ALTERNATE_MASK);
  add("FR_SEARCH_WINDOW", WRC_FR_SEARCH_WINDOW, ACC_RW, WRC_FR_SEARCH_WINDOW_RESET,
      WRC_FR_SEARCH_WINDOW_WINDOW_MASK);
  add("FR_CODEWORD_LENGTH", WRC_FR_CODEWORD_LENGTH, ACC_RW, WRC_FR_CODEWORD_LENGTH_RESET,
      WRC_FR_CODEWORD_LENGTH_LENGTH_MASK);
  add("TR_CTRL", WRC_TR_CTRL, ACC_RW, WRC_TR_CTRL_RESET,
      WRC_TR_CTRL_ZPS_SKIP_MASK | WRC_TR_CTRL_FIT_EN_MASK | WRC_TR_CTRL_TRK_EN_MASK);
  add("TR_ACQ", WRC_TR_ACQ, ACC_RW, WRC_TR_ACQ_RESET,
      WRC_TR_ACQ_BITS_MASK | WRC_TR_ACQ_GEAR_MASK | WRC_TR_ACQ_COMP_MASK);
  add("TR_TRK_GEAR", WRC_TR_TRK_GEAR, ACC_RW, WRC_TR_TRK_GEAR_RESET, WRC_TR_TRK_GEAR_GEAR_MASK);
  add("TR_FREQ_CLAMP", WRC_TR_FREQ_CLAMP, ACC_RW, WRC_TR_FREQ_CLAMP_RESET,
      WRC_TR_FREQ_CLAMP_CLAMP_MASK);
  add("EQ_CTRL", WRC_EQ_CTRL, ACC_RW, WRC_EQ_CTRL_RESET,
      WRC_EQ_CTRL_ADAPT_TAPS_MASK | WRC_EQ_CTRL_ADAPT_TARGET_MASK | WRC_EQ_CTRL_FREEZE_MASK);
  add("NS_CTRL", WRC_NS_CTRL, ACC_RW, WRC_NS_CTRL_RESET,
      WRC_NS_CTRL_FREEZE_MASK | WRC_NS_CTRL_VAR_SHIFT_MASK | WRC_NS_CTRL_SNR_MARGIN_MASK);
  add("TA_CTRL", WRC_TA_CTRL, ACC_RW, WRC_TA_CTRL_RESET,
      WRC_TA_CTRL_EN_MASK | WRC_TA_CTRL_THRESHOLD_MASK | WRC_TA_CTRL_HANGOVER_MASK);

  add("IRQ_RAW", WRC_IRQ_RAW, ACC_W1C, WRC_IRQ_RAW_RESET, WRC_IRQ_ALL);
  add("IRQ_MASK", WRC_IRQ_MASK, ACC_RW, WRC_IRQ_MASK_RESET, WRC_IRQ_ALL);
  add("IRQ_STATUS", WRC_IRQ_STATUS, ACC_RO, WRC_IRQ_STATUS_RESET, WRC_IRQ_ALL);
  add("LAST_RESULT", WRC_LAST_RESULT, ACC_RO, WRC_LAST_RESULT_RESET,
      WRC_LAST_RESULT_SEQ_MASK | WRC_LAST_RESULT_CODE_MASK | WRC_LAST_RESULT_VALID_MASK);
  add("DROP_TAGS", WRC_DROP_TAGS, ACC_RO, WRC_DROP_TAGS_RESET,
      WRC_DROP_TAGS_LLR_TAG_MASK | WRC_DROP_TAGS_POOL_TAG_MASK);
  add("COUNT_CLEAR", WRC_COUNT_CLEAR, ACC_WO, WRC_COUNT_CLEAR_RESET, WRC_COUNT_CLEAR_ALL);
  add("SECTOR_COUNT", WRC_SECTOR_COUNT, ACC_RO, WRC_SECTOR_COUNT_RESET, 0xffffffffu);
  add("SYNC_MISS_COUNT", WRC_SYNC_MISS_COUNT, ACC_RO, WRC_SYNC_MISS_COUNT_RESET, 0xffffffffu);
  add("ABORT_COUNT", WRC_ABORT_COUNT, ACC_RO, WRC_ABORT_COUNT_RESET, 0xffffffffu);
  add("LLR_OVERFLOW_COUNT", WRC_LLR_OVERFLOW_COUNT, ACC_RO, WRC_LLR_OVERFLOW_COUNT_RESET,
      0xffffffffu);
  add("AL_OVERFLOW_COUNT", WRC_AL_OVERFLOW_COUNT, ACC_RO, WRC_AL_OVERFLOW_COUNT_RESET,
      0xffffffffu);
  add("RP_SLOTS", WRC_RP_SLOTS, ACC_RO, WRC_RP_SLOTS_RESET, 0x003f3f3fu);
  add("RP_SLOT_TAGS", WRC_RP_SLOT_TAGS, ACC_RO, WRC_RP_SLOT_TAGS_RESET, 0x00ffffffu);
  add("RP_EXT_TAGS", WRC_RP_EXT_TAGS, ACC_RO, WRC_RP_EXT_TAGS_RESET,
      WRC_RP_EXT_TAGS_DROP_TAG_MASK | WRC_RP_EXT_TAGS_LENGTH_TAG_MASK |
          WRC_RP_EXT_TAGS_REPLAY_TAG_MASK);
  add("RP_COUNT_CLEAR", WRC_RP_COUNT_CLEAR, ACC_WO, WRC_RP_COUNT_CLEAR_RESET,
      WRC_RP_COUNT_CLEAR_ALL);
  add("RP_REPLAY_COUNT", WRC_RP_REPLAY_COUNT, ACC_RO, WRC_RP_REPLAY_COUNT_RESET, 0xffffffffu);
  add("RP_EXT_DROP_COUNT", WRC_RP_EXT_DROP_COUNT, ACC_RO, WRC_RP_EXT_DROP_COUNT_RESET,
      0xffffffffu);
  add("RP_EXT_LENGTH_COUNT", WRC_RP_EXT_LENGTH_COUNT, ACC_RO, WRC_RP_EXT_LENGTH_COUNT_RESET,
      0xffffffffu);
  add("RP_NOT_REPLAYABLE_COUNT", WRC_RP_NOT_REPLAYABLE_COUNT, ACC_RO,
      WRC_RP_NOT_REPLAYABLE_COUNT_RESET, 0xffffffffu);
  add("NS_SNR", WRC_NS_SNR, ACC_RO, WRC_NS_SNR_RESET,
      WRC_NS_SNR_SNR_MASK | WRC_NS_SNR_SEQ_MASK | WRC_NS_SNR_ZONE_MASK | WRC_NS_SNR_VALID_MASK |
          WRC_NS_SNR_WITHHELD_MASK);
  add("NS_BITS", WRC_NS_BITS, ACC_RO, WRC_NS_BITS_RESET, WRC_NS_BITS_BITS_MASK);
  add("TA_COUNT", WRC_TA_COUNT, ACC_RO, WRC_TA_COUNT_RESET, 0xffffffffu);
  add("NS_WITHHELD", WRC_NS_WITHHELD, ACC_W1C, WRC_NS_WITHHELD_RESET, WRC_NS_WITHHELD_ZONE_MASK);
  for (zone = 0; zone < WRC_ZONES; zone++) {
    char label[24];
    snprintf(label, sizeof label, "NS_WITHHELD_COUNT%d", zone);
    add(label, WRC_NS_WITHHELD_COUNT(zone), ACC_RO, WRC_NS_WITHHELD_COUNT0_RESET, 0xffffffffu);
  }
  for (pattern = 0; pattern < 8; pattern++) {
    char label[16];
    snprintf(label, sizeof label, "NS_MSE%d", pattern);
    add(label, WRC_NS_MSE(pattern), ACC_RO, WRC_NS_MSE0_RESET, WRC_NS_MSE0_MSE_MASK);
  }
  add("TR_LAST_FIT", WRC_TR_LAST_FIT, ACC_RO, WRC_TR_LAST_FIT_RESET,
      WRC_TR_LAST_FIT_FREQ_MASK | WRC_TR_LAST_FIT_VALID_MASK);
  add("NS_RECORDS", WRC_NS_RECORDS, ACC_RO, WRC_NS_RECORDS_RESET,
      WRC_NS_RECORDS_ZONE0_MASK | WRC_NS_RECORDS_ZONE1_MASK | WRC_NS_RECORDS_ZONE2_MASK |
          WRC_NS_RECORDS_ZONE3_MASK);

  for (zone = 0; zone < WRC_ZONES; zone++) add_bank(zone, 0);
  for (zone = 0; zone < WRC_ZONES; zone++) add_bank(zone, 1);
}

int regs_count(void) {
  build();
  return count;
}

void regs_entry(int index, int *address, int *access, int *reset, int *mask) {
  build();
  *address = (int)table[index].address;
  *access = table[index].access;
  *reset = (int)table[index].reset;
  *mask = (int)table[index].mask;
}

const char *regs_name(int index) {
  build();
  return table[index].name;
}
