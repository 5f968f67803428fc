#!/usr/bin/env python3
# writes dv/tests/cases/acq_vga_step_zero.case, _minus.case or _plus.case to standard output
import argparse
import math
import sys

PW50 = 1.0
OFFSETS = {"zero": 0.0, "minus": -0.003, "plus": 0.003}
SEEDS = {"zero": 611, "minus": 612, "plus": 613}
PHASES = 16
VGA_BELOW = [0, 32]
CW_LEN = 512
SECTOR_BITS = 96 + 64 + CW_LEN + 64
LEAD_BITS = 800
GAP_BITS = 256
AIM_BITS = 400
# cycles after the last sector for its packet to leave
TAIL_CYCLES = 1000

# the reset agc target reads a 2T preamble of amplitude 64 in quarter lsb, 16 adc codes
AGC_AMPLITUDE = 16.0
HELD_CODE = 80
# the decision-directed agc settles from 1 code below to 6 above the code at which the preamble
# reads its target, by the phase, and 3 above on average, so the preamble reads it 3 codes lower
DD_CODES = 3
TARGET_G1 = 32
TARGET_G2 = 0
TAPS = 16
CURSOR = 8

HEAD = """\
# written by dv/scripts/acq_vga_step.py --offset {name}, which is edited instead of this file
#
# noise-free first reads on the tanh channel at pw50/T 1.0, {lead}.
# the amplitude puts the agc's held code at about {held}, and zone 0 holds the target g1 {g1}, g2 {g2} with
# taps fitted to the channel for it. every sector after the first commits a VGA_INIT of the held
# code less its vga_below, with FREQ_INIT and FREQ_PROG 0, which the testbench writes in the gap
# before it. the measured pairs start from the held code and from 32 codes below it, and an
# unmeasured sector before each pair brings the code back from the pair before. no write-back is
# enabled and TR_CTRL is 0x51
channel seed={seed} offset={offset} phase=0 lsb_per_unit={lsb:.2f} lead_bits={lead_bits}
write addr=0x030 data=0x51
write addr=0x050 data={cw_len}
"""


def step(t):
    return math.tanh(math.log(3.0) * t / PW50)


def bit_response(t):
    return (step(t + 0.5) - step(t - 0.5)) / 2.0


def preamble_amplitude():
    # (x0 - x2)^2 + (x1 - x3)^2 = 4 A^2 for a sampled sinusoid
    power = 0.0
    for k in range(4):
        r = sum((1.0 if (k - j) % 4 < 2 else -1.0) * bit_response(j) for j in range(-40, 41))
        power += r * r
    return math.sqrt(power / 2.0)


def solve(matrix, right):
    n = len(right)
    a = [row[:] + [right[i]] for i, row in enumerate(matrix)]
    for col in range(n):
        pivot = max(range(col, n), key=lambda r: abs(a[r][col]))
        a[col], a[pivot] = a[pivot], a[col]
        for r in range(n):
            if r != col:
                factor = a[r][col] / a[col][col]
                for c in range(col, n + 1):
                    a[r][c] -= factor * a[col][c]
    return [a[i][n] / a[i][i] for i in range(n)]


def fitted_taps():
    """Least-squares taps for random bits sampled at the bit centres, in the front end's quarter lsb at
    the agc target, towards 32 * (a[k] + g1 a[k-1] + g2 a[k-2]), with the adc's rounding as the noise."""
    gain = 4.0 * AGC_AMPLITUDE / preamble_amplitude()
    span = range(-24, 25)
    h = {t: bit_response(t) for t in range(-60, 61)}
    rounding = 16.0 / 12.0
    matrix = [[0.0] * TAPS for _ in range(TAPS)]
    right = [0.0] * TAPS
    for j in range(TAPS):
        for l in range(TAPS):
            matrix[j][l] = gain * gain * sum(h[u] * h[u + j - l] for u in span)
        matrix[j][j] += rounding
        lag = CURSOR - j
        right[j] = 32.0 * gain * (h[lag] + TARGET_G1 / 64.0 * h[lag + 1] + TARGET_G2 / 64.0 * h[lag + 2])
    return [max(-2048, min(2047, round(1024.0 * c))) for c in solve(matrix, right)]


def phase_at(offset, bit):
    n = math.ceil(bit / (1.0 + offset))
    return n * (1.0 + offset) - bit


def distance(a, b):
    d = abs(a - b) % 1.0
    return min(d, 1.0 - d)


def aim(offset, start, want):
    """The first bit from start on, within AIM_BITS, whose sampling phase is closest to want."""
    return min(range(start, start + AIM_BITS + 1), key=lambda b: (distance(phase_at(offset, b), want), b))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--offset", choices=sorted(OFFSETS), required=True)
    name = parser.parse_args().offset
    offset = OFFSETS[name]
    lsb = AGC_AMPLITUDE / (preamble_amplitude() * 2.0 ** ((HELD_CODE - DD_CODES - 64) / 32.0))
    if offset == 0.0:
        lead = "run from every channel phase"
        phases = [None]
    else:
        lead = f"{100 * offset:+.1f} %, each measured sector placed at\n# its initial phase"
        phases = [k / PHASES for k in range(PHASES)]
    # phase, vga_below and measure of every sector after the first
    sectors = []
    for phase in phases:
        sectors.append((None, 0, False))
        sectors += [(phase, below, True) for below in VGA_BELOW]
    out = [
        HEAD.format(
            name=name,
            lead=lead,
            held=HELD_CODE,
            g1=TARGET_G1,
            g2=TARGET_G2,
            seed=SEEDS[name],
            offset=offset,
            lsb=lsb,
            lead_bits=LEAD_BITS,
            cw_len=CW_LEN,
        ).rstrip("\n")
    ]
    for tap, value in enumerate(fitted_taps()):
        out.append(f"write addr=0x{0x440 + 4 * tap:03x} data=0x{value & 0xfff:x}")
    out.append(f"write addr=0x480 data=0x{(TARGET_G2 & 0xff) << 8 | TARGET_G1 & 0xff:04x}")
    out.append("write addr=0x00c data=0x1")

    # the gap before a sector is stretched by at most AIM_BITS to reach its phase
    starts = [LEAD_BITS]
    for phase, _, _ in sectors:
        end = starts[-1] + SECTOR_BITS + GAP_BITS
        starts.append(end if phase is None else aim(offset, end, phase))
    out.append(f"sector tag=1 zone=0 cw_len={CW_LEN} gap_bits={starts[1] - starts[0] - SECTOR_BITS}")
    for index, (phase, below, measure) in enumerate(sectors, start=1):
        gap = starts[index + 1] - starts[index] - SECTOR_BITS if index + 1 < len(starts) else GAP_BITS
        fields = f"sector tag={index + 1} zone=0 cw_len={CW_LEN} gap_bits={gap} vga_below={below}"
        if measure:
            fields += " measure=1"
        if phase is not None:
            fields += f" phase={phase:.4f}"
        out.append(fields)
    out.append(f"run cycles={(starts[-1] + SECTOR_BITS + GAP_BITS) // 4 + TAIL_CYCLES}")
    sys.stdout.write("\n".join(out) + "\n")


if __name__ == "__main__":
    main()
