#ifndef AFE_H
#define AFE_H

#include <stdint.h>

#define WRC_AFE_LATENCY 8
#define WRC_AFE_HISTORY 16
#define WRC_AFE_CODE_MIN (-32)
#define WRC_AFE_CODE_MAX 31

typedef struct {
  double lsb_per_unit;      /* ADC LSB per saturation unit at gain code 64 */
  int reset_vga;
  int reset_offset;
  int latency;
} wrc_afe_cfg_t;

typedef struct {
  wrc_afe_cfg_t cfg;
  int64_t first_cycle;
  int64_t last_cycle;       /* newest cycle with a driven code */
  int vga[WRC_AFE_HISTORY];
  int offset[WRC_AFE_HISTORY];
} wrc_afe_t;

void wrc_afe_defaults(wrc_afe_cfg_t *cfg);
void wrc_afe_init(wrc_afe_t *afe, const wrc_afe_cfg_t *cfg);
/* vga is the 7-bit unsigned code, offset the 7-bit two's complement code */
void wrc_afe_drive(wrc_afe_t *afe, int64_t cycle, int vga, int offset);
void wrc_afe_codes_at(const wrc_afe_t *afe, int64_t cycle, int *vga, int *offset);
void wrc_afe_convert(const wrc_afe_t *afe, int64_t cycle, const double analog[4], int codes[4]);
double wrc_afe_gain(int vga);
int wrc_afe_quantize(double lsb);
uint32_t wrc_afe_pack(const int codes[4]);

#endif
