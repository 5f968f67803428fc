#!/usr/bin/env python3
"""Writes the case file of one scheduling stress run: a seeded draw of reads in the sector
format, codeword-length writes between them and the decoder model's settings, appended to the
fixed settings of a base case. The case is made in the build folder and is not committed."""

import argparse
import math
import random

CW_MIN = 512
CW_MAX = 36864
HEAD_BITS = 96 + 64
TAIL_BITS = 64
LEAST_GAP = 64
REG_CODEWORD_LENGTH = 0x050
RESET_CODEWORD_LENGTH = 36864

# tags 0xed and 0xee are the testbench's made-up tags
FIRST_TAG = 0x01
LAST_TAG = 0xec


def draw_length(rng):
    pick = rng.random()
    if pick < 0.35:
        return CW_MIN
    if pick < 0.60:
        return CW_MAX
    return int(round(math.exp(rng.uniform(math.log(CW_MIN + 1), math.log(CW_MAX - 1)))))


def draw_drop(rng, length, short_run):
    """codeword bit at which the gate falls, or None for a complete read"""
    pick = rng.random()
    if short_run:
        if pick < 0.75:
            return rng.randint(0, 48)
        if pick < 0.85:
            return rng.randint(-150, -1)
        return None
    if pick < 0.60:
        return None
    if pick < 0.68:
        return rng.randint(-150, -1)
    if pick < 0.84:
        return rng.randint(0, min(575, length - 1))
    if pick < 0.96:
        return rng.randint(0, length - 1)
    return rng.randint(length, length + TAIL_BITS - 1)


def draw_gap(rng):
    pick = rng.random()
    if pick < 0.45:
        return LEAST_GAP
    if pick < 0.85:
        return rng.randint(LEAST_GAP + 1, 600)
    return rng.randint(601, 12000)


class Reads:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.races = []
        self.bits = 0
        self.count = 0
        self.tag = FIRST_TAG
        self.length = RESET_CODEWORD_LENGTH
        self.zone = 0
        self.previous_high = 0
        self.previous_gap = 0

    def add(self, length, drop, gap, zone):
        rng = self.rng

        # every read has its own tag, so that the sector check matches each read to its framer
        # sector and packet
        tag = self.tag
        self.tag += 1

        if length != self.length:
            # the framer samples the length at the read's own SOS word, so the write goes just
            # before the gate rise or, half the time, anywhere from the middle of the read before
            room = self.previous_high // 2 + self.previous_gap // 4 - 8
            at = -8 - (rng.randint(0, room) if room > 0 and rng.random() < 0.5 else 0)
            self.races.append(f"race sector={self.count} at={at} addr=0x{REG_CODEWORD_LENGTH:03x} data={length}")
            self.length = length

        fields = [f"tag={tag}", f"zone={zone}", f"cw_len={length}", f"gap_bits={gap}"]
        cut = drop is not None and drop < length and rng.random() < 0.85
        if drop is not None:
            fields.append(f"drop_bit={drop}")
        if cut:
            fields.append("cut=1")
        pick = rng.random()
        if pick < 0.03:
            fields += ["primary_errors=9", "alternate_errors=9"]
        elif pick < 0.08:
            fields.append("primary_errors=9")
        self.lines.append("sector " + " ".join(fields))

        read_bits = HEAD_BITS + (drop if cut else length + TAIL_BITS)
        self.bits += read_bits + gap
        self.previous_high = read_bits // 4
        self.previous_gap = gap
        self.count += 1


def short_run(rng, reads, zone):
    for _ in range(min(rng.randint(8, 24), LAST_TAG + 1 - reads.tag)):
        gap = LEAST_GAP if rng.random() < 0.9 else rng.randint(LEAST_GAP, 120)
        reads.add(CW_MIN, draw_drop(rng, CW_MIN, True), gap, zone)


def medium_run(rng, reads, zone):
    # two to four windows a read, so that full windows wait to drain behind a late one
    for _ in range(min(rng.randint(4, 12), LAST_TAG + 1 - reads.tag)):
        length = rng.randint(CW_MIN + 1, 2048)
        gap = LEAST_GAP if rng.random() < 0.8 else rng.randint(LEAST_GAP, 200)
        reads.add(length, draw_drop(rng, length, False), gap, zone)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--base", required=True)
    parser.add_argument("--bits", type=int, default=2_000_000, help="media bits of reads to draw")
    parser.add_argument("--early", type=int, default=0, help="decoder asks at the first line beat")
    parser.add_argument("--min-bits", type=int, default=0, help="decoder asks only for codewords this long")
    parser.add_argument("--every", type=int, default=1, help="decoder asks for every n-th sector on fr_")
    parser.add_argument("--repeat", type=int, default=1, help="decoder sends each packet this many times")
    parser.add_argument("--queue-max", type=int, default=0,
                        help="decoder asks for none while this many packets or replays are outstanding")
    parser.add_argument("--medium", type=int, default=0, help="half the runs after a long read of 513 to 2,048 bits")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    offset = rng.uniform(-0.001, 0.001)
    phase = rng.random()
    lead = 4000
    channel = f"channel seed={1000 + args.seed} offset={offset:.5f} phase={phase:.3f} snr_db=22 lead_bits={lead}"

    reads = Reads(rng)
    while reads.bits < args.bits and reads.tag <= LAST_TAG:
        pick = rng.random()
        zone = reads.zone if rng.random() < 0.6 else rng.randint(0, 3)
        reads.zone = zone
        if pick < 0.20:
            # a run of short reads at the least gap, most of them cut early in their first window
            short_run(rng, reads, zone)
        elif pick < 0.40:
            # a long read whose replay loads while a shorter one and then a run of short or
            # medium ones are read
            reads.add(rng.randint(16384, CW_MAX), None, rng.randint(LEAST_GAP, 200), zone)
            length = rng.randint(2048, 16384)
            reads.add(length, None, LEAST_GAP, zone)
            if args.medium and rng.random() < 0.5:
                medium_run(rng, reads, zone)
            else:
                short_run(rng, reads, zone)
        elif pick < 0.80:
            # a long read, mostly complete, for the replays
            length = CW_MAX if rng.random() < 0.5 else rng.randint(4096, CW_MAX)
            drop = draw_drop(rng, length, False) if rng.random() < 0.3 else None
            reads.add(length, drop, LEAST_GAP if rng.random() < 0.5 else draw_gap(rng), zone)
        else:
            length = draw_length(rng)
            reads.add(length, draw_drop(rng, length, False), draw_gap(rng), zone)

    share = rng.choice([80, 100])
    delay_max = rng.choice([0, 100, 300])
    gap = rng.choice([0, 10, 30])
    prior = rng.choice([0, 4])
    decoder = (f"replay decoder early={args.early} every={args.every} min_bits={args.min_bits} "
               f"repeat={args.repeat} queue_max={args.queue_max} share={share} prior={prior} iterations=1 "
               f"gap={gap} gap_max=12 delay_min=0 delay_max={delay_max}")

    # the reads, then time for the replays that are still queued
    cycles = int((lead + reads.bits) / 4 * 1.002) + 120000

    with open(args.base) as base, open(args.out, "w") as out:
        out.write(f"# scheduling stress, seed {args.seed}: {reads.count} reads, {reads.bits} media bits\n")
        out.write(channel + "\n")
        out.write(base.read())
        out.write(decoder + "\n")
        for line in reads.lines:
            out.write(line + "\n")
        for line in reads.races:
            out.write(line + "\n")
        out.write(f"run cycles={cycles}\n")


if __name__ == "__main__":
    main()
