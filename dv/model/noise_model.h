#ifndef NOISE_MODEL_H
#define NOISE_MODEL_H

#include <stdint.h>

#define WRC_NS_PATTERNS 8

/* zone codes of the noise predictor: p1, p2 with eight fraction bits, var as 2^(code / 8) */
typedef struct {
  int p1[WRC_NS_PATTERNS];
  int p2[WRC_NS_PATTERNS];
  int var[WRC_NS_PATTERNS];
} wrc_ns_coef_t;

typedef struct {
  int freeze;
  int var_shift;
  int snr_margin;
} wrc_ns_cfg_t;

/* a zone's predictor steps, its gear and its epoch, as the register block drives them */
typedef struct {
  int fine_step;
  int coarse_step;
  int coarse;
  int epoch;
} wrc_ns_gear_t;

/* write-back record and status report of one sector */
typedef struct {
  int valid;
  int seq;
  wrc_ns_coef_t coef;
  int start;                /* starts of its seq counted at its own sector start, 0 when not known; not a port */
} wrc_ns_wb_t;

typedef struct {
  int valid;
  int seq;
  int zone;
  int snr;
  int bits;
  uint32_t mse[WRC_NS_PATTERNS];
} wrc_ns_stat_t;

/* double-precision estimate from decided bits */
typedef struct {
  long count;
  double r00, r01, r02, r11, r12, r22;
} wrc_dns_pattern_t;

typedef struct {
  wrc_dns_pattern_t pattern[WRC_NS_PATTERNS];
} wrc_dns_t;

typedef struct {
  long count[WRC_NS_PATTERNS];
  double p1[WRC_NS_PATTERNS];
  double p2[WRC_NS_PATTERNS];
  double variance[WRC_NS_PATTERNS];   /* of the prediction error */
  double mse[WRC_NS_PATTERNS];        /* of the noise before prediction */
} wrc_dns_result_t;

void wrc_dns_clear(wrc_dns_t *acc);
void wrc_dns_add(wrc_dns_t *acc, const double *sample, const uint8_t *erased, const uint8_t *bits, int from,
                 int to, int g1, int g2);
int wrc_dns_solve(const wrc_dns_t *acc, wrc_dns_result_t *out);
void wrc_dns_codes(const wrc_dns_result_t *in, wrc_ns_coef_t *codes);

#endif
