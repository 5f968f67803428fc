#include <stdlib.h>
#include <string.h>

#include "afe.h"
#include "wrc_model.h"

void wrc_settings_reset(wrc_settings_t *settings) {
  memset(settings, 0, sizeof(*settings));
  for (int z = 0; z < WRC_ZONES; z++) {
    wrc_fe_zone_reset_values(&settings->fe_zone[z]);
    wrc_eq_set_reset_values(&settings->eq_zone[z]);
    wrc_tr_zone_reset_values(&settings->tr_zone[z]);
    for (int c = 0; c < WRC_NS_PATTERNS; c++) {
      settings->np_zone[z].var[c] = 56;
    }
    settings->ns_gear[z].fine_step = 2;
    settings->ns_gear[z].coarse_step = 4;
    settings->ns_gear[z].coarse = 1;
  }
  wrc_fe_cfg_reset_values(&settings->fe);
  wrc_tr_cfg_reset_values(&settings->tr);
  settings->al_skip = 64;
  settings->ns.var_shift = 8;
  settings->ns.snr_margin = 4;
  wrc_fr_cfg_reset_values(&settings->fr);
}

struct wrc_sp {
  wrc_afe_t afe;
  wrc_fe_model_t *fe;
  wrc_tr_model_t *tr;
  wrc_al_model_t *al;
  wrc_eq_model_t *eq;
  wrc_fr_model_t *fr;
  int64_t cycle;
};

wrc_sp_t *wrc_sp_new(double lsb_per_unit) {
  wrc_sp_t *sp = calloc(1, sizeof(*sp));
  if (!sp) {
    return NULL;
  }
  wrc_afe_cfg_t cfg;
  wrc_afe_defaults(&cfg);
  cfg.lsb_per_unit = lsb_per_unit;
  wrc_afe_init(&sp->afe, &cfg);
  sp->fe = wrc_fe_new();
  sp->tr = wrc_tr_new();
  sp->al = wrc_al_new();
  sp->eq = wrc_eq_new();
  sp->fr = wrc_fr_new();
  if (!sp->fe || !sp->tr || !sp->al || !sp->eq || !sp->fr) {
    wrc_sp_free(sp);
    return NULL;
  }
  return sp;
}

void wrc_sp_free(wrc_sp_t *sp) {
  if (!sp) {
    return;
  }
  wrc_fe_free(sp->fe);
  wrc_tr_free(sp->tr);
  wrc_al_free(sp->al);
  wrc_eq_free(sp->eq);
  wrc_fr_free(sp->fr);
  free(sp);
}

void wrc_sp_step(wrc_sp_t *sp, const double analog[WRC_LANES], const wrc_adc_in_t *ports,
                 const wrc_settings_t *settings, int reset, wrc_sp_cycle_t *out) {
  memset(out, 0, sizeof(*out));
  wrc_adc_in_t adc = *ports;
  wrc_afe_convert(&sp->afe, sp->cycle, analog, adc.adc);
  memcpy(out->adc, adc.adc, sizeof(out->adc));

  /* the equalizer's loop error records of this cycle feed the loops of this cycle */
  wrc_word_t idle;
  memset(&idle, 0, sizeof(idle));
  wrc_te_t no_te;
  memset(&no_te, 0, sizeof(no_te));
  wrc_eq_out_t eq_now;
  wrc_eq_peek(sp->eq, &eq_now);

  wrc_fe_step(sp->fe, &adc, &eq_now.dd, settings->fe_zone, &settings->fe, reset, &out->fe);
  wrc_tr_step(sp->tr, reset ? &idle : &out->fe.word, reset ? &no_te : &eq_now.te, settings->tr_zone, &settings->tr,
              &out->tr);
  wrc_eq_step(sp->eq, reset ? &idle : &out->tr.word, settings->eq_zone, &settings->eq, &out->eq);
  wrc_al_step(sp->al, reset ? &idle : &out->eq.word, settings->al_skip, &out->al);
  wrc_fr_step(sp->fr, reset ? &idle : &out->al.word, &settings->fr, &out->fr);

  wrc_afe_drive(&sp->afe, sp->cycle, out->fe.vga_code, out->fe.offset_code);
  if (reset) {
    wrc_tr_reset(sp->tr);
    wrc_al_reset(sp->al);
    wrc_eq_reset(sp->eq);
    wrc_fr_reset(sp->fr);
  }
  sp->cycle++;
}

const wrc_fe_model_t *wrc_sp_fe(const wrc_sp_t *sp) { return sp->fe; }
const wrc_tr_model_t *wrc_sp_tr(const wrc_sp_t *sp) { return sp->tr; }
