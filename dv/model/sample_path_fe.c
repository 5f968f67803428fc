#include <stdlib.h>
#include <string.h>

#include "wrc_model.h"

#define FE_RING 64
#define FE_MASK (FE_RING - 1)
#define FE_F_MIN (-131072)
#define FE_F_MAX 131071
#define FE_G_MAX 131071
#define FE_G_RESET 65536
#define FE_CODE_DELAY 17
#define FE_AFE_LATENCY 8

typedef struct {
  int emitted;
  int adc_valid;
  int gate;
  int x[WRC_LANES];
  int y[WRC_LANES];
  int fe[WRC_LANES];
  int sos;
  int eos;
  int asperity;
  int afe_step;
  uint32_t fields;
} fe_word_t;

typedef struct {
  int valid;
  int64_t e_dc;
  int64_t e_agc;
  int seq;
} fe_error_t;

struct wrc_fe_model {
  int64_t cycle;
  fe_word_t words[FE_RING];

  int gate_previous;
  int seq_counter;
  uint32_t fields;

  int64_t f;
  int64_t g;
  int64_t f_history[FE_RING];
  int code_history[FE_RING]; /* offset and vga codes driven in each cycle */
  int vga_history[FE_RING];
  int offset_code;
  int vga_code;
  int asym;

  int open;
  int latched_seq;
  int agc_ref;
  int dc_pre_shift;
  int dc_dd_shift;
  int agc_pre_shift;
  int agc_dd_shift;

  int word_index;
  fe_error_t pre[FE_RING];
  fe_error_t dd[FE_RING];

  wrc_fe_wb_t wb_next;
  wrc_word_t out_next;      /* S13 register */
  wrc_ta_model_t ta;
};

void wrc_fe_zone_reset_values(wrc_fe_zone_t *zone) {
  memset(zone, 0, sizeof(*zone));
  zone->vga_init = 64;
  zone->agc_ref = 16384;
  zone->dc_pre_shift = 6;
  zone->dc_dd_shift = 9;
  zone->agc_pre_shift = 14;
  zone->agc_dd_shift = 10;
}

void wrc_fe_cfg_reset_values(wrc_fe_cfg_t *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->pre_words = 20;
  cfg->ta_threshold = 448;
  cfg->ta_hangover = 64;
}

static int64_t shr(int64_t value, int shift) {
  if (shift <= 0) {
    return value;
  }
  if (shift > 62) {
    return value < 0 ? -1 : 0;
  }
  return value >= 0 ? value >> shift : -((-value + (1LL << shift) - 1) >> shift);
}

static int64_t round_shift(int64_t value, int shift) { return shr(value + (1LL << (shift - 1)), shift); }

static int64_t sat(int64_t value, int64_t low, int64_t high) {
  return value < low ? low : value > high ? high : value;
}

wrc_fe_model_t *wrc_fe_new(void) {
  wrc_fe_model_t *m = calloc(1, sizeof(*m));
  if (m) {
    wrc_fe_reset(m);
  }
  return m;
}

void wrc_fe_free(wrc_fe_model_t *m) { free(m); }

void wrc_fe_reset(wrc_fe_model_t *m) {
  int64_t cycle = m->cycle;
  memset(m, 0, sizeof(*m));
  m->cycle = cycle;
  m->g = FE_G_RESET;
  m->vga_code = 64;
  /* codes before the first cycle after reset count as 64 and 0 */
  for (int i = 0; i < FE_RING; i++) {
    m->vga_history[i] = 64;
  }
}

int wrc_fe_state_f(const wrc_fe_model_t *m) { return (int)m->f; }
int wrc_fe_state_g(const wrc_fe_model_t *m) { return (int)m->g; }


void wrc_fe_step(wrc_fe_model_t *m, const wrc_adc_in_t *adc, const wrc_dd_t *dd_in,
                 const wrc_fe_zone_t zone[WRC_ZONES], const wrc_fe_cfg_t *cfg, int reset,
                 wrc_fe_out_t *out) {
  int64_t u = m->cycle;
  memset(out, 0, sizeof(*out));

  /* outputs of this cycle */
  out->vga_code = m->vga_code;
  out->offset_code = m->offset_code;
  out->word = m->out_next;
  out->wb = m->wb_next;
  const fe_word_t *s1 = &m->words[(u - 1) & FE_MASK];
  if (s1->sos) {
    out->sos_pulse = 1;
    out->sos_zone = wrc_sb_zone(s1->fields);
    out->sos_seq = wrc_sb_seq(s1->fields);
  }
  out->evt_adc_gap = s1->emitted && !s1->adc_valid && s1->gate;
  out->ta_hold = m->ta.counter > 0;
  out->evt_ta = out->ta_hold && m->ta.counter_before == 0;

  /* preamble error from the word on the outputs */
  fe_error_t *pre = &m->pre[(u + 2) & FE_MASK];
  memset(pre, 0, sizeof(*pre));
  if (out->word.valid) {
    m->word_index = wrc_sb_flag(out->word.sb, WRC_SB_SOS) ? 0 : (m->word_index < 255 ? m->word_index + 1 : 255);
    int erased = 0;
    for (int i = 0; i < WRC_LANES; i++) {
      erased |= out->word.erase[i];
    }
    const int *fe = out->word.data;
    if (!erased && m->word_index < cfg->pre_words) {
      pre->valid = 1;
      pre->seq = wrc_sb_seq(out->word.sb);
      pre->e_dc = fe[0] + fe[1] + fe[2] + fe[3];
      int64_t power = (int64_t)(fe[0] - fe[2]) * (fe[0] - fe[2]) + (int64_t)(fe[1] - fe[3]) * (fe[1] - fe[3]);
      pre->e_agc = (int64_t)m->agc_ref - power;
    }
  }
  fe_error_t *dd = &m->dd[(u + 2) & FE_MASK];
  memset(dd, 0, sizeof(*dd));
  if (dd_in->valid) {
    dd->valid = 1;
    dd->seq = dd_in->seq & 7;
    dd->e_dc = dd_in->dc_error;
    dd->e_agc = dd_in->agc_error;
  }

  if (reset) {
    wrc_fe_reset(m);
    m->cycle = u + 1;
    return;
  }

  /* s1: marking */
  m->vga_history[u & FE_MASK] = m->vga_code;
  fe_word_t *in = &m->words[u & FE_MASK];
  memset(in, 0, sizeof(*in));
  int64_t now = (u - FE_AFE_LATENCY) & FE_MASK;
  int64_t before = (u - FE_AFE_LATENCY - 1) & FE_MASK;
  in->afe_step = m->vga_history[now] != m->vga_history[before] || m->code_history[now] != m->code_history[before];
  in->gate = adc->read_gate != 0;
  in->sos = in->gate && !m->gate_previous;
  in->eos = !in->gate && m->gate_previous;
  m->gate_previous = in->gate;
  if (in->sos) {
    m->fields = wrc_sb_sector(m->seq_counter, adc->zone, adc->tag);
    m->seq_counter = (m->seq_counter + 1) & 7;
  }
  in->fields = m->fields;
  in->adc_valid = adc->adc_valid != 0;
  in->emitted = in->adc_valid || in->gate || in->eos;
  for (int i = 0; i < WRC_LANES; i++) {
    in->x[i] = in->adc_valid ? adc->adc[i] : 0;
  }

  /* s10: dc correction with corr(u) */
  int64_t f_before = m->f_history[(u - 1) & FE_MASK];
  int code_old = m->code_history[(u - FE_CODE_DELAY) & FE_MASK];
  int64_t corr = round_shift(f_before - 1024 * (int64_t)code_old, 10);
  fe_word_t *w10 = &m->words[(u - 9) & FE_MASK];
  w10->asperity = out->ta_hold;
  wrc_ta_step(&m->ta, u, s1->x, cfg);
  for (int i = 0; i < WRC_LANES; i++) {
    w10->y[i] = w10->adc_valid ? (int)sat(4 * (int64_t)w10->x[i] - corr, -256, 255) : 0;
  }

  /* s12: asymmetry with the current coefficient, s13 register */
  fe_word_t *w12 = &m->words[(u - 12) & FE_MASK];
  memset(&m->out_next, 0, sizeof(m->out_next));
  if (w12->emitted) {
    wrc_word_t *word = &m->out_next;
    word->valid = 1;
    for (int i = 0; i < WRC_LANES; i++) {
      if (w12->adc_valid && !w12->asperity) {
        int64_t y = w12->y[i];
        int64_t p = (int64_t)m->asym * y * y;
        word->data[i] = (int)sat(y + round_shift(p, 15), -128, 127);
      } else {
        word->data[i] = 0;
        word->erase[i] = 1;
      }
    }
    word->sb = w12->fields | ((uint32_t)w12->sos << WRC_SB_SOS) | ((uint32_t)w12->eos << WRC_SB_EOS);
    word->afe_step = w12->afe_step;
  }
  fe_word_t *w11 = &m->words[(u - 11) & FE_MASK];
  int asym_next = m->asym;
  if (w11->sos) {
    asym_next = wrc_signed((uint32_t)zone[wrc_sb_zone(w11->fields)].asym, 8);
  }

  /* loops */
  int64_t f_next = m->f;
  int64_t g_next = m->g;
  memset(&m->wb_next, 0, sizeof(m->wb_next));
  const fe_word_t *w2 = &m->words[(u - 2) & FE_MASK];
  const fe_error_t *pre_due = &m->pre[u & FE_MASK];
  const fe_error_t *dd_due = &m->dd[u & FE_MASK];
  if (w2->sos) {
    const wrc_fe_zone_t *z = &zone[wrc_sb_zone(w2->fields)];
    f_next = 1024 * (int64_t)wrc_signed((uint32_t)z->offset_init, 7) + wrc_signed((uint32_t)z->dc_fine, 16);
    g_next = 1024 * (int64_t)(z->vga_init & 0x7f);
    m->agc_ref = z->agc_ref & 0xffff;
    m->dc_pre_shift = z->dc_pre_shift & 31;
    m->dc_dd_shift = z->dc_dd_shift & 31;
    m->agc_pre_shift = z->agc_pre_shift & 31;
    m->agc_dd_shift = z->agc_dd_shift & 31;
    m->latched_seq = wrc_sb_seq(w2->fields);
    m->open = 1;
  } else if (w2->eos) {
    m->wb_next.valid = 1;
    m->wb_next.seq = m->latched_seq;
    m->wb_next.vga = (int)sat(round_shift(m->g, 10), 0, 127);
    int o = (int)sat(round_shift(m->f, 10), -64, 63);
    m->wb_next.offset = o;
    m->wb_next.dc_fine = (int)sat(m->f - 1024 * (int64_t)o, -32768, 32767);
    m->open = 0;
  } else if (m->open) {
    const fe_error_t *err = NULL;
    int dc_shift = 0;
    int agc_shift = 0;
    if (pre_due->valid && pre_due->seq == m->latched_seq) {
      err = pre_due;
      dc_shift = m->dc_pre_shift;
      agc_shift = m->agc_pre_shift;
    } else if (dd_due->valid && dd_due->seq == m->latched_seq) {
      err = dd_due;
      dc_shift = m->dc_dd_shift;
      agc_shift = m->agc_dd_shift;
    }
    if (err && !out->ta_hold) {
      if (!cfg->dc_freeze) {
        f_next = sat(m->f + shr(err->e_dc * 1024, dc_shift), FE_F_MIN, FE_F_MAX);
      }
      if (!cfg->agc_freeze) {
        g_next = sat(m->g + shr(err->e_agc * 1024, agc_shift), 0, FE_G_MAX);
      }
    }
  }

  /* registers for the next cycle */
  m->code_history[u & FE_MASK] = m->offset_code;
  m->f_history[u & FE_MASK] = m->f;
  m->offset_code = (int)sat(round_shift(m->f, 10), -64, 63);
  m->vga_code = (int)sat(round_shift(m->g, 10), 0, 127);
  m->f = f_next;
  m->g = g_next;
  m->asym = asym_next;
  m->cycle = u + 1;
}
