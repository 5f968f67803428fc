#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "replay_model.h"

static int failures;

static void expect(int condition, const char *what) {
  if (!condition) {
    failures++;
    printf("FAIL %s\n", what);
  }
}

static void expect_states(const wrc_rp_table_t *t, int s0, int s1, int s2, const char *what) {
  int want[3] = {s0, s1, s2};
  for (int s = 0; s < 3; s++) {
    if (t->slot[s].state != want[s]) {
      failures++;
      printf("FAIL %s: slot %d is %s, expected %s\n", what, s, wrc_rp_state_name(t->slot[s].state),
             wrc_rp_state_name(want[s]));
    }
  }
}

/* slot rules of the interface specification, Sample buffer slots */
static void slot_rules(void) {
  wrc_rp_table_t t;
  int slot;
  wrc_rp_reset(&t);

  /* free slots in index order, then the oldest */
  expect(wrc_rp_sector_start(&t, 10, 0) == 0, "first sector takes slot 0");
  wrc_rp_sector_end(&t, 0, 1);
  expect(wrc_rp_sector_start(&t, 11, 1) == 1, "second sector takes slot 1");
  wrc_rp_sector_end(&t, 1, 1);
  expect(wrc_rp_sector_start(&t, 12, 2) == 2, "third sector takes slot 2");
  wrc_rp_sector_end(&t, 2, 0);
  expect_states(&t, WRC_SLOT_READY, WRC_SLOT_READY, WRC_SLOT_UNREPLAYABLE, "after three sectors");
  expect(wrc_rp_age(&t, 0) == 2 && wrc_rp_age(&t, 2) == 0, "ages");

  /* a locked oldest slot is skipped */
  expect(wrc_rp_request(&t, 10, &slot) == WRC_EXT_REPLAY && slot == 0, "request of a ready slot");
  expect(t.slot[0].reserved, "lookup reserves");
  expect(wrc_rp_lock(&t, 0) == WRC_EXT_REPLAY && t.slot[0].locked && !t.slot[0].reserved, "start locks");
  expect(wrc_rp_sector_start(&t, 13, 3) == 1, "new sector skips the locked oldest slot");
  expect(wrc_rp_request(&t, 11, &slot) == WRC_EXT_DROP_UNKNOWN, "the overwritten tag is dropped");

  /* a reserved and a locked slot leave exactly one */
  expect(wrc_rp_request(&t, 12, &slot) == WRC_EXT_DROP_UNKNOWN, "a slot not replayable is not found");
  expect(wrc_rp_request(&t, 13, &slot) == WRC_EXT_REPLAY && slot == 1, "a writing slot is reserved");
  expect(wrc_rp_sector_start(&t, 14, 4) == 2, "the only slot neither locked nor reserved");
  wrc_rp_sector_end(&t, 1, 1);
  wrc_rp_unlock(&t, 0);
  expect(wrc_rp_lock(&t, 1) == WRC_EXT_REPLAY, "the waiting packet replays the finished sector");
  wrc_rp_unlock(&t, 1);

  /* a newer sector with the same tag */
  wrc_rp_sector_end(&t, 2, 1);
  expect(wrc_rp_request(&t, 13, &slot) == WRC_EXT_REPLAY && slot == 1, "reserve before the re-read");
  expect(wrc_rp_sector_start(&t, 13, 5) == 0, "re-read takes the oldest free of holds");
  expect_states(&t, WRC_SLOT_WRITING, WRC_SLOT_UNREPLAYABLE, WRC_SLOT_READY, "older copy not replayable");
  expect(wrc_rp_lock(&t, 1) == WRC_EXT_DROP_UNREPLAYABLE, "the waiting packet is dropped when it starts");
  expect(wrc_rp_request(&t, 13, &slot) == WRC_EXT_REPLAY && slot == 0, "the new copy is found");

  /* overflow of a line packet */
  wrc_rp_sector_end(&t, 0, 1);
  wrc_rp_line_overflow(&t, 4);
  expect_states(&t, WRC_SLOT_READY, WRC_SLOT_UNREPLAYABLE, WRC_SLOT_UNREPLAYABLE, "line overflow");
}

/* three ready slots holding tags 16, 17 and 18, slot 0 the oldest */
static void three_ready(wrc_rp_table_t *t) {
  wrc_rp_reset(t);
  for (int s = 0; s < 3; s++) {
    wrc_rp_sector_start(t, 16 + s, s);
    wrc_rp_sector_end(t, s, 1);
  }
}

/* requests of one cycle, interface specification, Requests that meet */
static void requests_that_meet(void) {
  wrc_rp_table_t t;
  wrc_rp_cycle_t c;
  int slot;

  /* a lookup in the cycle of a take sees the new contents of the slot */
  three_ready(&t);
  memset(&c, 0, sizeof(c));
  c.take = 1;
  c.take_tag = 16;
  c.take_sector = 3;
  c.lookup = 1;
  c.lookup_tag = 16;
  wrc_rp_cycle(&t, &c);
  expect(c.take_slot == 0, "take in the lookup cycle: the sector takes the oldest slot");
  expect(c.lookup_outcome == WRC_EXT_REPLAY && c.lookup_slot == 0 && t.slot[0].sector == 3,
         "take in the lookup cycle: the lookup reserves the new sector of the same tag");
  expect_states(&t, WRC_SLOT_WRITING, WRC_SLOT_READY, WRC_SLOT_READY, "take in the lookup cycle, same tag");

  three_ready(&t);
  memset(&c, 0, sizeof(c));
  c.take = 1;
  c.take_tag = 19;
  c.take_sector = 3;
  c.lookup = 1;
  c.lookup_tag = 16;
  wrc_rp_cycle(&t, &c);
  expect(c.take_slot == 0 && c.lookup_outcome == WRC_EXT_DROP_UNKNOWN && c.lookup_slot < 0,
         "take in the lookup cycle: a packet for the overwritten tag is dropped");

  /* a take in the cycle the reserved packet starts: the packet is dropped */
  three_ready(&t);
  expect(wrc_rp_request(&t, 16, &slot) == WRC_EXT_REPLAY && slot == 0, "reserve the oldest slot");
  memset(&c, 0, sizeof(c));
  c.take = 1;
  c.take_tag = 16;
  c.take_sector = 3;
  c.start = 1;
  c.start_slot = 0;
  wrc_rp_cycle(&t, &c);
  expect(c.take_slot == 1, "take in the start cycle: the reserved slot is skipped");
  expect(c.start_outcome == WRC_EXT_DROP_UNREPLAYABLE && !t.slot[0].locked && !t.slot[0].reserved,
         "take in the start cycle: the packet is dropped when it starts");
  expect_states(&t, WRC_SLOT_UNREPLAYABLE, WRC_SLOT_WRITING, WRC_SLOT_READY, "take in the start cycle");

  /* a start one cycle ahead of the take locks the slot, and the replay is not disturbed */
  three_ready(&t);
  expect(wrc_rp_request(&t, 16, &slot) == WRC_EXT_REPLAY && slot == 0, "reserve the oldest slot again");
  memset(&c, 0, sizeof(c));
  c.start = 1;
  c.start_slot = 0;
  wrc_rp_cycle(&t, &c);
  expect(c.start_outcome == WRC_EXT_REPLAY && t.slot[0].locked, "start before the take locks the slot");
  memset(&c, 0, sizeof(c));
  c.take = 1;
  c.take_tag = 16;
  c.take_sector = 3;
  wrc_rp_cycle(&t, &c);
  expect(c.take_slot == 1 && t.slot[0].locked, "take after the start skips the locked slot");
  expect_states(&t, WRC_SLOT_UNREPLAYABLE, WRC_SLOT_WRITING, WRC_SLOT_READY, "take after the start");
}

/* a line overflow belongs to the sector whose packet lost beats, not to its tag */
static void overflow_of_a_retry(void) {
  wrc_rp_table_t t;
  int slot;
  wrc_rp_reset(&t);
  expect(wrc_rp_sector_start(&t, 68, 0) == 0, "first read takes slot 0");
  wrc_rp_sector_end(&t, 0, 1);
  expect(wrc_rp_sector_start(&t, 68, 1) == 1, "retry takes slot 1");
  expect_states(&t, WRC_SLOT_UNREPLAYABLE, WRC_SLOT_WRITING, WRC_SLOT_FREE, "retry supersedes the first read");
  wrc_rp_line_overflow(&t, 0);
  expect_states(&t, WRC_SLOT_UNREPLAYABLE, WRC_SLOT_WRITING, WRC_SLOT_FREE,
                "overflow of the first read leaves the retry writing");
  wrc_rp_sector_end(&t, 1, 1);
  wrc_rp_line_overflow(&t, 0);
  expect_states(&t, WRC_SLOT_UNREPLAYABLE, WRC_SLOT_READY, WRC_SLOT_FREE,
                "overflow of the first read leaves the retry ready");
  expect(wrc_rp_request(&t, 68, &slot) == WRC_EXT_REPLAY && slot == 1, "a packet for the tag reserves the retry");
  expect(wrc_rp_lock(&t, 1) == WRC_EXT_REPLAY, "the retry replays");
  wrc_rp_unlock(&t, 1);

  /* the retry's own overflow does make its slot not replayable */
  wrc_rp_line_overflow(&t, 1);
  expect_states(&t, WRC_SLOT_UNREPLAYABLE, WRC_SLOT_UNREPLAYABLE, WRC_SLOT_FREE, "overflow of the retry");

  /* a slot taken by a later sector is not changed by an overflow of the sector it held */
  wrc_rp_reset(&t);
  for (int s = 0; s < 4; s++) {
    wrc_rp_sector_start(&t, 20 + s, s);
    wrc_rp_sector_end(&t, s < 3 ? s : 0, 1);
  }
  wrc_rp_line_overflow(&t, 0);
  expect_states(&t, WRC_SLOT_READY, WRC_SLOT_READY, WRC_SLOT_READY, "overflow of a sector no slot holds");
}

/* replay packets: zero priors repeat the line pass, priors are saturated, flags */
static void packets(void) {
  enum { LENGTH = 1000, WORDS = 9 + (LENGTH + 63) / 4 };
  uint32_t data[WORDS];
  uint32_t sb[WORDS];
  uint64_t seed = 12345;
  for (int k = 0; k < WORDS; k++) {
    data[k] = 0;
    for (int i = 0; i < 4; i++) {
      seed = seed * 6364136223846793005ULL + 1442695040888963407ULL;
      int level = (int)((seed >> 33) % 2) ? 40 : -40;
      int noise = (int)((seed >> 40) % 21) - 10;
      data[k] |= (uint32_t)(uint8_t)(level + noise) << (8 * i);
    }
    sb[k] = (uint32_t)7 << 14;
  }
  sb[0] |= 1u;
  sb[8] |= 1u << 3;
  int last = LENGTH - 1 + 32;
  sb[last / 4] |= 1u << 4 | (uint32_t)(last % 4) << 7;
  sb[WORDS - 1] |= 1u << 1;
  wrc_det_sector_t sector = {WORDS, data, sb, (uint64_t)LENGTH << 16 | 0x40, {{0}, {0}, {0}}};
  wrc_np_coef_reset(&sector.coef);

  wrc_det_packet_t line;
  wrc_det_packet_t replay;
  expect(wrc_det_sector(&sector, &line) == 0, "line model runs");
  int8_t zero[LENGTH];
  memset(zero, 0, sizeof(zero));
  expect(wrc_rp_packet(&sector, zero, LENGTH, 0, &replay) == 0, "replay model runs");
  int same = line.beats == replay.beats;
  for (int k = 0; same && k < line.beats; k++)
    same = line.beat[k].tdata == replay.beat[k].tdata && line.beat[k].tuser == replay.beat[k].tuser;
  expect(same, "zero priors give the line packet");
  wrc_det_free(&replay);

  int8_t wide[LENGTH];
  int8_t limited[LENGTH];
  for (int b = 0; b < LENGTH; b++) {
    wide[b] = (int8_t)(b % 2 ? 100 : -128);
    limited[b] = (int8_t)(b % 2 ? 31 : -31);
  }
  wrc_det_packet_t saturated;
  expect(wrc_rp_packet(&sector, wide, LENGTH, 1, &replay) == 0, "wide priors");
  expect(wrc_rp_packet(&sector, limited, LENGTH, 1, &saturated) == 0, "limited priors");
  same = replay.beats == saturated.beats;
  for (int k = 0; same && k < replay.beats; k++) same = replay.beat[k].tdata == saturated.beat[k].tdata;
  expect(same, "priors saturate to plus or minus 31");
  expect(replay.beat[replay.beats - 1].tuser & WRC_RP_TUSER_LENGTH, "length flag on the last beat");
  expect(!(replay.beat[0].tuser & WRC_RP_TUSER_LENGTH), "no length flag before the last beat");
  int changed = 0;
  for (int b = 0; b < LENGTH; b++) changed += replay.dec[b] != line.dec[b];
  expect(changed > 0, "strong priors change decisions");
  printf("replay model: %d of %d decisions changed by strong priors\n", changed, LENGTH);
  wrc_det_free(&replay);
  wrc_det_free(&saturated);
  wrc_det_free(&line);
}

int main(void) {
  slot_rules();
  requests_that_meet();
  overflow_of_a_retry();
  packets();
  printf("%s replay model (%d failures)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
