#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "afe.h"
#include "double_model.h"
#include "noise_model.h"

#define RING 256
#define RING_MASK (RING - 1)
#define MAX_GROUP 5
#define HEAD_BITS 32
#define TAIL_BITS 64
#define SECTOR_QUEUE 64
#define INSTANT_QUEUE 65536
#define ALIGNER_CAP 256
#define FLUSH_SAMPLES 12
#define WINDOW_QUEUE 64
#define WINDOW_BLOCKS 22

typedef struct {
  int valid;
  double data[MAX_GROUP];
  int erase[MAX_GROUP];
  int dec[MAX_GROUP];
  int track[MAX_GROUP];
  int count;
  int sos;
  int eos;
  int seq;
  int zone;
  int tag;
  int afe_step;             /* quantized with new afe codes */
  double g1;
  double g2;
} word_t;

typedef struct {
  double data;
  int erase;
  int dec;
  int seq;
  int tag;
  double g1;
  double g2;
  int first;
  int last;
} entry_t;

/* loop error record of one eq word */
typedef struct {
  int valid;
  int seq;
  double te;
  double dc;
  double agc;
} record_t;

/* learned-frequency record of a sector */
typedef struct {
  int valid;
  double freq;
} tr_record_t;

/* equalizer write-back record of a sector */
typedef struct {
  int valid;
  double taps[WRC_DM_TAPS];
  double g1;
  double g2;
} eq_record_t;

/* what an eq word leaves for its lms update */
typedef struct {
  int valid;
  int seq;
  int eos;
  double sum_taps[WRC_DM_TAPS];
  double sum_g1;
  double sum_g2;
} update_t;

#define EQ_HISTORY 64
#define EQ_MASK (EQ_HISTORY - 1)

struct wrc_dchain {
  wrc_dchain_cfg_t cfg;
  wrc_afe_t afe;
  int64_t cycle;

  /* front end, arrays by absolute cycle */
  int gate_before;
  int seq_counter;
  int cur_seq;
  int cur_zone;
  int cur_tag;
  word_t adc[RING];
  double corr[RING];
  int offset_code[RING];
  int vga_code[RING];
  double f_reg;
  double g_reg;
  int loops_open;
  int loop_seq;
  int out_index;
  int out_seq;
  word_t fe_out[RING];
  int fe_out_index[RING];

  /* timing, arrays by word index */
  word_t fe_word[RING];
  double time0[RING];
  double period[RING];
  int64_t words_in;
  double phi;
  int q;
  int count_n;
  double integ[RING];
  double lei_into[RING];
  double corr_p[RING];
  int mode[RING];
  int track_cycle[RING];
  double y_of[RING][MAX_GROUP];
  int label_of[RING][MAX_GROUP];
  int erase_of[RING][MAX_GROUP];
  int use_of[RING][MAX_GROUP];
  int n_of[RING];
  double h_taken[RING];
  double h_acc;
  int trk_before[RING];
  int open;
  int64_t sos_cycle;
  int64_t load_cycle;
  int64_t refine_cycle;
  int zps_skip;
  int trk_count;
  int timing_seq;
  int gear_kp[2];
  int gear_ki[2];
  int trk_kp[2][2];
  int trk_ki[2][2];
  double est_i[WINDOW_BLOCKS];
  double est_q[WINDOW_BLOCKS];
  uint32_t est_marks;
  int64_t est_first_cycle;
  int est_split;
  int est_marked;
  double est_quiet;
  double est_zc;
  double est_zl;
  double est_slope;
  int est_ok;
  int est_erased;
  int first_read;
  int erased;
  double sg;
  double zone_freq;         /* learned or programmed frequency word, in samples per bit minus one */
  int zone_learned;
  tr_record_t tr_records[8];
  word_t tr_out[RING];

  /* aligner */
  entry_t ring[ALIGNER_CAP];
  int64_t written;
  int64_t read_words;
  int al_state;
  int64_t al_count;
  int al_flush_due;
  int al_seq;
  int al_tag;
  double al_g1;
  double al_g2;
  int64_t al_sector_start;
  entry_t pending[RING][MAX_GROUP + 4];
  int pending_count[RING];
  word_t al_out[RING];

  /* equalizer, positions since the start */
  int64_t eq_pos;
  double x_hist[EQ_HISTORY];
  int x_erase[EQ_HISTORY];
  int x_track[EQ_HISTORY];
  int dec_hist[EQ_HISTORY];
  double last_y;
  double last_level;
  int last_ok;
  double work_taps[WRC_DM_TAPS];
  double work_g1;
  double work_g2;
  double committed_g1;
  double committed_g2;
  int eq_seq;
  double eq_target_sum;
  double zone_taps[WRC_DM_TAPS];
  double zone_g1;
  double zone_g2;
  word_t eq_out[RING];
  record_t records[RING];
  update_t updates[RING];
  eq_record_t eq_records[8];

  /* framer and detector */
  int fr_open;
  int fr_pos;
  uint32_t fr_window;
  int fr_c0;
  int fr_seq;
  int fr_tag;
  double fr_g1;
  double fr_g2;
  int fr_length;
  double *fr_y;
  uint8_t *fr_erase;
  wrc_dchain_sector_t sectors[SECTOR_QUEUE];
  int sector_head;
  int sector_tail;
  wrc_dchain_instant_t *instant;
  int instant_head;
  int instant_tail;
  wrc_dchain_window_t windows[WINDOW_QUEUE];
  int window_head;
  int window_tail;

  /*
   * diagnostics, from the environment: WRC_DM_TRACE lists sector tags to trace cycle by cycle on
   * stderr for WRC_DM_TRACE_CYCLES cycles from the sos, WRC_DM_FIT_LOG logs every first-read fit,
   * WRC_DM_BLOCK_LOG the split m, the quiet sum N and the angle and magnitude of every estimator block
   * (angles and N in turns), and
   * WRC_DM_FIT_ERROR (in %) replaces every fit by the true word plus that error
   */
  int fit_error_set;
  double fit_error;
  int fit_log;
  int block_log;
  int trace_tags[16];
  int trace_count;
  int trace_cycles;
  int trace_on;
  int64_t trace_sos;
  int trace_tag;
  double trace_fit_raw;
  int trace_clamped;
  int trace_offset;         /* instant count minus bit index at the first traced instant */
  int trace_offset_ok;
  int trace_index;

  /* noise statistics in double precision, from the decisions of every earlier sector */
  wrc_dns_t np_stats;
  int np_sectors;
};

static int clampi(int v, int lo, int hi) { return v < lo ? lo : v > hi ? hi : v; }
static double clampd(double v, double lo, double hi) { return v < lo ? lo : v > hi ? hi : v; }
static double wrap_turn(double t) { return t - floor(t + 0.5); }
static double pow2(int e) { return ldexp(1.0, e); }
static int round_code(double v) { return (int)floor(v + 0.5); }

void wrc_dchain_defaults(wrc_dchain_cfg_t *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->vga_init = 64;
  cfg->agc_ref = 16384;
  cfg->dc_pre_shift = 6;
  cfg->dc_dd_shift = 9;
  cfg->agc_pre_shift = 14;
  cfg->agc_dd_shift = 10;
  cfg->pre_words = 20;
  cfg->acq_kp[0] = 6;
  cfg->acq_kp[1] = 7;
  cfg->trk_kp[0][0] = 15;
  cfg->trk_kp[0][1] = 13;
  cfg->trk_kp[1][0] = 10;
  cfg->trk_kp[1][1] = 13;
  cfg->trk_ki[0][0] = 10;
  cfg->trk_ki[0][1] = 18;
  cfg->trk_ki[1][0] = 10;
  cfg->trk_ki[1][1] = 20;
  cfg->zps_skip = 1;
  cfg->fit_en = 1;
  cfg->freq_clamp = 3146;
  cfg->acq_bits = 94;
  cfg->acq_gear = 4;
  cfg->acq_comp = 0;
  cfg->trk_en = 1;
  cfg->trk_gear = 512;
  cfg->al_skip = 64;
  cfg->taps[8] = 1024;
  cfg->g1 = 64;
  cfg->tap_shift = 14;
  cfg->target_shift = 13;
  cfg->primary_mark = 0xA3C59E0Fu;
  cfg->alternate_mark = 0x4D2BF1C6u;
  cfg->primary_threshold = 3;
  cfg->alternate_threshold = 3;
  cfg->search_window = 160;
  cfg->codeword_length = 36864;
  for (int c = 0; c < WRC_DM_PATTERNS; c++) cfg->np_var[c] = 56;
}

wrc_dchain_t *wrc_dchain_new(const wrc_dchain_cfg_t *cfg, double lsb_per_unit) {
  wrc_dchain_t *ch = calloc(1, sizeof(*ch));
  ch->cfg = *cfg;
  wrc_afe_cfg_t afe_cfg;
  wrc_afe_defaults(&afe_cfg);
  afe_cfg.lsb_per_unit = lsb_per_unit;
  wrc_afe_init(&ch->afe, &afe_cfg);
  ch->g_reg = 64.0;
  for (int i = 0; i < RING; i++) ch->vga_code[i] = 64;
  ch->count_n = 255;
  ch->sos_cycle = -1000;
  ch->load_cycle = -1;
  ch->instant = calloc(INSTANT_QUEUE, sizeof(wrc_dchain_instant_t));
  const char *trace = getenv("WRC_DM_TRACE");
  while (trace && *trace && ch->trace_count < 16) {
    char *end;
    ch->trace_tags[ch->trace_count++] = (int)strtol(trace, &end, 10);
    trace = *end == ',' ? end + 1 : NULL;
  }
  const char *trace_cycles = getenv("WRC_DM_TRACE_CYCLES");
  ch->trace_cycles = trace_cycles ? atoi(trace_cycles) : 200;
  const char *fit_error = getenv("WRC_DM_FIT_ERROR");
  ch->fit_error_set = fit_error != NULL;
  ch->fit_error = fit_error ? atof(fit_error) / 100.0 : 0.0;
  ch->fit_log = getenv("WRC_DM_FIT_LOG") != NULL;
  ch->block_log = getenv("WRC_DM_BLOCK_LOG") != NULL;
  for (int j = 0; j < WRC_DM_TAPS; j++) ch->zone_taps[j] = cfg->taps[j];
  ch->zone_g1 = cfg->g1;
  ch->zone_g2 = cfg->g2;
  ch->zone_freq = cfg->freq_init * pow2(-20);
  ch->zone_learned = cfg->freq_learned;
  int length = clampi(cfg->codeword_length, 512, 36864);
  ch->fr_length = length;
  ch->fr_y = calloc((size_t)(length + HEAD_BITS + TAIL_BITS + 8), sizeof(double));
  ch->fr_erase = calloc((size_t)(length + HEAD_BITS + TAIL_BITS + 8), 1);
  return ch;
}

void wrc_dchain_sector_free(wrc_dchain_sector_t *sector) {
  free(sector->llr);
  free(sector->decision);
  sector->llr = NULL;
  sector->decision = NULL;
}

void wrc_dchain_free(wrc_dchain_t *ch) {
  if (!ch) return;
  while (ch->sector_head != ch->sector_tail) {
    wrc_dchain_sector_free(&ch->sectors[ch->sector_head]);
    ch->sector_head = (ch->sector_head + 1) % SECTOR_QUEUE;
  }
  free(ch->instant);
  free(ch->fr_y);
  free(ch->fr_erase);
  free(ch);
}

void wrc_dchain_codes(const wrc_dchain_t *ch, int *vga, int *offset) {
  *vga = ch->vga_code[(ch->cycle - 1) & RING_MASK];
  *offset = ch->offset_code[(ch->cycle - 1) & RING_MASK];
}

void wrc_dchain_zone(const wrc_dchain_t *ch, double taps[WRC_DM_TAPS], double *g1, double *g2) {
  memcpy(taps, ch->zone_taps, sizeof(ch->zone_taps));
  *g1 = ch->zone_g1;
  *g2 = ch->zone_g2;
}

int wrc_dchain_pop_sector(wrc_dchain_t *ch, wrc_dchain_sector_t *out) {
  if (ch->sector_head == ch->sector_tail) return 0;
  *out = ch->sectors[ch->sector_head];
  ch->sector_head = (ch->sector_head + 1) % SECTOR_QUEUE;
  return 1;
}

int wrc_dchain_pop_window(wrc_dchain_t *ch, wrc_dchain_window_t *out) {
  if (ch->window_head == ch->window_tail) return 0;
  *out = ch->windows[ch->window_head];
  ch->window_head = (ch->window_head + 1) % WINDOW_QUEUE;
  return 1;
}

int wrc_dchain_pop_instant(wrc_dchain_t *ch, wrc_dchain_instant_t *out) {
  if (ch->instant_head == ch->instant_tail) return 0;
  *out = ch->instant[ch->instant_head];
  ch->instant_head = (ch->instant_head + 1) % INSTANT_QUEUE;
  return 1;
}

/* front end for the adc word of cycle u and the fe word leaving in u */
static void front_end(wrc_dchain_t *ch, int64_t u, const wrc_channel_cycle_t *in) {
  const wrc_dchain_cfg_t *cfg = &ch->cfg;
  int slot = (int)(u & RING_MASK);

  /* codes of this cycle from the loop state of the previous one */
  ch->offset_code[slot] = clampi(round_code(ch->f_reg), -64, 63);
  ch->vga_code[slot] = clampi(round_code(ch->g_reg), 0, 127);
  int old = u >= 17 ? ch->offset_code[(u - 17) & RING_MASK] : 0;
  ch->corr[slot] = ch->f_reg - old;

  /* code step marker from the codes the afe applies to this word and the one before */
  int codes[4];
  int vga_word;
  int vga_before;
  int offset_word;
  int offset_before;
  wrc_afe_codes_at(&ch->afe, u, &vga_word, &offset_word);
  wrc_afe_codes_at(&ch->afe, u - 1, &vga_before, &offset_before);
  wrc_afe_convert(&ch->afe, u, in->analog, codes);
  wrc_afe_drive(&ch->afe, u, ch->vga_code[slot], ch->offset_code[slot]);

  word_t *w = &ch->adc[slot];
  memset(w, 0, sizeof(*w));
  w->valid = 1;
  w->afe_step = vga_word != vga_before || offset_word != offset_before;
  w->sos = in->gate && !ch->gate_before;
  w->eos = !in->gate && ch->gate_before;
  ch->gate_before = in->gate;
  if (w->sos) {
    ch->cur_seq = ch->seq_counter;
    ch->seq_counter = (ch->seq_counter + 1) & 7;
    ch->cur_tag = in->tag;
    ch->cur_zone = in->zone;
  }
  w->seq = ch->cur_seq;
  w->tag = ch->cur_tag;
  w->zone = ch->cur_zone;
  for (int i = 0; i < 4; i++) w->data[i] = codes[i];
  ch->time0[slot] = in->time[0];
  ch->period[slot] = in->time[1] - in->time[0];

  /* output word c = u - 13, corrected with corr(c + 9) */
  word_t *out = &ch->fe_out[slot];
  memset(out, 0, sizeof(*out));
  if (u >= 13) {
    const word_t *src = &ch->adc[(u - 13) & RING_MASK];
    *out = *src;
    double c9 = ch->corr[(u - 4) & RING_MASK];
    for (int i = 0; i < 4; i++) {
      double y = 4.0 * src->data[i] - c9;
      out->data[i] = y + cfg->asym * y * y / 32768.0;
    }
    if (out->sos) {
      ch->out_index = 0;
      ch->out_seq = out->seq;
    } else if (ch->out_index < 255) {
      ch->out_index++;
    }
    ch->fe_out_index[slot] = ch->out_index;
  }

  /* loop update of cycle u from the S2 word, the fe word of u - 2 and the dd record of u - 2 */
  const word_t *s2 = u >= 2 ? &ch->adc[(u - 2) & RING_MASK] : NULL;
  const word_t *pre = u >= 15 ? &ch->fe_out[(u - 2) & RING_MASK] : NULL;
  const record_t *dd = &ch->records[(u - 2) & RING_MASK];
  double dc_err = dd->dc;
  double agc_err = dd->agc;
  int dd_valid = u >= 2 && dd->valid;

  if (s2 && s2->sos) {
    ch->f_reg = cfg->offset_init + cfg->dc_fine / 1024.0;
    ch->g_reg = cfg->vga_init;
    ch->loop_seq = s2->seq;
    ch->loops_open = 1;
  } else if (s2 && s2->eos) {
    ch->loops_open = 0;
  } else if (!ch->loops_open) {
  } else if (pre && pre->valid && pre->seq == ch->loop_seq &&
             ch->fe_out_index[(u - 2) & RING_MASK] < cfg->pre_words) {
    double e = pre->data[0] + pre->data[1] + pre->data[2] + pre->data[3];
    double d02 = pre->data[0] - pre->data[2];
    double d13 = pre->data[1] - pre->data[3];
    double p = cfg->agc_ref - (d02 * d02 + d13 * d13);
    ch->f_reg += e * pow2(-cfg->dc_pre_shift);
    ch->g_reg += p * pow2(-cfg->agc_pre_shift);
  } else if (dd_valid && dd->seq == ch->loop_seq) {
    ch->f_reg += dc_err * pow2(-cfg->dc_dd_shift);
    ch->g_reg += agc_err * pow2(-cfg->agc_dd_shift);
  }
  ch->f_reg = clampd(ch->f_reg, -128.0, 128.0);
  ch->g_reg = clampd(ch->g_reg, 0.0, 128.0);
}

static double sample_at(const wrc_dchain_t *ch, int64_t pos, int *erase) {
  int64_t word = pos >> 2;
  if (pos < 0 || word < ch->words_in - RING + 4 || word >= ch->words_in) return 0.0;
  const word_t *w = &ch->fe_word[word & RING_MASK];
  *erase |= w->erase[pos & 3];
  return w->data[pos & 3];
}

static double angle(double i, double q) { return atan2(q, i) / (2.0 * M_PI); }

/* the loop error of nco cycle k, in samples (p) and samples per bit (i) */
static void loop_error(wrc_dchain_t *ch, int64_t k, double *lep, double *lei) {
  const wrc_dchain_cfg_t *cfg = &ch->cfg;
  int slot = (int)(k & RING_MASK);
  *lep = 0.0;
  *lei = 0.0;
  if (k < 0) return;
  if (ch->mode[slot] == 1) {
    double e = 0.0;
    int n = ch->n_of[slot];
    int prev_acq = k >= 1 && ch->mode[(k - 1) & RING_MASK] == 1;
    const int prev_slot = (int)((k - 1) & RING_MASK);
    int pn = ch->n_of[prev_slot];
    for (int j = 0; j < n; j++) {
      if (!ch->use_of[slot][j]) continue;
      double y0 = ch->y_of[slot][j];
      int p0 = ch->label_of[slot][j];
      int e0 = ch->erase_of[slot][j];
      double y1;
      int p1;
      int e1;
      if (j == 0) {
        if (!prev_acq || pn == 0) continue;
        y1 = ch->y_of[prev_slot][pn - 1];
        p1 = ch->label_of[prev_slot][pn - 1];
        e1 = ch->erase_of[prev_slot][pn - 1];
      } else {
        y1 = ch->y_of[slot][j - 1];
        p1 = ch->label_of[slot][j - 1];
        e1 = ch->erase_of[slot][j - 1];
      }
      if (e0 || e1) continue;
      e += y0 * p1 - y1 * p0;
    }
    int second = k >= ch->load_cycle + cfg->acq_gear;
    int kp = ch->gear_kp[second];
    int ki = ch->gear_ki[second];
    *lep = kp ? e * pow2(17 - kp - 24) : 0.0;
    *lei = ki ? e * pow2(17 - ki - 28) : 0.0;
  }
}

/* pull-in gear of a first read: its tracking cycles, and the first gear's shifts less these */
#define PULL_CYCLES 128
#define PULL_KP_SHIFT 1
#define PULL_KI_SHIFT 2

/* tracking errors of nco cycle j from the h taken in its step, normalized to the target */
static void tracking_error(wrc_dchain_t *ch, int64_t j, double *lep, double *lei) {
  const wrc_dchain_cfg_t *cfg = &ch->cfg;
  int slot = (int)(j & RING_MASK);
  *lep = 0.0;
  *lei = 0.0;
  if (j < 0 || !ch->track_cycle[slot]) return;
  double n = ch->h_taken[slot] * 65536.0 / ch->sg;
  int second = ch->trk_before[slot] >= cfg->trk_gear;
  const int *kp = ch->trk_kp[second];
  const int *ki = ch->trk_ki[second];
  int sp = kp[1];
  int si = ki[1];
  if (ch->first_read && ch->trk_before[slot] < PULL_CYCLES) {
    kp = ch->trk_kp[0];
    ki = ch->trk_ki[0];
    sp = kp[1] > PULL_KP_SHIFT ? kp[1] - PULL_KP_SHIFT : 0;
    si = ki[1] > PULL_KI_SHIFT ? ki[1] - PULL_KI_SHIFT : 0;
  }
  *lep = kp[0] ? n * kp[0] * pow2(12 - sp - 24) : 0.0;
  *lei = ki[0] ? n * ki[0] * pow2(12 - si - 28) : 0.0;
}

/* a preset replaces I[m]; I[m + 1] was formed from the old value and follows it */
static void preset(wrc_dchain_t *ch, int64_t m, double value) {
  ch->integ[m & RING_MASK] = value;
  ch->integ[(m + 1) & RING_MASK] =
      clampd(value + ch->lei_into[(m + 1) & RING_MASK], -1.0 / 32.0, 1.0 / 32.0);
}

/* one step: fe word arrives, nco of the word 12 earlier */
static void timing_step(wrc_dchain_t *ch, int64_t u, const word_t *in) {
  const wrc_dchain_cfg_t *cfg = &ch->cfg;
  int64_t k = ch->words_in++;
  ch->fe_word[k & RING_MASK] = *in;
  /* adc cycle of this word, for true times */
  int64_t adc_cycle = u - 13;

  /* preamble estimator, ahead of the delay line */
  if (in->sos) {
    ch->sos_cycle = k;
    ch->zps_skip = cfg->zps_skip;
    ch->est_ok = 0;
    ch->est_erased = 0;
  }
  int64_t block = k - ch->sos_cycle - ch->zps_skip;
  if (in->eos && block >= 0 && block < 21) ch->sos_cycle = -1000;
  if (ch->sos_cycle >= 0 && block >= 0 && block < WINDOW_BLOCKS) {
    double x[4];
    for (int i = 0; i < 4; i++) x[i] = in->erase[i] ? 0.0 : in->data[i];
    /* a window with an erased lane leaves the first read without a fit */
    for (int i = 0; i < 4; i++) ch->est_erased |= in->erase[i];
    ch->est_i[block] = x[0] - x[2];
    ch->est_q[block] = x[3] - x[1];
    if (block == 0) {
      ch->est_marks = 0;
      ch->est_first_cycle = adc_cycle;
    }
    if (in->afe_step) ch->est_marks |= 1u << block;
    if (block == WINDOW_BLOCKS - 1) {
      double z[WINDOW_BLOCKS];
      double delta[WINDOW_BLOCKS];
      for (int i = 0; i < WINDOW_BLOCKS; i++) z[i] = angle(ch->est_i[i], ch->est_q[i]);
      delta[0] = 0.0;
      for (int i = 1; i < WINDOW_BLOCKS; i++) delta[i] = wrap_turn(z[i] - z[i - 1]);

      /* last marked block; a mark on block 0 lies before the window */
      int marked = 0;
      for (int i = 1; i < WINDOW_BLOCKS; i++)
        if (ch->est_marks >> i & 1) marked = i;

      /* quiet window: second differences that touch no marked block, unwrapped */
      double quiet = 0.0;
      for (int i = 2; i < WINDOW_BLOCKS; i++)
        if (!(ch->est_marks >> i & 1) && !(ch->est_marks >> (i - 1) & 1)) quiet += fabs(delta[i] - delta[i - 1]);
      int split = quiet < 0.25 ? marked : 0;

      double si = 0.0;
      double sq = 0.0;
      double sib = 0.0;
      double sqb = 0.0;
      for (int i = 0; i < WINDOW_BLOCKS; i++) {
        si += ch->est_i[i];
        sq += ch->est_q[i];
      }
      for (int i = split; i < WINDOW_BLOCKS; i++) {
        sib += ch->est_i[i];
        sqb += ch->est_q[i];
      }

      /* one slope, an offset for each segment, no weight on the difference across the step */
      double slope = 0.0;
      for (int i = 1; i < WINDOW_BLOCKS; i++) {
        int weight = i < split ? i * (split - i) : i == split ? 0 : (i - split) * (WINDOW_BLOCKS - i);
        slope += weight * delta[i];
      }
      int rest = WINDOW_BLOCKS - split;
      double norm = (double)(split * (split * split - 1) + rest * (rest * rest - 1));

      if (ch->block_log) {
        fprintf(stderr, "blocks tag %d m %d n %.4f", in->tag, split, quiet);
        for (int i = 0; i < WINDOW_BLOCKS; i++)
          fprintf(stderr, " %.4f/%.0f", z[i], hypot(ch->est_i[i], ch->est_q[i]));
        fprintf(stderr, "\n");
      }
      ch->est_split = split;
      ch->est_marked = marked;
      ch->est_quiet = quiet;
      ch->est_zc = angle(si, sq);
      ch->est_zl = ch->est_zc;
      /* split window: segment phases weighted by their block counts, which places the mean at block 10.5 */
      if (split > 0) {
        double za = angle(si - sib, sq - sqb);
        double zb = angle(sib, sqb);
        ch->est_zl = za + (double)(WINDOW_BLOCKS - split) / WINDOW_BLOCKS * wrap_turn(zb - za);
      }
      ch->est_slope = 6.0 * slope / norm;
      ch->est_ok = 1;
    }
  }

  /* nco of cycle m */
  int64_t m = k - 24;
  if (m < 0) return;
  int slot = (int)(m & RING_MASK);
  const word_t *wm = &ch->fe_word[slot];
  int64_t adc_m = adc_cycle - 24;

  if (wm->sos) {
    ch->open = 1;
    ch->count_n = 0;
    ch->integ[(m + 2) & RING_MASK] = ch->zone_freq;
    ch->first_read = cfg->fit_en && !ch->zone_learned;
    ch->erased = 0;
    ch->sg = 4096.0 + 2.0 * ch->zone_g1 * ch->zone_g1 + (64.0 - ch->zone_g2) * (64.0 - ch->zone_g2) +
             ch->zone_g2 * ch->zone_g2;
    ch->timing_seq = wm->seq;
    ch->gear_kp[0] = cfg->acq_kp[0];
    ch->gear_kp[1] = cfg->acq_kp[1];
    ch->gear_ki[0] = cfg->acq_ki[0];
    ch->gear_ki[1] = cfg->acq_ki[1];
    memcpy(ch->trk_kp, cfg->trk_kp, sizeof(ch->trk_kp));
    memcpy(ch->trk_ki, cfg->trk_ki, sizeof(ch->trk_ki));
    ch->load_cycle = m + ch->zps_skip + 14;
    ch->trk_count = 0;
    ch->trace_on = 0;
    for (int i = 0; i < ch->trace_count; i++) ch->trace_on |= ch->trace_tags[i] == wm->tag;
    ch->trace_sos = m;
    ch->trace_tag = wm->tag;
    ch->trace_offset_ok = 0;
    ch->trace_index = 0;
  }
  int commit_pending_2 = wm->sos;
  if (ch->open) ch->erased |= wm->erase[0] | wm->erase[1] | wm->erase[2] | wm->erase[3];
  if (wm->eos && ch->open) {
    /* learned frequency, clamped to the window around the programmed word */
    double lo = (cfg->freq_prog - cfg->freq_clamp) * pow2(-20);
    double hi = (cfg->freq_prog + cfg->freq_clamp) * pow2(-20);
    tr_record_t *rec = &ch->tr_records[ch->timing_seq & 7];
    rec->valid = !ch->erased;
    rec->freq = clampd(ch->integ[(m + 1) & RING_MASK], lo, hi);
  }
  if (wm->eos) ch->open = 0;

  int mode = 0;
  if (ch->open) {
    if (m < ch->load_cycle)
      mode = 0;
    else if (ch->count_n < cfg->acq_bits)
      mode = 1;
    else
      mode = 2;
  }
  if (wm->eos) mode = 0;
  /* a first read tracks from its load cycle, beside the acquisition loop */
  int track = mode == 2 || (mode == 1 && ch->first_read);
  ch->trk_before[slot] = ch->trk_count;
  if (track) ch->trk_count++;
  if (!cfg->trk_en) track = 0;
  if (mode == 2 && !cfg->trk_en) mode = 0;
  ch->mode[slot] = mode;
  ch->track_cycle[slot] = track;

  double psi = ch->phi + ch->corr_p[slot];
  int q = ch->q;
  if (ch->open && m == ch->load_cycle && ch->est_ok) {
    /* phase at block 10.5, advanced by 3.5 words to the load cycle */
    double fl = ch->zone_freq;
    double zl = ch->est_zl;
    if (ch->first_read && !ch->est_erased) {
      double lo = (cfg->freq_prog - cfg->freq_clamp) * pow2(-20);
      double hi = (cfg->freq_prog + cfg->freq_clamp) * pow2(-20);
      fl = clampd(-ch->est_slope, lo, hi);
      if (ch->fit_error_set && adc_m >= 0)
        fl = 1.0 / ch->period[adc_m & RING_MASK] - 1.0 + ch->fit_error;
      ch->trace_fit_raw = -ch->est_slope;
      ch->trace_clamped = fl != -ch->est_slope;
      preset(ch, m, fl);
      if (ch->fit_log && adc_m >= 0) {
        double truth = 1.0 / ch->period[adc_m & RING_MASK] - 1.0;
        fprintf(stderr, "fit tag %d true %+.5f%% fit %+.5f%% loaded %+.5f%% error %+.5f%% clamp %d\n",
                wm->tag, 100.0 * truth, 100.0 * ch->trace_fit_raw, 100.0 * fl, 100.0 * (fl - truth),
                ch->trace_clamped);
      }
    }
    double zr = zl - 3.5 * fl;
    double turns = -zr - floor(-zr);
    double v = 4.0 * turns - 0.5;
    psi = (v - floor(v)) * (1.0 + fl);
    q = (int)(((-(int)floor(v)) % 4 + 4) % 4);

    int next = (ch->window_tail + 1) % WINDOW_QUEUE;
    if (next != ch->window_head) {
      wrc_dchain_window_t *rec = &ch->windows[ch->window_tail];
      rec->tag = wm->tag;
      rec->first_cycle = ch->est_first_cycle;
      rec->marks = ch->est_marks;
      rec->split = ch->est_split;
      rec->marked = ch->est_marked;
      rec->quiet = ch->est_quiet;
      rec->first_read = ch->first_read;
      rec->fit_used = ch->first_read && !ch->est_erased;
      rec->fit = -ch->est_slope;
      rec->load_error = 0.0;
      if (adc_m >= 0) {
        double t = ch->time0[adc_m & RING_MASK] + psi * ch->period[adc_m & RING_MASK];
        rec->load_error = t - floor(t + 0.5);
      }
      ch->window_tail = next;
    }
    ch->est_ok = 0;
  }

  double w = 1.0 + ch->integ[slot];
  double x[6];
  for (int j = 0; j < 6; j++) x[j] = psi + j * w;
  int n = 3 + (x[3] < 4.0) + (x[4] < 4.0);

  word_t *tr = &ch->tr_out[(u + 4) & RING_MASK];
  memset(tr, 0, sizeof(*tr));
  tr->valid = 1;
  tr->count = n;
  tr->sos = wm->sos;
  tr->eos = wm->eos;
  tr->seq = wm->seq;
  tr->tag = wm->tag;
  tr->zone = wm->zone;
  ch->n_of[slot] = n;
  for (int j = 0; j < n; j++) {
    double b = floor(x[j]);
    double mu = x[j] - b;
    int64_t base = 4 * m + (int64_t)b;
    int erase = 0;
    double t0 = sample_at(ch, base - 1, &erase);
    double t1 = sample_at(ch, base, &erase);
    double t2 = sample_at(ch, base + 1, &erase);
    double t3 = sample_at(ch, base + 2, &erase);
    double c1 = (-2.0 * t0 - 3.0 * t1 + 6.0 * t2 - t3) / 6.0;
    double c2 = (t0 - 2.0 * t1 + t2) / 2.0;
    double c3 = (-t0 + 3.0 * t1 - 3.0 * t2 + t3) / 6.0;
    double y = t1 + mu * (c1 + mu * (c2 + mu * c3));
    tr->data[j] = y;
    tr->erase[j] = erase;
    tr->track[j] = track || ((mode == 1 || mode == 2) && ch->count_n + j >= cfg->acq_bits && cfg->trk_en);
    ch->y_of[slot][j] = y;
    ch->erase_of[slot][j] = erase;
    ch->label_of[slot][j] = ((q + j) & 3) < 2 ? 1 : -1;
    ch->use_of[slot][j] = ch->count_n + j < cfg->acq_bits;
    if (ch->open && adc_m >= 0) {
      wrc_dchain_instant_t *rec = &ch->instant[ch->instant_tail];
      rec->seq = ch->timing_seq;
      rec->index = ch->count_n + j;
      rec->time = ch->time0[adc_m & RING_MASK] + x[j] * ch->period[adc_m & RING_MASK];
      rec->first_read = ch->first_read;
      int next = (ch->instant_tail + 1) % INSTANT_QUEUE;
      if (next != ch->instant_head) ch->instant_tail = next;
    }
  }
  ch->phi = x[n] - 4.0;
  ch->q = (q + n) & 3;
  ch->count_n = ch->count_n + n > 255 ? 255 : ch->count_n + n;

  /* tracking accumulator taken in the step of cycle m */
  ch->h_taken[slot] = ch->h_acc;
  ch->h_acc = 0.0;

  /* loop filter: acquisition error of cycle m - 5 and tracking error of m - 3 set p[m + 1] and I[m + 2] */
  double lep;
  double lei;
  double tep;
  double tei;
  loop_error(ch, m - 5, &lep, &lei);
  tracking_error(ch, m - 3, &tep, &tei);
  lep += tep;
  lei += tei;
  double comp = 0.0;
  if (m - 5 >= 0 && ch->mode[(m - 5) & RING_MASK] == 1 && cfg->acq_comp) {
    double recent = 0.0;
    for (int i = 1; i <= 4; i++) recent += ch->corr_p[(m - 5 + i) & RING_MASK];
    comp = (ch->corr_p[slot] + recent) * pow2(-cfg->acq_comp);
  }
  ch->corr_p[(m + 1) & RING_MASK] = clampd(lep - comp, -0.5, 0.5);
  ch->lei_into[(m + 2) & RING_MASK] = lei;
  double next_i = ch->integ[(m + 1) & RING_MASK] + lei;
  if (!commit_pending_2) ch->integ[(m + 2) & RING_MASK] = clampd(next_i, -1.0 / 32.0, 1.0 / 32.0);

  /* cycle trace of a listed sector: words in %, phases in samples, errors in T */
  if (ch->trace_on && ch->open && adc_m >= 0 && m - ch->trace_sos < ch->trace_cycles) {
    double per = ch->period[adc_m & RING_MASK];
    double truth = 1.0 / per - 1.0;
    /* acquisition gear 0 or 1, tracking gear 0 (pull-in), 1 or 2, -1 otherwise */
    int gear = -1;
    if (mode == 1) gear = m >= ch->load_cycle + cfg->acq_gear;
    if (mode == 2)
      gear = ch->first_read && ch->trk_before[slot] < PULL_CYCLES ? 0 : 1 + (ch->trk_before[slot] >= cfg->trk_gear);
    fprintf(stderr,
            "trace %d c %lld mode %d gear %d n %d N %d I %+.5f true %+.5f ferr %+.5f fit %+.5f clamp %d p %+.5f"
            " psi %.5f le_p %+.6f le_i %+.3e te_p %+.6f te_i %+.3e |",
            ch->trace_tag, (long long)(m - ch->trace_sos), mode, gear, n, ch->count_n - n,
            100.0 * ch->integ[slot], 100.0 * truth, 100.0 * (ch->integ[slot] - truth), 100.0 * ch->trace_fit_raw,
            ch->trace_clamped, ch->corr_p[slot], psi, lep - tep, lei - tei, tep, tei);
    for (int j = 0; j < n; j++) {
      double t = ch->time0[adc_m & RING_MASK] + x[j] * per;
      double nearest = floor(t + 0.5);
      int index = ch->trace_index + j;
      if (!ch->trace_offset_ok) {
        ch->trace_offset = (int)nearest - index;
        ch->trace_offset_ok = 1;
      }
      fprintf(stderr, " mu %.3f e %+.3f s %d", x[j] - floor(x[j]), t - nearest,
              (int)nearest - index - ch->trace_offset);
    }
    fprintf(stderr, "\n");
    ch->trace_index += n;
  }
}

/* tracking error of the te record of cycle u, added at the end of u */
static void timing_te(wrc_dchain_t *ch, int64_t u) {
  const record_t *r = &ch->records[u & RING_MASK];
  if (r->valid && r->seq == ch->timing_seq) ch->h_acc += r->te;
}

static void ring_write(wrc_dchain_t *ch, int64_t when, const entry_t *entry) {
  int slot = (int)(when & RING_MASK);
  ch->pending[slot][ch->pending_count[slot]++] = *entry;
}

/* closes the aligner's sector with padding after `samples` accepted entries of this write */
static void al_close(wrc_dchain_t *ch, int64_t when, int samples) {
  int64_t entries = ch->al_sector_start;
  int w = (int)(entries % 4);
  int pad = (4 - w) % 4;
  if (pad == 0 && samples == 0) pad = 4;
  entry_t e;
  memset(&e, 0, sizeof(e));
  e.erase = 1;
  e.seq = ch->al_seq;
  e.tag = ch->al_tag;
  e.g1 = ch->al_g1;
  e.g2 = ch->al_g2;
  for (int i = 0; i < pad; i++) {
    e.first = entries == 0 && i == 0;
    e.last = i == pad - 1;
    ring_write(ch, when, &e);
  }
  if (pad == 0) {
    int slot = (int)(when & RING_MASK);
    ch->pending[slot][ch->pending_count[slot] - 1].last = 1;
  }
  ch->al_sector_start = 0;
  ch->al_state = 0;
}

static void al_accept(wrc_dchain_t *ch, int64_t when, const word_t *g, int from, int count) {
  for (int i = from; i < from + count; i++) {
    entry_t e;
    memset(&e, 0, sizeof(e));
    e.data = g->data[i];
    e.erase = g->erase[i];
    e.dec = g->dec[i];
    e.seq = ch->al_seq;
    e.tag = ch->al_tag;
    e.g1 = ch->al_g1;
    e.g2 = ch->al_g2;
    e.first = ch->al_sector_start == 0;
    ch->al_sector_start++;
    ring_write(ch, when, &e);
  }
}

static void aligner(wrc_dchain_t *ch, int64_t t) {
  const wrc_dchain_cfg_t *cfg = &ch->cfg;
  int k_skip = cfg->al_skip < 5 ? 5 : cfg->al_skip;

  /* read before this cycle's writes */
  ch->al_out[(t + 1) & RING_MASK].valid = 0;
  int64_t backlog = ch->written - 4 * ch->read_words;
  if (backlog >= 4) {
    word_t *out = &ch->al_out[(t + 1) & RING_MASK];
    memset(out, 0, sizeof(*out));
    out->valid = 1;
    for (int i = 0; i < 4; i++) {
      const entry_t *e = &ch->ring[(4 * ch->read_words + i) % ALIGNER_CAP];
      out->data[i] = e->data;
      out->erase[i] = e->erase;
      out->dec[i] = e->dec;
      out->g1 = e->g1;
      out->g2 = e->g2;
      out->sos |= e->first;
      out->eos |= e->last;
      out->seq = e->seq;
      out->tag = e->tag;
    }
    ch->read_words++;
  }

  /* writes of the group from two cycles ago */
  int slot = (int)(t & RING_MASK);
  for (int i = 0; i < ch->pending_count[slot]; i++)
    ch->ring[(ch->written++) % ALIGNER_CAP] = ch->pending[slot][i];
  ch->pending_count[slot] = 0;

  word_t *g = &ch->eq_out[t & RING_MASK];
  if (!g->valid) return;
  int64_t when = t + 2;
  if (g->sos) {
    if (ch->al_state != 0) al_close(ch, when, 0);
    ch->al_state = 1;
    ch->al_count = 0;
    ch->al_seq = g->seq;
    ch->al_tag = g->tag;
    ch->al_g1 = g->g1;
    ch->al_g2 = g->g2;
    ch->al_sector_start = 0;
  }
  if (g->eos && ch->al_state == 1 && !g->sos) {
    if (ch->al_count <= k_skip) {
      entry_t e;
      memset(&e, 0, sizeof(e));
      e.erase = 1;
      e.seq = ch->al_seq;
      e.tag = ch->al_tag;
      e.g1 = ch->al_g1;
      e.g2 = ch->al_g2;
      for (int i = 0; i < 4; i++) {
        e.first = i == 0;
        e.last = i == 3;
        ring_write(ch, when, &e);
      }
      ch->al_state = 0;
    } else {
      ch->al_state = 2;
      ch->al_flush_due = FLUSH_SAMPLES;
    }
  }
  if (ch->al_state == 2) {
    int take = g->count < ch->al_flush_due ? g->count : ch->al_flush_due;
    al_accept(ch, when, g, 0, take);
    ch->al_flush_due -= take;
    if (ch->al_flush_due == 0) al_close(ch, when, take);
  } else if (ch->al_state == 1) {
    int from = 0;
    while (from < g->count && ch->al_count + from < k_skip) from++;
    al_accept(ch, when, g, from, g->count - from);
  }
  ch->al_count += g->count;
}

static double sgn(double v) { return v > 0.0 ? 1.0 : v < 0.0 ? -1.0 : 0.0; }

/* the lms update of the word of cycle t - 9, then the commit of this cycle's word */
static void eq_update(wrc_dchain_t *ch, int64_t t, const word_t *in) {
  const wrc_dchain_cfg_t *cfg = &ch->cfg;
  update_t *due = &ch->updates[(t - 9) & RING_MASK];
  int commit = in->valid && in->sos;
  if (t >= 9 && due->valid) {
    int same = due->seq == ch->eq_seq;
    if (!commit && same) {
      if (cfg->adapt_taps) {
        /* every adapted tap leaks towards zero by the step */
        for (int j = 0; j < WRC_DM_TAPS; j++) {
          if (j >= 7 && j <= 9) continue;
          ch->work_taps[j] -= (due->sum_taps[j] + ch->work_taps[j]) * pow2(-cfg->tap_shift);
        }
      }
      if (cfg->adapt_target) {
        /* the target moves along g1 - g2 and keeps g1 + g2 */
        ch->work_g1 += (due->sum_g1 - due->sum_g2) * pow2(-cfg->target_shift - 1);
        ch->work_g2 = ch->eq_target_sum - ch->work_g1;
      }
    }
    if (due->eos && same && !commit) {
      eq_record_t *r = &ch->eq_records[due->seq & 7];
      r->valid = 1;
      memcpy(r->taps, ch->work_taps, sizeof(r->taps));
      r->g1 = ch->work_g1;
      r->g2 = ch->work_g2;
    }
  }
  due->valid = 0;
  if (commit) {
    for (int j = 0; j < WRC_DM_TAPS; j++) ch->work_taps[j] = ch->zone_taps[j];
    ch->eq_target_sum = ch->zone_g1 + ch->zone_g2;
    ch->work_g1 = ch->zone_g1;
    ch->work_g2 = ch->zone_g2;
    ch->committed_g1 = ch->zone_g1;
    ch->committed_g2 = ch->zone_g2;
    ch->eq_seq = in->seq;
  }
}

/* the tr word of cycle t: eq word in t + 6, records in t + 8, update at the end of t + 9 */
static void equalizer(wrc_dchain_t *ch, int64_t t) {
  word_t *in = &ch->tr_out[t & RING_MASK];
  word_t *out = &ch->eq_out[(t + 6) & RING_MASK];
  record_t *rec = &ch->records[(t + 8) & RING_MASK];
  update_t *up = &ch->updates[t & RING_MASK];
  memset(out, 0, sizeof(*out));
  memset(rec, 0, sizeof(*rec));
  memset(up, 0, sizeof(*up));
  eq_update(ch, t, in);
  if (!in->valid) return;
  in->valid = 0;
  *out = *in;
  out->valid = 1;
  out->g1 = ch->committed_g1;
  out->g2 = ch->committed_g2;
  rec->valid = 1;
  rec->seq = in->seq;
  up->valid = 1;
  up->seq = in->seq;
  up->eos = in->eos;
  double g1 = ch->work_g1;
  double g2 = ch->work_g2;
  for (int i = 0; i < in->count; i++) {
    int64_t n = ch->eq_pos++;
    ch->x_hist[n & EQ_MASK] = in->erase[i] ? 0.0 : in->data[i];
    ch->x_erase[n & EQ_MASK] = in->erase[i];
    ch->x_track[n & EQ_MASK] = in->track[i];
    int64_t p = n - 8;
    double span[WRC_DM_TAPS];
    double y = 0.0;
    for (int j = 0; j < WRC_DM_TAPS; j++) {
      span[j] = ch->x_hist[(p + 8 - j) & EQ_MASK];
      y += ch->work_taps[j] / 1024.0 * span[j];
    }
    int erased = ch->x_erase[p & EQ_MASK];
    int d1 = ch->dec_hist[(p - 1) & EQ_MASK];
    int d2 = ch->dec_hist[(p - 2) & EQ_MASK];
    int a1 = 2 * d1 - 1;
    int a2 = 2 * d2 - 1;
    int d = !erased && 2.0 * y - a1 * g1 - a2 * g2 >= 0.0;
    ch->dec_hist[p & EQ_MASK] = d;
    out->data[i] = erased ? 0.0 : y;
    out->erase[i] = erased;
    out->dec[i] = d;

    double level = 64.0 * (2 * d - 1) + g1 * a1 + g2 * a2;
    double diff = 2.0 * y - level;
    int ok = ch->x_track[p & EQ_MASK];
    for (int64_t q = p - 7; q <= p + 8; q++) ok = ok && !ch->x_erase[q & EQ_MASK];
    if (ok) {
      rec->dc += diff;
      rec->agc -= sgn(level) * diff;
      double u = sgn(diff);
      for (int j = 0; j < WRC_DM_TAPS; j++) up->sum_taps[j] += u * span[j];
      up->sum_g1 += u * a1;
      up->sum_g2 += u * a2;
    }
    if (ok && ch->last_ok) rec->te += y * ch->last_level - ch->last_y * level;
    ch->last_y = y;
    ch->last_level = level;
    ch->last_ok = ok;
  }
}

static void decode_sector(wrc_dchain_t *ch, int last_bit) {
  const wrc_dchain_cfg_t *cfg = &ch->cfg;
  int length = ch->fr_length;
  int next = (ch->sector_tail + 1) % SECTOR_QUEUE;
  if (next == ch->sector_head) return;
  wrc_dchain_sector_t *out = &ch->sectors[ch->sector_tail];
  memset(out, 0, sizeof(*out));
  out->tag = ch->fr_tag;
  out->seq = ch->fr_seq;
  out->length = length;
  out->aborted = last_bit < length + TAIL_BITS - 1;
  out->llr = calloc((size_t)length, sizeof(double));
  out->decision = calloc((size_t)length, 1);
  for (int b = last_bit + 1; b < length + TAIL_BITS; b++) ch->fr_erase[b + HEAD_BITS] = 1;
  wrc_dsova_cfg_t det;
  wrc_dsova_default(&det, ch->fr_g1 / 64.0, ch->fr_g2 / 64.0, 128.0);
  for (int c = 0; c < WRC_DM_PATTERNS; c++) {
    det.p1[c] = cfg->np_p1[c] / 256.0;
    det.p2[c] = cfg->np_p2[c] / 256.0;
    det.variance[c] = pow(2.0, cfg->np_var[c] / 8.0);
  }
  if (cfg->np_adapt && ch->np_sectors > 0) {
    wrc_dns_result_t np;
    wrc_dns_solve(&ch->np_stats, &np);
    for (int c = 0; c < WRC_DM_PATTERNS; c++) {
      det.p1[c] = np.p1[c];
      det.p2[c] = np.p2[c];
      det.variance[c] = np.variance[c] > 1.0 ? np.variance[c] : 1.0;
    }
  }
  wrc_dsova_codeword(&det, ch->fr_y + HEAD_BITS, ch->fr_erase + HEAD_BITS, NULL, length,
                     (int)(cfg->alternate_mark & 15), out->llr, out->decision);
  if (cfg->np_adapt && !out->aborted) {
    uint8_t *bits = malloc((size_t)length + 4);
    for (int b = 0; b < 4; b++) bits[3 - b] = (uint8_t)((cfg->alternate_mark >> b) & 1);
    memcpy(bits + 4, out->decision, (size_t)length);
    wrc_dns_add(&ch->np_stats, ch->fr_y + HEAD_BITS, ch->fr_erase + HEAD_BITS, bits + 4, 0, length, ch->fr_g1,
                ch->fr_g2);
    ch->np_sectors++;
    free(bits);
  }
  ch->sector_tail = next;

  /* a sector found without abort writes its working set back to the zone */
  eq_record_t *r = &ch->eq_records[ch->fr_seq & 7];
  if (!out->aborted && r->valid && cfg->wb_eq) {
    memcpy(ch->zone_taps, r->taps, sizeof(ch->zone_taps));
    ch->zone_g1 = r->g1;
    ch->zone_g2 = r->g2;
  }
  r->valid = 0;
  tr_record_t *t = &ch->tr_records[ch->fr_seq & 7];
  if (!out->aborted && t->valid && cfg->wb_tr) {
    ch->zone_freq = t->freq;
    ch->zone_learned = 1;
  }
  t->valid = 0;
}

static void framer(wrc_dchain_t *ch, int64_t t) {
  const wrc_dchain_cfg_t *cfg = &ch->cfg;
  const word_t *w = &ch->al_out[t & RING_MASK];
  if (!w->valid) return;
  int length = ch->fr_length;
  int window = cfg->search_window < 32 ? 32 : cfg->search_window;
  if (w->sos) {
    ch->fr_open = 1;
    ch->fr_pos = 0;
    ch->fr_window = 0;
    ch->fr_c0 = -1;
    ch->fr_seq = w->seq;
    ch->fr_tag = w->tag;
    ch->fr_g1 = w->g1;
    ch->fr_g2 = w->g2;
    for (int b = 0; b < length + HEAD_BITS + TAIL_BITS; b++) ch->fr_erase[b] = 1;
  }
  if (!ch->fr_open) return;
  for (int i = 0; i < 4; i++) {
    int p = ch->fr_pos++;
    ch->fr_window = ch->fr_window << 1 | (uint32_t)w->dec[i];
    if (ch->fr_c0 < 0 && p >= 31 && p <= window - 1) {
      int primary = __builtin_popcount(ch->fr_window ^ cfg->primary_mark) <= cfg->primary_threshold;
      int alternate =
          __builtin_popcount(ch->fr_window ^ cfg->alternate_mark) <= cfg->alternate_threshold;
      if (primary)
        ch->fr_c0 = p + 33;
      else if (alternate)
        ch->fr_c0 = p + 1;
    }
    if (ch->fr_c0 >= 0) {
      int b = p - ch->fr_c0;
      if (b >= -HEAD_BITS && b < length + TAIL_BITS) {
        ch->fr_y[b + HEAD_BITS] = w->data[i];
        ch->fr_erase[b + HEAD_BITS] = (uint8_t)w->erase[i];
      }
      if (b == length + TAIL_BITS - 1) {
        decode_sector(ch, b);
        ch->fr_open = 0;
        return;
      }
    }
  }
  if (w->eos) {
    int last = ch->fr_pos - 1 - ch->fr_c0;
    if (ch->fr_c0 >= 0 && last >= 0) decode_sector(ch, last);
    ch->fr_open = 0;
  }
}

void wrc_dchain_cycle(wrc_dchain_t *ch, const wrc_channel_cycle_t *in) {
  int64_t u = ch->cycle;
  front_end(ch, u, in);
  if (u >= 13) timing_step(ch, u, &ch->fe_out[u & RING_MASK]);
  timing_te(ch, u);
  equalizer(ch, u);
  aligner(ch, u);
  framer(ch, u);
  ch->cycle++;
}
