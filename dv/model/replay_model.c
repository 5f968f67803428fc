#include "replay_model.h"

#include <stdlib.h>
#include <string.h>

void wrc_rp_reset(wrc_rp_table_t *table) { memset(table, 0, sizeof(*table)); }

const char *wrc_rp_state_name(int state) {
  static const char *const names[] = {"free", "writing", "ready", "not replayable"};
  return state >= 0 && state <= WRC_SLOT_UNREPLAYABLE ? names[state] : "?";
}

int wrc_rp_age(const wrc_rp_table_t *table, int slot) {
  int age = 0;
  for (int s = 0; s < WRC_RP_SLOTS; s++) age += table->slot[s].taken > table->slot[slot].taken;
  return age;
}

static int replayable(const wrc_rp_slot_t *slot) {
  return slot->state == WRC_SLOT_WRITING || slot->state == WRC_SLOT_READY;
}

int wrc_rp_sector_start(wrc_rp_table_t *table, int tag, int sector) {
  /* a free slot is older than any other, and free slots go in index order */
  int pick = -1;
  for (int s = 0; s < WRC_RP_SLOTS; s++) {
    const wrc_rp_slot_t *slot = &table->slot[s];
    if (slot->locked || slot->reserved) continue;
    if (pick < 0 || slot->taken < table->slot[pick].taken) pick = s;
  }
  if (pick < 0) return -1;

  for (int s = 0; s < WRC_RP_SLOTS; s++) {
    wrc_rp_slot_t *slot = &table->slot[s];
    if (s != pick && replayable(slot) && slot->tag == tag) slot->state = WRC_SLOT_UNREPLAYABLE;
  }
  wrc_rp_slot_t *slot = &table->slot[pick];
  slot->state = WRC_SLOT_WRITING;
  slot->tag = tag;
  slot->sector = sector;
  slot->taken = ++table->allocations;
  return pick;
}

void wrc_rp_sector_end(wrc_rp_table_t *table, int slot, int ok) {
  if (slot < 0 || slot >= WRC_RP_SLOTS) return;
  wrc_rp_slot_t *entry = &table->slot[slot];
  if (entry->state != WRC_SLOT_WRITING) return;
  entry->state = ok ? WRC_SLOT_READY : WRC_SLOT_UNREPLAYABLE;
}

void wrc_rp_line_overflow(wrc_rp_table_t *table, int sector) {
  for (int s = 0; s < WRC_RP_SLOTS; s++) {
    wrc_rp_slot_t *slot = &table->slot[s];
    if (slot->state != WRC_SLOT_FREE && slot->sector == sector) slot->state = WRC_SLOT_UNREPLAYABLE;
  }
}

int wrc_rp_request(wrc_rp_table_t *table, int tag, int *slot) {
  *slot = -1;
  for (int s = 0; s < WRC_RP_SLOTS; s++) {
    wrc_rp_slot_t *entry = &table->slot[s];
    if (!replayable(entry) || entry->tag != tag) continue;
    entry->reserved = 1;
    *slot = s;
    return WRC_EXT_REPLAY;
  }
  return WRC_EXT_DROP_UNKNOWN;
}

int wrc_rp_lock(wrc_rp_table_t *table, int slot) {
  if (slot < 0 || slot >= WRC_RP_SLOTS) return WRC_EXT_DROP_UNKNOWN;
  wrc_rp_slot_t *entry = &table->slot[slot];
  entry->reserved = 0;
  if (entry->state != WRC_SLOT_READY) return WRC_EXT_DROP_UNREPLAYABLE;
  entry->locked = 1;
  return WRC_EXT_REPLAY;
}

void wrc_rp_unlock(wrc_rp_table_t *table, int slot) {
  if (slot < 0 || slot >= WRC_RP_SLOTS) return;
  table->slot[slot].locked = 0;
}

void wrc_rp_cycle(wrc_rp_table_t *table, wrc_rp_cycle_t *cycle) {
  cycle->take_slot = -1;
  cycle->lookup_outcome = WRC_EXT_REPLAY;
  cycle->lookup_slot = -1;
  cycle->start_outcome = WRC_EXT_REPLAY;
  if (cycle->take) cycle->take_slot = wrc_rp_sector_start(table, cycle->take_tag, cycle->take_sector);
  if (cycle->lookup) cycle->lookup_outcome = wrc_rp_request(table, cycle->lookup_tag, &cycle->lookup_slot);
  if (cycle->start) cycle->start_outcome = wrc_rp_lock(table, cycle->start_slot);
}

static uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

static int clamp_prior(int value) { return value > 31 ? 31 : value < -31 ? -31 : value; }

void wrc_rp_priors(int mode, uint64_t seed, int tag, int pass, const int8_t *llr, const uint8_t *truth,
                   int bits, int8_t *prior) {
  for (int b = 0; b < bits; b++) {
    uint64_t h = mix(seed ^ (uint64_t)tag << 48 ^ (uint64_t)pass << 40 ^ (uint64_t)b);
    int value = 0;
    switch (mode) {
      case WRC_PRIOR_LLR:
        value = llr ? clamp_prior(llr[b] * 3 / 4 + (int)(h % 5) - 2) : 0;
        break;
      case WRC_PRIOR_TRUTH:
        value = truth ? (truth[b] ? -20 : 20) : 0;
        break;
      case WRC_PRIOR_HASH:
        value = (int)(h % 63) - 31;
        break;
      case WRC_PRIOR_WIDE:
        value = (int)(h % 256) - 128;
        break;
      default:
        value = 0;
        break;
    }
    prior[b] = (int8_t)value;
  }
}

int wrc_rp_packet(const wrc_det_sector_t *sector, const int8_t *prior, int prior_bits, int length_error,
                  wrc_det_packet_t *packet) {
  /* a byte is read as two's complement and saturated to the 6-bit range */
  int8_t *limited = NULL;
  if (prior && prior_bits > 0) {
    limited = malloc((size_t)prior_bits);
    for (int b = 0; b < prior_bits; b++) limited[b] = (int8_t)clamp_prior(prior[b]);
  }
  int status = wrc_det_sector_prior(sector, limited, prior_bits, packet);
  free(limited);
  if (status != 0) return -1;
  if (packet->beats > 0) {
    wrc_llr_beat_t *last = &packet->beat[packet->beats - 1];
    last->tuser &= (uint16_t)~(3u << 12);
    if (length_error) last->tuser |= WRC_RP_TUSER_LENGTH;
  }
  return 0;
}
