#!/usr/bin/env python3
# writes dv/tests/cases/zps_gap_sweep.case, or zps_gap_sweep_skip1.case with --zps-skip 1, to standard output
import argparse
import sys

# gate-high cycles with ZPS_SKIP 0, which put the EOS word before, at and after the last window word
GATES = [20, 21, 22, 24]
SPACINGS = [0, 1, 2, 3, 4, 6, 9, 15]
LOW_CYCLES = 16
PREAMBLE_AND_MARKS = 160
SECTOR_BITS = 96 + 64 + 512 + 64
NEXT_GAP_BITS = 256
LEAD_BITS = 800

HEAD = """\
# written by dv/scripts/zps_gap_sweep.py{option}, which is edited instead of this file
#
# pairs of a short first sector and a 512-bit sector with ZPS_SKIP {skip}, so the last estimator
# window word is word {last}. the first gate stays high for {gates} cycles, so its EOS word
# comes before, at or after the last window word, and the gate stays low for 16 cycles. adc_valid
# stays high in the fall cycle and the next n cycles and low for the rest of the gap, so the next
# SOS word on fe_ follows the EOS word after n words. zone 0 reads first (LEARNED 0), zone 1 from
# a learned frequency (LEARNED 1). the last four pairs hold adc_valid low also in the fall cycle,
# which erases the EOS word, or also in the rise cycle, which erases the next SOS word. IRQ_MASK
# passes only TR_FIT_CLAMP, so irq compares it every cycle
channel seed={seed} offset=0 phase=0.3 snr_db=24 lsb_per_unit=24 lead_bits={lead}
write addr=0x030 data=0x{tr_ctrl:x}
write addr=0x050 data=512
write addr=0x104 data=0x800000
"""

TAPS = [0, 1, 0xfff, 5, 0xff9, 6, 35, 0xf22, 540, 305, 24, 0xfe0, 9, 0xffe, 1, 0xfff]
TARGET = 0x1236
POLLS = [0x1C0, 0x100, 0x10C, 0x128]


def zone_writes(zone, freq_init):
    base = 0x400 + 0x100 * zone
    lines = [f"write addr=0x{base + 0x20:03x} data=0x{freq_init:x}", f"write addr=0x{base + 0x30:03x} data=0"]
    for tap, value in enumerate(TAPS):
        lines.append(f"write addr=0x{base + 0x40 + 4 * tap:03x} data=0x{value:x}")
    lines.append(f"write addr=0x{base + 0x80:03x} data=0x{TARGET:x}")
    return lines


def pairs(skip):
    for zone in (0, 1):
        for gate in GATES:
            for spacing in SPACINGS:
                yield zone, gate + skip, spacing, None
    for zone in (0, 1):
        yield zone, 21 + skip, 0, "eos"
        yield zone, 21 + skip, 0, "sos"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--zps-skip", type=int, choices=(0, 1), default=0)
    skip = parser.parse_args().zps_skip
    gates = [gate + skip for gate in GATES]
    head = HEAD.format(
        option=f" --zps-skip {skip}" if skip else "",
        skip=skip,
        last=21 + skip,
        gates=", ".join(str(gate) for gate in gates[:-1]) + f" or {gates[-1]}",
        seed=404 + skip,
        lead=LEAD_BITS,
        tr_ctrl=0x50 | skip,
    )
    out = [head.rstrip("\n")]
    out += zone_writes(0, 0x0000)
    out += zone_writes(1, 0x10000)
    out.append("write addr=0x00c data=0x3")
    out += [f"poll addr=0x{addr:03x}" for addr in POLLS]
    bits = LEAD_BITS
    index = 0
    tag = 1
    for zone, gate, spacing, erased in pairs(skip):
        out.append(f"# zone {zone}, gate {gate} cycles, {spacing} words between" + (f", {erased} word erased" if erased else ""))
        out.append(
            f"sector tag={tag} zone={zone} cw_len=512 drop_bit={4 * gate - PREAMBLE_AND_MARKS} cut=1 gap_bits={4 * LOW_CYCLES} "
            f"gate_cycles={gate} low_cycles={LOW_CYCLES} between_words={spacing}"
        )
        if erased == "eos":
            out.append(f"gap sector={index} after_fall=0 words={LOW_CYCLES}")
        elif erased == "sos":
            out.append(f"gap sector={index} after_fall=1 words={LOW_CYCLES}")
        elif spacing < LOW_CYCLES - 1:
            out.append(f"gap sector={index} after_fall={1 + spacing} words={LOW_CYCLES - 1 - spacing}")
        out.append(f"sector tag={tag + 1} zone={zone} cw_len=512 gap_bits={NEXT_GAP_BITS}")
        bits += 4 * gate + 4 * LOW_CYCLES + SECTOR_BITS + NEXT_GAP_BITS
        index += 2
        tag += 2
    out.append(f"run cycles={bits // 4 + 1200}")
    sys.stdout.write("\n".join(out) + "\n")


if __name__ == "__main__":
    main()
