#ifndef REPLAY_MODEL_H
#define REPLAY_MODEL_H

#include <stdint.h>

#include "detector_model.h"

#define WRC_RP_SLOTS      3
#define WRC_RP_HELD_MAX   2
#define WRC_RP_TUSER_LENGTH (1u << 14)

/* slot states as RP_SLOTS shows them */
enum { WRC_SLOT_FREE, WRC_SLOT_WRITING, WRC_SLOT_READY, WRC_SLOT_UNREPLAYABLE };

/* what became of an extrinsic packet */
enum {
  WRC_EXT_REPLAY,
  WRC_EXT_DROP_UNKNOWN,
  WRC_EXT_DROP_UNREPLAYABLE
};

typedef struct {
  int state;
  int locked;               /* a replay of the slot is loading */
  int reserved;             /* a packet waiting on tready names the slot */
  int tag;
  int sector;               /* caller's index of the sector written into the slot */
  uint64_t taken;           /* order in which slots were taken, 0 when free */
} wrc_rp_slot_t;

typedef struct {
  wrc_rp_slot_t slot[WRC_RP_SLOTS];
  uint64_t allocations;
} wrc_rp_table_t;

void wrc_rp_reset(wrc_rp_table_t *table);
/* a sector starts writing; returns its slot, or -1 when every slot is held */
int wrc_rp_sector_start(wrc_rp_table_t *table, int tag, int sector);
/* the sector's last word was written */
void wrc_rp_sector_end(wrc_rp_table_t *table, int slot, int replayable);
/* the sector's line packet lost beats or was dropped: only the slot that still holds that sector changes */
void wrc_rp_line_overflow(wrc_rp_table_t *table, int sector);
/* lookup of a packet's first beat: reserves the slot of the tag, or tells why it is dropped */
int wrc_rp_request(wrc_rp_table_t *table, int tag, int *slot);
/* the reserved packet starts: returns WRC_EXT_REPLAY with the slot locked, or a drop */
int wrc_rp_lock(wrc_rp_table_t *table, int slot);
/* the replay's last window has read its last pair */
void wrc_rp_unlock(wrc_rp_table_t *table, int slot);
/*
 * The slot requests of one cycle, applied as the interface specification's
 * Requests that meet orders them: the sector start first, so that a lookup or
 * a packet start in the same cycle sees the slot it took and the slots it made
 * not replayable, then the lookup, then the start.
 */
typedef struct {
  int take;                 /* an SOS word takes a slot */
  int take_tag;
  int take_sector;
  int lookup;               /* a waiting packet's lookup names a tag */
  int lookup_tag;
  int start;                /* the reserved packet's first beat is accepted */
  int start_slot;
  int take_slot;            /* results: slot taken, -1 when every slot is held */
  int lookup_outcome;
  int lookup_slot;
  int start_outcome;
} wrc_rp_cycle_t;

void wrc_rp_cycle(wrc_rp_table_t *table, wrc_rp_cycle_t *cycle);
/* age of slot s as RP_SLOTS shows it, 0 for the slot taken last */
int wrc_rp_age(const wrc_rp_table_t *table, int slot);
const char *wrc_rp_state_name(int state);

/* prior of each codeword bit for the decoder model */
enum { WRC_PRIOR_LLR, WRC_PRIOR_TRUTH, WRC_PRIOR_ZERO, WRC_PRIOR_HASH, WRC_PRIOR_WIDE };

void wrc_rp_priors(int mode, uint64_t seed, int tag, int pass, const int8_t *llr, const uint8_t *truth,
                   int bits, int8_t *prior);

/*
 * Replay packet of a buffered sector with the priors of an extrinsic packet:
 * prior_bits priors were received (missing ones are zero), length_error
 * flags the last beat.
 */
int wrc_rp_packet(const wrc_det_sector_t *sector, const int8_t *prior, int prior_bits, int length_error,
                  wrc_det_packet_t *packet);

#endif
