#include "detector_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

static int field(const uint32_t *bus, int lsb, int width, int is_signed) {
  int value = 0;
  for (int i = 0; i < width; i++) value |= (int)((bus[(lsb + i) >> 5] >> ((lsb + i) & 31)) & 1) << i;
  if (is_signed && (value >> (width - 1)) & 1) value -= 1 << width;
  return value;
}

void wrc_det_zone_coef(const uint32_t *p1_bus, const uint32_t *p2_bus, const uint32_t *var_bus,
                       int zone, wrc_np_coef_t *coef) {
  for (int c = 0; c < WRC_SOVA_PATTERNS; c++) {
    coef->p1[c] = field(p1_bus, 80 * zone + 10 * c, 10, 1);
    coef->p2[c] = field(p2_bus, 80 * zone + 10 * c, 10, 1);
    coef->var[c] = field(var_bus, 56 * zone + 7 * c, 7, 0);
  }
}

static int sign8(uint32_t byte) { return (int)(int8_t)(byte & 0xff); }

void wrc_det_free(wrc_det_packet_t *packet) {
  free(packet->beat);
  free(packet->llr);
  free(packet->dec);
  free(packet->erased);
  memset(packet, 0, sizeof(*packet));
}

/* one window on a fresh engine; emitted bits do not depend on earlier windows */
static void run_window(const wrc_sova_table_t *table, const int *y, const int8_t *prior, int prior_bits,
                       int p0, int p1, int lo, int hi, int known, int state, const int history[2],
                       int8_t *llr, uint8_t *dec) {
  wrc_sova_engine_t *engine = malloc(sizeof(*engine));
  wrc_sova_init(engine);
  int pairs = (p1 - p0) / 2;
  for (int n = 0; n < pairs + WRC_SOVA_DELAY; n++) {
    wrc_sova_in_t in;
    wrc_sova_out_t out;
    memset(&in, 0, sizeof(in));
    int p = p0 + 2 * n;
    if (n < pairs) {
      in.valid = 1;
      in.first = n == 0;
      in.last = n == pairs - 1;
      in.known = known;
      in.state = state;
      in.history[0] = history[0];
      in.history[1] = history[1];
      in.sample[0] = y[p];
      in.sample[1] = y[p + 1];
      for (int j = 0; j < 2; j++) in.prior[j] = prior && p + j < prior_bits ? prior[p + j] : 0;
      in.emit = (p >= lo && p < hi) | (p + 1 >= lo && p + 1 < hi) << 1;
      in.tag = p;
      in.table = table;
    }
    wrc_sova_step(engine, &in, &out);
    if (out.valid) {
      for (int j = 0; j < 2; j++) {
        if (!(out.emit >> j & 1)) continue;
        int bit = out.tag + j;
        llr[bit] = (int8_t)out.llr[j];
        dec[bit] = (uint8_t)out.dec[j];
      }
    }
  }
  free(engine);
}

int wrc_det_sector(const wrc_det_sector_t *sector, wrc_det_packet_t *packet) {
  return wrc_det_sector_prior(sector, NULL, 0, packet);
}

int wrc_det_sector_prior(const wrc_det_sector_t *sector, const int8_t *prior, int prior_bits,
                         wrc_det_packet_t *packet) {
  memset(packet, 0, sizeof(*packet));
  if (sector->words < 9) {
    packet->error = 1;
    snprintf(packet->text, sizeof(packet->text), "sector of %d words, at least 9 expected",
             sector->words);
    return -1;
  }
  uint32_t first_sb = sector->sb[0];
  uint32_t last_sb = sector->sb[sector->words - 1];
  packet->tag = (int)((first_sb >> 14) & 0xff);
  packet->zone = (int)((first_sb >> 12) & 3);
  packet->length = (int)((sector->desc >> 16) & 0xffff);
  packet->aborted = (last_sb & WRC_DET_SB_ABORT) != 0;
  int g1 = (int)(int8_t)(sector->desc & 0xff);
  int g2 = (int)(int8_t)((sector->desc >> 8) & 0xff);
  int start_state = (int)((sector->desc >> 32) & 15);
  int length = packet->length;

  /* bits -32 .. e from the words, erased past the last word */
  int sent = 4 * sector->words - WRC_DET_HEAD_BITS;
  int span = length + WRC_DET_TAIL_BITS + 2;
  if (span < sent) span = sent;
  int *ybuf = malloc((size_t)(span + WRC_DET_HEAD_BITS + 4) * sizeof(int));
  int *y = ybuf + WRC_DET_HEAD_BITS;
  for (int b = -WRC_DET_HEAD_BITS; b < span + 4; b++) y[b] = WRC_SOVA_ERASED;
  for (int k = 0; k < sector->words; k++)
    for (int i = 0; i < 4; i++) y[4 * k + i - WRC_DET_HEAD_BITS] = sign8(sector->data[k] >> (8 * i));

  /* received codeword bits from the CWE word on an early abort */
  int received = -1;
  for (int k = 0; k < sector->words && received < 0; k++) {
    if (!(sector->sb[k] & WRC_DET_SB_CWE)) continue;
    int lane = (int)((sector->sb[k] >> 7) & 3);
    int bit = 4 * k + lane - WRC_DET_HEAD_BITS;
    received = packet->aborted && bit < length - 1 ? bit + 1 : length;
  }
  packet->received = received;
  if (received < 1) {
    packet->error = 1;
    snprintf(packet->text, sizeof(packet->text), "sector without a CWE word");
    free(ybuf);
    return -1;
  }
  /* bits past e are erased, even if the words carried values there */
  int e = packet->aborted && received < length ? received - 1 : length + WRC_DET_TAIL_BITS - 1;
  for (int b = e + 1; b < span + 4; b++) y[b] = WRC_SOVA_ERASED;

  wrc_sova_table_t table;
  wrc_sova_derive(&sector->coef, g1, g2, &table);

  packet->llr = calloc((size_t)received, 1);
  packet->dec = calloc((size_t)received, 1);
  packet->erased = calloc((size_t)received, 1);
  packet->windows = (received + WRC_DET_WINDOW_BITS - 1) / WRC_DET_WINDOW_BITS;
  for (int w = 0; w < packet->windows; w++) {
    int lo = WRC_DET_WINDOW_BITS * w;
    int hi = lo + WRC_DET_WINDOW_BITS < received ? lo + WRC_DET_WINDOW_BITS : received;
    int p0 = w == 0 ? 0 : lo - WRC_DET_WARM_BITS;
    int p1 = hi + WRC_DET_TAIL_BITS;
    if (p1 & 1) p1++;
    int history[2];
    history[0] = w == 0 ? y[-2] : WRC_SOVA_ERASED;
    history[1] = w == 0 ? y[-1] : WRC_SOVA_ERASED;
    run_window(&table, y, prior, prior_bits, p0, p1, lo, hi, w == 0, start_state, history, packet->llr,
               packet->dec);
  }
  for (int b = 0; b < received; b++) packet->erased[b] = y[b] == WRC_SOVA_ERASED;

  packet->beats = (received + 3) / 4;
  packet->beat = calloc((size_t)packet->beats, sizeof(wrc_llr_beat_t));
  for (int k = 0; k < packet->beats; k++) {
    wrc_llr_beat_t *beat = &packet->beat[k];
    beat->tuser = (uint16_t)packet->tag;
    for (int i = 0; i < 4; i++) {
      int b = 4 * k + i;
      if (b >= received) continue;
      beat->tkeep |= (uint8_t)(1 << i);
      beat->tdata |= (uint32_t)(uint8_t)packet->llr[b] << (8 * i);
      beat->dec |= (uint8_t)(packet->dec[b] << i);
      if (packet->erased[b]) beat->tuser |= (uint16_t)(1 << (8 + i));
    }
    if (k == packet->beats - 1) {
      beat->tlast = 1;
      if (packet->aborted) beat->tuser |= 1 << 12;
    }
  }
  free(ybuf);
  return 0;
}
