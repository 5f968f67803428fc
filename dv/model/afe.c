#include "afe.h"

#include <math.h>
#include <string.h>

void wrc_afe_defaults(wrc_afe_cfg_t *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  /* a 2T preamble then reaches the front end's reset amplitude target at vga code 64 */
  cfg->lsb_per_unit = 26.0;
  cfg->reset_vga = 64;
  cfg->reset_offset = 0;
  cfg->latency = WRC_AFE_LATENCY;
}

void wrc_afe_init(wrc_afe_t *afe, const wrc_afe_cfg_t *cfg) {
  memset(afe, 0, sizeof(*afe));
  afe->cfg = *cfg;
  if (afe->cfg.latency < 0 || afe->cfg.latency >= WRC_AFE_HISTORY) {
    afe->cfg.latency = WRC_AFE_LATENCY;
  }
  afe->last_cycle = INT64_MIN;
}

static int sign7(int code) {
  code &= 0x7f;
  return code >= 64 ? code - 128 : code;
}

void wrc_afe_drive(wrc_afe_t *afe, int64_t cycle, int vga, int offset) {
  /* a skipped cycle keeps the previous code */
  if (afe->last_cycle != INT64_MIN) {
    for (int64_t c = afe->last_cycle + 1; c < cycle && c < afe->last_cycle + WRC_AFE_HISTORY; c++) {
      afe->vga[c & (WRC_AFE_HISTORY - 1)] = afe->vga[afe->last_cycle & (WRC_AFE_HISTORY - 1)];
      afe->offset[c & (WRC_AFE_HISTORY - 1)] = afe->offset[afe->last_cycle & (WRC_AFE_HISTORY - 1)];
    }
  }
  if (afe->last_cycle == INT64_MIN) {
    afe->first_cycle = cycle;
  }
  afe->vga[cycle & (WRC_AFE_HISTORY - 1)] = vga & 0x7f;
  afe->offset[cycle & (WRC_AFE_HISTORY - 1)] = sign7(offset);
  afe->last_cycle = cycle;
}

void wrc_afe_codes_at(const wrc_afe_t *afe, int64_t cycle, int *vga, int *offset) {
  int64_t source = cycle - afe->cfg.latency;
  if (afe->last_cycle == INT64_MIN || source < afe->first_cycle) {
    *vga = afe->cfg.reset_vga;
    *offset = afe->cfg.reset_offset;
    return;
  }
  if (source > afe->last_cycle) {
    source = afe->last_cycle;
  }
  if (source < afe->last_cycle - WRC_AFE_HISTORY + 1) {
    source = afe->last_cycle - WRC_AFE_HISTORY + 1;
  }
  *vga = afe->vga[source & (WRC_AFE_HISTORY - 1)];
  *offset = afe->offset[source & (WRC_AFE_HISTORY - 1)];
}

double wrc_afe_gain(int vga) { return pow(2.0, ((double)(vga & 0x7f) - 64.0) / 32.0); }

int wrc_afe_quantize(double lsb) {
  double rounded = floor(lsb + 0.5);
  if (rounded < WRC_AFE_CODE_MIN) {
    return WRC_AFE_CODE_MIN;
  }
  if (rounded > WRC_AFE_CODE_MAX) {
    return WRC_AFE_CODE_MAX;
  }
  return (int)rounded;
}

void wrc_afe_convert(const wrc_afe_t *afe, int64_t cycle, const double analog[4], int codes[4]) {
  int vga;
  int offset;
  wrc_afe_codes_at(afe, cycle, &vga, &offset);
  double gain = wrc_afe_gain(vga) * afe->cfg.lsb_per_unit;
  for (int lane = 0; lane < 4; lane++) {
    codes[lane] = wrc_afe_quantize(gain * analog[lane] - offset / 4.0);
  }
}

uint32_t wrc_afe_pack(const int codes[4]) {
  uint32_t word = 0;
  for (int lane = 0; lane < 4; lane++) {
    word |= (uint32_t)(codes[lane] & 0x3f) << (6 * lane);
  }
  return word;
}
