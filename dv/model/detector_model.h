#ifndef DETECTOR_MODEL_H
#define DETECTOR_MODEL_H

#include <stdint.h>

#include "sova_model.h"

#define WRC_DET_WINDOW_BITS 512
#define WRC_DET_WARM_BITS   64
#define WRC_DET_TAIL_BITS   64
#define WRC_DET_HEAD_BITS   32
#define WRC_DET_ZONES       4

/* in-band sideband fields of the fr_ stream */
#define WRC_DET_SB_SOS   (1u << 0)
#define WRC_DET_SB_EOS   (1u << 1)
#define WRC_DET_SB_HEAD  (1u << 2)
#define WRC_DET_SB_CWS   (1u << 3)
#define WRC_DET_SB_CWE   (1u << 4)
#define WRC_DET_SB_TAIL  (1u << 5)
#define WRC_DET_SB_ABORT (1u << 6)

typedef struct {
  uint32_t tdata;
  uint8_t tkeep;
  uint8_t tlast;
  uint16_t tuser;
  uint8_t dec;              /* decisions of the kept lanes, lane i in bit i */
} wrc_llr_beat_t;

/* one sector as the bank receives it */
typedef struct {
  int words;
  uint32_t *data;
  uint32_t *sb;
  uint64_t desc;
  wrc_np_coef_t coef;       /* the zone's fields when SOS arrived */
} wrc_det_sector_t;

typedef struct {
  int tag;
  int zone;
  int length;               /* L from fr_desc */
  int received;             /* L_e */
  int aborted;
  int windows;
  int beats;
  wrc_llr_beat_t *beat;
  int8_t *llr;              /* per codeword bit */
  uint8_t *dec;
  uint8_t *erased;
  int error;                /* malformed stream, with a reason in text */
  char text[120];
} wrc_det_packet_t;

int wrc_det_sector(const wrc_det_sector_t *sector, wrc_det_packet_t *packet);
/* the same windows with a prior for each codeword bit below prior_bits, zero elsewhere */
int wrc_det_sector_prior(const wrc_det_sector_t *sector, const int8_t *prior, int prior_bits,
                         wrc_det_packet_t *packet);
void wrc_det_free(wrc_det_packet_t *packet);

/* coefficient fields of one zone from the zone_np_* buses */
void wrc_det_zone_coef(const uint32_t *p1_bus, const uint32_t *p2_bus, const uint32_t *var_bus,
                       int zone, wrc_np_coef_t *coef);

#endif
