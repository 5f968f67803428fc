#ifndef SOVA_MODEL_H
#define SOVA_MODEL_H

#include <stdint.h>

#define WRC_SOVA_STATES    16
#define WRC_SOVA_PATTERNS  8
#define WRC_SOVA_BRANCHES  32
#define WRC_SOVA_SPAN      48
#define WRC_SOVA_DELAY     23
#define WRC_SOVA_LATENCY   37
#define WRC_SOVA_TABLE_W   1152
#define WRC_SOVA_TABLE_WORDS (WRC_SOVA_TABLE_W / 32)
#define WRC_SOVA_ERASED    (-128)

/* zone noise-predictor fields as integer codes */
typedef struct {
  int p1[WRC_SOVA_PATTERNS];
  int p2[WRC_SOVA_PATTERNS];
  int var[WRC_SOVA_PATTERNS];
} wrc_np_coef_t;

typedef struct {
  int s[WRC_SOVA_PATTERNS];
  int b1[WRC_SOVA_PATTERNS];
  int b2[WRC_SOVA_PATTERNS];
  int l[WRC_SOVA_PATTERNS];
  int d[WRC_SOVA_BRANCHES];
} wrc_sova_table_t;

void wrc_np_coef_reset(wrc_np_coef_t *coef);
int wrc_sova_rom_s(int code);
int wrc_sova_rom_l(int code);
void wrc_sova_derive(const wrc_np_coef_t *coef, int g1, int g2, wrc_sova_table_t *table);
void wrc_sova_pack(const wrc_sova_table_t *table, uint32_t words[WRC_SOVA_TABLE_WORDS]);
void wrc_sova_unpack(const uint32_t words[WRC_SOVA_TABLE_WORDS], wrc_sova_table_t *table);

/* one input pair of the engine */
typedef struct {
  int valid;
  int first;
  int last;
  int known;
  int state;
  int history[2];           /* y[k-2], y[k-1] */
  int sample[2];            /* y[k], y[k+1] */
  int prior[2];
  int emit;                 /* bit 0 for y[k], bit 1 for y[k+1] */
  int tag;
  const wrc_sova_table_t *table;
} wrc_sova_in_t;

typedef struct {
  int valid;
  int first;
  int last;
  int emit;
  int tag;
  int llr[2];
  int dec[2];
} wrc_sova_out_t;

typedef struct {
  int metric[WRC_SOVA_STATES];
  int valid_state[WRC_SOVA_STATES];
  int known_cycles;
  uint8_t dec[WRC_SOVA_STATES][WRC_SOVA_SPAN];
  uint8_t rel[WRC_SOVA_STATES][WRC_SOVA_SPAN];
  int last_sample[2];
  wrc_sova_table_t table;
  wrc_sova_in_t delay[WRC_SOVA_DELAY + 1];
  int head;
  /* checks of the modulo arithmetic, in wide metrics */
  int64_t wide[WRC_SOVA_STATES];
  int max_spread;
  int max_candidate_gap;
  int compare_faults;
  int max_branch;
} wrc_sova_engine_t;

void wrc_sova_branch(const wrc_sova_table_t *table, int y0, int y1, int y2, int prior,
                     int metric[WRC_SOVA_BRANCHES]);
void wrc_sova_init(wrc_sova_engine_t *engine);
/* one cycle: the output belongs to the pair that entered 23 updates earlier */
void wrc_sova_step(wrc_sova_engine_t *engine, const wrc_sova_in_t *in, wrc_sova_out_t *out);
int wrc_sova_llr(int rel, int dec, int prior);

#endif
