#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "wrc_model.h"

enum { AL_IDLE, AL_ACTIVE, AL_FLUSH };

typedef struct {
  int present;
  int closing;
  int sector;
  uint32_t fields;
  uint64_t desc;
  int count;
  int data[WRC_TR_LANES];
  int dec[WRC_TR_LANES];
} al_request_t;

typedef struct {
  int data;
  int dec;
  int first;
  int last;
  uint32_t fields;
  uint64_t desc;
} al_entry_t;

struct wrc_al_model {
  int state;
  int sector;
  uint32_t fields;
  uint64_t desc;
  int seen;                 /* sector samples before the current group */
  int flush_due;

  wrc_word_t group;
  al_request_t request[1];
  int64_t cycle;

  al_entry_t ring[WRC_AL_CAP];
  int64_t written;
  int64_t words_read;
  int write_sector;
  int write_entries;        /* entries of write_sector in the ring so far */

  wrc_word_t read_word;
  int overflow_pulse;
};

static const uint32_t FIELD_MASK = (((1u << WRC_SEQ_W) - 1) << WRC_SB_SEQ_LSB) |
                                   (((1u << WRC_ZONE_W) - 1) << WRC_SB_ZONE_LSB) |
                                   (((1u << WRC_TAG_W) - 1) << WRC_SB_TAG_LSB);

wrc_al_model_t *wrc_al_new(void) {
  wrc_al_model_t *m = malloc(sizeof(*m));
  if (m) {
    wrc_al_reset(m);
  }
  return m;
}

void wrc_al_free(wrc_al_model_t *m) { free(m); }

void wrc_al_reset(wrc_al_model_t *m) {
  int64_t cycle = m->cycle;
  memset(m, 0, sizeof(*m));
  m->cycle = cycle;
  m->write_sector = -1;
  m->sector = -1;
}

int wrc_al_backlog(const wrc_al_model_t *m) { return (int)(m->written - 4 * m->words_read); }

static void put_entry(wrc_al_model_t *m, int data, int dec, const al_request_t *req) {
  al_entry_t *entry = &m->ring[m->written % WRC_AL_CAP];
  entry->data = data;
  entry->dec = dec;
  entry->first = m->write_entries == 0;
  entry->last = 0;
  entry->fields = req->fields;
  entry->desc = req->desc;
  m->written++;
  m->write_entries++;
}

static void do_write(wrc_al_model_t *m, const al_request_t *req, int occupancy) {
  if (req->sector != m->write_sector) {
    m->write_sector = req->sector;
    m->write_entries = 0;
  }
  if (!req->closing) {
    if (req->count == 0) {
      return;
    }
    if (occupancy + req->count > WRC_AL_CAP - 8) {
      m->overflow_pulse = 1;
      return;
    }
    for (int i = 0; i < req->count; i++) {
      put_entry(m, req->data[i], req->dec[i], req);
    }
    return;
  }

  for (int i = 0; i < req->count; i++) {
    put_entry(m, req->data[i], req->dec[i], req);
  }
  int padding = (4 - m->write_entries % 4) % 4;
  if (padding == 0 && req->count == 0) {
    padding = 4;
  }
  for (int i = 0; i < padding; i++) {
    put_entry(m, WRC_ERASED, 0, req);
  }
  m->ring[(m->written - 1) % WRC_AL_CAP].last = 1;
  m->write_sector = -1;
}

static void take_group(wrc_al_model_t *m, const wrc_word_t *eq, int skip, al_request_t *req) {
  memset(req, 0, sizeof(*req));
  if (!eq->valid) {
    return;
  }
  int count = eq->count;
  if (count < 0) {
    count = 0;
  }
  if (count > WRC_TR_LANES) {
    count = WRC_TR_LANES;
  }
  int keep = skip < WRC_AL_MIN_SKIP ? WRC_AL_MIN_SKIP : skip;
  int sos = wrc_sb_flag(eq->sb, WRC_SB_SOS);
  int eos = wrc_sb_flag(eq->sb, WRC_SB_EOS);

  if (sos) {
    if (m->state != AL_IDLE) {
      req->present = 1;
      req->closing = 1;
      req->sector = m->sector;
      req->fields = m->fields;
      req->desc = m->desc;
    }
    m->state = AL_ACTIVE;
    m->sector++;
    m->fields = eq->sb & FIELD_MASK;
    m->desc = eq->desc & 0xffff;
    m->seen = count;
    return;
  }

  req->sector = m->sector;
  req->fields = m->fields;
  req->desc = m->desc;
  if (eos && m->state == AL_ACTIVE) {
    if (m->seen <= keep) {
      req->present = 1;
      req->closing = 1;
      m->state = AL_IDLE;
      m->seen += count;
      return;
    }
    m->state = AL_FLUSH;
    m->flush_due = WRC_AL_FLUSH;
  }
  if (m->state == AL_FLUSH) {
    int take = count < m->flush_due ? count : m->flush_due;
    req->present = 1;
    for (int i = 0; i < take; i++) {
      req->data[i] = eq->data[i];
      req->dec[i] = eq->dec[i] & 1;
    }
    req->count = take;
    m->flush_due -= take;
    if (m->flush_due == 0) {
      req->closing = 1;
      m->state = AL_IDLE;
    }
    m->seen += count;
    return;
  }
  if (m->state == AL_ACTIVE) {
    req->present = 1;
    for (int i = 0; i < count; i++) {
      if (m->seen + i >= keep) {
        req->data[req->count] = eq->data[i];
        req->dec[req->count] = eq->dec[i] & 1;
        req->count++;
      }
    }
    m->seen += count;
  }
}

void wrc_al_step(wrc_al_model_t *m, const wrc_word_t *eq, int skip, wrc_al_out_t *out) {
  memset(out, 0, sizeof(*out));
  out->word = m->read_word;
  out->evt_overflow = m->overflow_pulse;
  m->overflow_pulse = 0;

  int occupancy = wrc_al_backlog(m);

  /* the write of the group from two cycles ago */
  al_request_t *due = &m->request[0];
  if (due->present) {
    do_write(m, due, occupancy);
  }

  memset(&m->read_word, 0, sizeof(m->read_word));
  if (occupancy >= 4) {
    wrc_word_t *word = &m->read_word;
    word->valid = 1;
    int64_t base = 4 * m->words_read;
    uint32_t sb = 0;
    for (int i = 0; i < WRC_LANES; i++) {
      const al_entry_t *entry = &m->ring[(base + i) % WRC_AL_CAP];
      word->data[i] = entry->data;
      word->dec[i] = entry->dec;
      word->erase[i] = entry->data == WRC_ERASED;
      word->desc = entry->desc;
      sb = entry->fields;
      if (entry->first) {
        word->sb |= 1u << WRC_SB_SOS;
      }
      if (entry->last) {
        word->sb |= 1u << WRC_SB_EOS;
      }
    }
    word->sb |= sb;
    m->words_read++;
  }

  /* the group of the previous cycle meets the skip of this one */
  memset(&m->request[0], 0, sizeof(al_request_t));
  take_group(m, &m->group, skip, &m->request[0]);
  m->group = *eq;
  m->cycle++;
}
