#include <stdlib.h>
#include <string.h>

#include "wrc_model.h"

#define FR_RESULTS 8

typedef struct {
  int active;
  int searching;
  int found;
  int done;
  uint32_t sb;
  uint64_t target;
  wrc_fr_cfg_t cfg;
  int length;
  int window;
  int received;             /* positions received */
  int c0;
  int next_word;            /* next fr word to queue */
  int8_t *data;
  uint8_t *dec;
  int alloc;
} fr_sector_t;

typedef struct {
  wrc_word_t word;
  int64_t ready;
} fr_pending_t;

typedef struct {
  int64_t cycle;
  int seq;
  int code;
  int alternate;            /* alternate event only */
} fr_result_t;

struct wrc_fr_model {
  fr_sector_t sector;
  fr_pending_t *queue;
  int queue_head;
  int queue_count;
  int queue_alloc;
  fr_result_t results[FR_RESULTS];
  int result_count;
  int64_t cycle;
  int64_t last_out;
  int last_c0;
  int last_seq;
};

void wrc_fr_cfg_reset_values(wrc_fr_cfg_t *cfg) {
  cfg->primary_mark = 0xA3C59E0Fu;
  cfg->alternate_mark = 0x4D2BF1C6u;
  cfg->primary_threshold = 3;
  cfg->alternate_threshold = 3;
  cfg->search_window = 160;
  cfg->codeword_length = 36864;
}

int wrc_fr_codeword_length(int programmed) {
  if (programmed < WRC_CW_MIN) {
    return WRC_CW_MIN;
  }
  return programmed > WRC_CW_MAX ? WRC_CW_MAX : programmed;
}

wrc_fr_model_t *wrc_fr_new(void) {
  wrc_fr_model_t *m = calloc(1, sizeof(*m));
  if (m) {
    wrc_fr_reset(m);
  }
  return m;
}

void wrc_fr_free(wrc_fr_model_t *m) {
  if (!m) {
    return;
  }
  free(m->sector.data);
  free(m->sector.dec);
  free(m->queue);
  free(m);
}

void wrc_fr_reset(wrc_fr_model_t *m) {
  int8_t *data = m->sector.data;
  uint8_t *dec = m->sector.dec;
  int alloc = m->sector.alloc;
  fr_pending_t *queue = m->queue;
  int queue_alloc = m->queue_alloc;
  memset(m, 0, sizeof(*m));
  m->sector.data = data;
  m->sector.dec = dec;
  m->sector.alloc = alloc;
  m->queue = queue;
  m->queue_alloc = queue_alloc;
  m->last_out = -1;
  m->last_c0 = -1;
}

static void push_result(wrc_fr_model_t *m, int seq, int code, int alternate) {
  if (m->result_count < FR_RESULTS) {
    fr_result_t *r = &m->results[m->result_count++];
    r->cycle = m->cycle + WRC_FR_RESULT_LATENCY;
    r->seq = seq;
    r->code = code;
    r->alternate = alternate;
  }
}

static void push_word(wrc_fr_model_t *m, const wrc_word_t *word) {
  if (m->queue_count == m->queue_alloc) {
    int alloc = m->queue_alloc ? 2 * m->queue_alloc : 64;
    fr_pending_t *grown = malloc((size_t)alloc * sizeof(*grown));
    for (int i = 0; i < m->queue_count; i++) {
      grown[i] = m->queue[(m->queue_head + i) % m->queue_alloc];
    }
    free(m->queue);
    m->queue = grown;
    m->queue_alloc = alloc;
    m->queue_head = 0;
  }
  fr_pending_t *slot = &m->queue[(m->queue_head + m->queue_count) % m->queue_alloc];
  slot->word = *word;
  slot->ready = m->cycle + WRC_FR_LATENCY;
  m->queue_count++;
}

static int distance(uint32_t mark, const uint8_t *dec, int p) {
  int count = 0;
  for (int j = 0; j < WRC_MARK_W; j++) {
    count += (int)((mark >> j) & 1) != dec[p - j];
  }
  return count;
}

/* fr word k of the sector, last bit e */
static void build_word(const fr_sector_t *s, int k, int e, int aborted, wrc_word_t *word) {
  int last_word = 8 + e / 4;
  memset(word, 0, sizeof(*word));
  word->valid = 1;
  for (int i = 0; i < WRC_LANES; i++) {
    int bit = 4 * k - 32 + i;
    word->data[i] = bit <= e ? s->data[s->c0 + bit] : WRC_ERASED;
  }
  uint32_t sb = s->sb & ((((1u << WRC_SEQ_W) - 1) << WRC_SB_SEQ_LSB) |
                         (((1u << WRC_ZONE_W) - 1) << WRC_SB_ZONE_LSB) |
                         (((1u << WRC_TAG_W) - 1) << WRC_SB_TAG_LSB));
  if (k == 0) {
    sb |= 1u << WRC_SB_SOS;
  }
  if (k < 8) {
    sb |= 1u << WRC_SB_HEAD;
  }
  if (k == 8) {
    sb |= 1u << WRC_SB_CWS;
  }
  int cwe_bit = (aborted && e < s->length - 1) ? e : s->length - 1;
  if (k == (cwe_bit + 32) / 4) {
    sb |= 1u << WRC_SB_CWE;
    sb |= (uint32_t)(cwe_bit & 3) << WRC_SB_LAST_LSB;
  }
  if (4 * k - 32 >= s->length) {
    sb |= 1u << WRC_SB_TAIL;
  }
  if (k == last_word) {
    sb |= 1u << WRC_SB_EOS;
    if (aborted) {
      sb |= 1u << WRC_SB_ABORT;
    }
  }
  word->sb = sb;
  word->desc = (s->target & 0xffff) | ((uint64_t)(s->length & 0xffff) << WRC_DESC_CWLEN_LSB) |
               ((uint64_t)(s->cfg.alternate_mark & 0xf) << WRC_DESC_STATE_LSB);
}

/* queue the words whose highest bit has arrived */
static void queue_complete(wrc_fr_model_t *m, int e, int aborted) {
  fr_sector_t *s = &m->sector;
  int last_word = 8 + e / 4;
  int newest = s->received - 1;
  while (s->next_word <= last_word) {
    int highest = 4 * s->next_word - 29;
    if (highest > e) {
      highest = e;
    }
    if (highest < 0) {
      highest = 0;
    }
    if (s->c0 + highest > newest) {
      break;
    }
    wrc_word_t word;
    build_word(s, s->next_word, e, aborted, &word);
    push_word(m, &word);
    s->next_word++;
  }
}

static void take_word(wrc_fr_model_t *m, const wrc_word_t *eq, const wrc_fr_cfg_t *cfg) {
  fr_sector_t *s = &m->sector;
  int sos = wrc_sb_flag(eq->sb, WRC_SB_SOS);
  int eos = wrc_sb_flag(eq->sb, WRC_SB_EOS);

  if (sos) {
    s->active = 1;
    s->searching = 1;
    s->found = 0;
    s->done = 0;
    s->sb = eq->sb;
    s->target = eq->desc & 0xffff;
    s->cfg = *cfg;
    s->length = wrc_fr_codeword_length(cfg->codeword_length);
    s->window = cfg->search_window < 32 ? 32 : cfg->search_window;
    s->received = 0;
    s->next_word = 0;
  }
  if (!s->active) {
    return;
  }
  int seq = wrc_sb_seq(s->sb);

  if (s->received + WRC_LANES > s->alloc) {
    int alloc = s->alloc ? 2 * s->alloc : 4096;
    s->data = realloc(s->data, (size_t)alloc);
    s->dec = realloc(s->dec, (size_t)alloc);
    s->alloc = alloc;
  }
  int first = s->received;
  for (int i = 0; i < WRC_LANES; i++) {
    s->data[first + i] = (int8_t)eq->data[i];
    s->dec[first + i] = (uint8_t)(eq->dec[i] & 1);
  }
  s->received += WRC_LANES;
  int newest = s->received - 1;

  if (s->done) {
    if (eos) {
      s->active = 0;
    }
    return;
  }

  if (s->searching) {
    for (int i = 0; i < WRC_LANES; i++) {
      int p = first + i;
      if (p < WRC_MARK_W - 1) {
        continue;
      }
      if (p > s->window - 1) {
        break;
      }
      int primary = distance(s->cfg.primary_mark, s->dec, p) <= s->cfg.primary_threshold;
      int alternate = distance(s->cfg.alternate_mark, s->dec, p) <= s->cfg.alternate_threshold;
      if (primary || alternate) {
        s->searching = 0;
        s->found = 1;
        s->c0 = primary ? p + 33 : p + 1;
        m->last_c0 = s->c0;
        m->last_seq = wrc_sb_seq(s->sb);
        if (!primary) {
          push_result(m, seq, -1, 1);
        }
        break;
      }
    }
    if (s->searching && first <= s->window - 1 && s->window - 1 <= newest) {
      s->searching = 0;
      s->done = 1;
      push_result(m, seq, WRC_RES_MISS, 0);
    } else if (s->searching && eos) {
      s->searching = 0;
      s->done = 1;
      push_result(m, seq, WRC_RES_ABORT_EARLY, 0);
    }
  }

  if (s->found && !s->done) {
    int full = s->length + WRC_TAIL_BITS - 1;
    if (newest >= s->c0 + full) {
      queue_complete(m, full, 0);
      s->done = 1;
      push_result(m, seq, WRC_RES_HIT, 0);
    } else if (eos) {
      if (newest < s->c0) {
        push_result(m, seq, WRC_RES_ABORT_EARLY, 0);
      } else {
        queue_complete(m, newest - s->c0, 1);
        push_result(m, seq, WRC_RES_ABORT, 0);
      }
      s->done = 1;
    } else {
      queue_complete(m, full, 0);
    }
  }
  if (eos) {
    s->active = 0;
  }
}

void wrc_fr_step(wrc_fr_model_t *m, const wrc_word_t *eq, const wrc_fr_cfg_t *cfg, wrc_fr_out_t *out) {
  memset(out, 0, sizeof(*out));

  /* outputs of this cycle come from earlier inputs only */
  if (m->queue_count > 0) {
    fr_pending_t *head = &m->queue[m->queue_head];
    if (head->ready <= m->cycle && m->cycle > m->last_out) {
      out->word = head->word;
      m->queue_head = (m->queue_head + 1) % m->queue_alloc;
      m->queue_count--;
      m->last_out = m->cycle;
    }
  }
  for (int i = 0; i < m->result_count; i++) {
    if (m->results[i].cycle == m->cycle) {
      if (m->results[i].alternate) {
        out->evt_alternate = 1;
      } else {
        out->res_valid = 1;
        out->res_seq = m->results[i].seq;
        out->res_code = m->results[i].code;
        out->evt_sync_miss = m->results[i].code == WRC_RES_MISS;
        out->evt_abort = m->results[i].code == WRC_RES_ABORT;
        out->evt_abort_early = m->results[i].code == WRC_RES_ABORT_EARLY;
      }
    }
  }
  int kept = 0;
  for (int i = 0; i < m->result_count; i++) {
    if (m->results[i].cycle > m->cycle) {
      m->results[kept++] = m->results[i];
    }
  }
  m->result_count = kept;

  if (eq->valid) {
    take_word(m, eq, cfg);
  }
  m->cycle++;
}

int wrc_fr_last_start(const wrc_fr_model_t *m, int *seq) {
  *seq = m->last_seq;
  return m->last_c0;
}

int wrc_fr_sos_due(const wrc_fr_model_t *m, int *tag) {
  int64_t out = m->cycle > m->last_out ? m->cycle : m->last_out + 1;
  for (int i = 0; i < m->queue_count; i++) {
    const fr_pending_t *pending = &m->queue[(m->queue_head + i) % m->queue_alloc];
    if (pending->ready > out) {
      out = pending->ready;
    }
    if (wrc_sb_flag(pending->word.sb, WRC_SB_SOS)) {
      *tag = wrc_sb_tag(pending->word.sb);
      return (int)(out - m->cycle);
    }
    out++;
  }
  return -1;
}
