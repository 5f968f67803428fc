#ifndef METRICS_H
#define METRICS_H

#include <stddef.h>
#include <stdint.h>

/* llr sign convention: positive favours bit 0 */

typedef struct {
  uint64_t bits;
  uint64_t errors;
} wrc_ber_t;

void wrc_ber_add(wrc_ber_t *ber, const uint8_t *ref, const uint8_t *dec, size_t n);
double wrc_ber_value(const wrc_ber_t *ber);

/* joint histogram of (bit, llr bin) */
typedef struct {
  int bins;
  double limit;
  uint64_t *count[2];
  uint64_t total;
} wrc_mi_t;

int wrc_mi_init(wrc_mi_t *mi, int bins, double limit);
void wrc_mi_free(wrc_mi_t *mi);
void wrc_mi_add(wrc_mi_t *mi, double llr, int bit);
double wrc_mi_value(const wrc_mi_t *mi);

/* mutual information of integer llrs from -32 to 31 */
double wrc_mi_int6(const int8_t *llr, const uint8_t *bits, size_t n);

double wrc_snr_at_ber(const double *snr_db, const double *ber, int points, double target);

typedef struct {
  uint64_t count;
  double sum;
  double sum_sq;
  double max_abs;
} wrc_stat_t;

void wrc_stat_add(wrc_stat_t *stat, double x);
double wrc_stat_rms(const wrc_stat_t *stat);
double wrc_stat_mean(const wrc_stat_t *stat);

/* slip counter on an unwrapped timing error in bit periods */
typedef struct {
  int started;
  double centre;
  uint64_t slips;
} wrc_slip_t;

void wrc_slip_reset(wrc_slip_t *slip);
void wrc_slip_add(wrc_slip_t *slip, double error_t);

#endif
