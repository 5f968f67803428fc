#include <string.h>

#include "wrc_model.h"

#define TA_MASK (WRC_TA_RING - 1)
#define TA_COUNTER_MAX 2047

void wrc_ta_reset(wrc_ta_model_t *m) { memset(m, 0, sizeof(*m)); }

void wrc_ta_step(wrc_ta_model_t *m, int64_t u, const int x[WRC_LANES], const wrc_fe_cfg_t *cfg) {
  /* hangover counter from the detection of word u - 4 */
  int next = m->counter > 0 ? m->counter - 1 : 0;
  if (m->detect[(u - 4) & TA_MASK]) {
    next = (cfg->ta_hangover & 0x3ff) + 5;
  }
  if (next > TA_COUNTER_MAX) {
    next = TA_COUNTER_MAX;
  }

  /* detection of word u - 3 */
  int threshold = cfg->ta_threshold & 0x1ff;
  int baseline = m->baseline[(u - 3) & TA_MASK];
  m->detect[(u - 3) & TA_MASK] = cfg->ta_en && (baseline > threshold || baseline < -threshold);

  /* baseline of word u - 2, word sum of word u - 1 */
  m->baseline[(u - 2) & TA_MASK] = m->sum[(u - 2) & TA_MASK] + m->sum[(u - 3) & TA_MASK] +
                                    m->sum[(u - 4) & TA_MASK] + m->sum[(u - 5) & TA_MASK];
  m->sum[(u - 1) & TA_MASK] = x[0] + x[1] + x[2] + x[3];

  m->counter_before = m->counter;
  m->counter = next;
}
