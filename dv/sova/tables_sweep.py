#!/usr/bin/env python3
"""Stimulus of the table test that takes every variance code through the
table unit: two folders of nine table sets for tb_sova_tables, with the
expected tables from the reference arithmetic of sova_ref.py.

Usage: tables_sweep.py OUTDIR
"""
import os
import sys

import numpy as np

import sova_ref

SETS = 9
CODES = 128


def main():
    outdir = sys.argv[1]
    rng = np.random.default_rng(23)
    codes = list(range(CODES))
    rng.shuffle(codes)
    codes += [int(c) for c in rng.integers(0, CODES, 2 * SETS * sova_ref.PATTERNS - CODES)]
    for part in range(2):
        folder = os.path.join(outdir, f"part{part}")
        os.makedirs(folder, exist_ok=True)
        config_words = []
        table_words = []
        for index in range(SETS):
            first = (part * SETS + index) * sova_ref.PATTERNS
            var = [int(c) for c in codes[first:first + sova_ref.PATTERNS]]
            p1 = [int(v) for v in rng.integers(-512, 512, sova_ref.PATTERNS)]
            p2 = [int(v) for v in rng.integers(-512, 512, sova_ref.PATTERNS)]
            g1 = int(rng.integers(-128, 128))
            g2 = int(rng.integers(-128, 128))
            word = 0
            for c in range(sova_ref.PATTERNS):
                word |= (p1[c] & 0x3FF) << (10 * c)
                word |= (p2[c] & 0x3FF) << (80 + 10 * c)
                word |= var[c] << (160 + 7 * c)
            word |= (g1 & 0xFF) << 216
            word |= (g2 & 0xFF) << 224
            config_words.append(word)
            table_words.append(sova_ref.derive_table(p1, p2, var, g1, g2)[1])
        sova_ref.write_lines(os.path.join(folder, "tables_config.hex"), config_words, 58)
        sova_ref.write_lines(os.path.join(folder, "tables_expected.hex"), table_words, sova_ref.TABLE_W // 4)
    print(f"tables_sweep: {2 * SETS} table sets over all {CODES} variance codes written")


if __name__ == "__main__":
    main()
