#!/usr/bin/env python3
"""Reference arithmetic of the NP-SOVA engine and its table unit, written from
the engine chapter of the specification, and the stimulus of the engine and
table smoke tests.

Usage: sova_ref.py tables OUTDIR | engine OUTDIR
"""
import math
import os
import sys

import numpy as np

PATTERNS = 8
BRANCHES = 32
STATES = 16
SPAN = 48
SPAN_PAIRS = SPAN // 2 - 1
LATENCY = 37
REL_MAX = 127
MODULO = 4096
ERASED = -128
TABLE_W = 8 * 48 + 32 * 24


def rom(code):
    scale = int(math.floor(4096.0 * math.sqrt(2.0) * 2.0 ** (-code / 16.0) + 0.5))
    log_term = int(math.floor(code * math.log(2.0) / 4.0 + 0.5))
    return scale, log_term


def ideal_half(bits, g1, g2):
    levels = [2 * ((bits >> i) & 1) - 1 for i in range(3)]
    return 64 * levels[0] + g1 * levels[1] + g2 * levels[2]


def derive_table(p1, p2, var, g1, g2):
    """Table set of the chapter, as dict and as packed integer."""
    scale = [rom(var[c])[0] for c in range(PATTERNS)]
    log_term = [rom(var[c])[1] for c in range(PATTERNS)]
    b1 = [(scale[c] * p1[c] + 128) >> 8 for c in range(PATTERNS)]
    b2 = [(scale[c] * p2[c] + 128) >> 8 for c in range(PATTERNS)]
    level = []
    for q in range(BRANCHES):
        c = q & 7
        e = (256 * ideal_half(q & 7, g1, g2) - p1[c] * ideal_half((q >> 1) & 7, g1, g2)
             - p2[c] * ideal_half((q >> 2) & 7, g1, g2))
        level.append((scale[c] * e + 256) >> 9)
    packed = 0
    for c in range(PATTERNS):
        field = (scale[c] | ((b1[c] & 0x7FFF) << 13) | ((b2[c] & 0x7FFF) << 28)
                 | (log_term[c] << 43))
        packed |= field << (48 * c)
    for q in range(BRANCHES):
        packed |= (level[q] & 0xFFFFFF) << (384 + 24 * q)
    table = {"scale": scale, "b1": b1, "b2": b2, "log": log_term, "level": level}
    return table, packed


def branch_metrics(table, y0, y1, y2, prior):
    """Metric of one bit on the 32 branch patterns."""
    erased = ERASED in (y0, y1, y2)
    predict = [table["scale"][c] * y0 - table["b1"][c] * y1 - table["b2"][c] * y2
               for c in range(PATTERNS)]
    out = []
    for q in range(BRANCHES):
        c = q & 7
        if erased:
            channel = 0
        else:
            x = predict[c] - table["level"][q]
            mag = min(255, (abs(x) + 128) >> 8)
            channel = ((mag * mag + 128) >> 8) + table["log"][c]
        if q & 1 and prior > 0:
            term = 2 * prior
        elif not q & 1 and prior < 0:
            term = -2 * prior
        else:
            term = 0
        out.append(min(255, channel + term))
    return out


class Engine:
    """Cycle model: every cycle is one trellis update, as in the chapter."""

    def __init__(self):
        self.metric = [0] * STATES
        self.valid = [True] * STATES
        self.dec = np.zeros((STATES, SPAN), dtype=np.int64)
        self.rel = np.full((STATES, SPAN), REL_MAX, dtype=np.int64)
        self.previous = (ERASED, ERASED)
        self.table = None

    def reset(self):
        self.metric = [0] * STATES
        self.valid = [True] * STATES
        self.previous = (ERASED, ERASED)

    def step(self, cyc):
        """Returns (dec_k, rel_k, dec_k1, rel_k1) of the pair 23 updates back."""
        if cyc["valid"]:
            samples = cyc["sample"]
            priors = cyc["prior"]
        else:
            samples = (ERASED, ERASED)
            priors = (0, 0)
        if cyc["valid"] and cyc["first"]:
            history = cyc["history"]
            self.table = cyc["table"]
        else:
            history = self.previous
        self.previous = samples
        seq = [history[0], history[1], samples[0], samples[1]]
        if cyc["valid"]:
            early = branch_metrics(self.table, seq[2], seq[1], seq[0], priors[0])
            late = branch_metrics(self.table, seq[3], seq[2], seq[1], priors[1])
        else:
            early = [0] * BRANCHES
            late = [0] * BRANCHES

        if cyc["valid"] and cyc["first"]:
            source = [0] * STATES
            source_valid = [(not cyc["known"]) or s == cyc["state"] for s in range(STATES)]
        else:
            source = self.metric
            source_valid = self.valid

        new_metric = [0] * STATES
        new_valid = [False] * STATES
        select = [0] * STATES
        deltas = [[REL_MAX] * 4 for _ in range(STATES)]
        for s in range(STATES):
            cand = []
            for j in range(4):
                p = 4 * j + (s >> 2)
                q0 = 8 * j + (s >> 1)
                q1 = 16 * (j & 1) + s
                cand.append(((source[p] + early[q0] + late[q1]) % MODULO, source_valid[p]))
            w = None
            for j in range(4):
                if w is None:
                    w = j
                    continue
                cj, vj = cand[j]
                cw, vw = cand[w]
                less = ((cj - cw) % MODULO) >= 2048
                if (vj and not vw) or (vj == vw and less):
                    w = j
            select[s] = w
            new_metric[s] = cand[w][0]
            new_valid[s] = any(v for _, v in cand)
            for j in range(4):
                if cand[j][1]:
                    deltas[s][j] = min(REL_MAX, (cand[j][0] - cand[w][0]) % MODULO)
        self.metric = new_metric
        self.valid = new_valid

        new_dec = np.zeros_like(self.dec)
        new_rel = np.zeros_like(self.rel)
        for s in range(STATES):
            preds = [4 * j + (s >> 2) for j in range(4)]
            w = select[s]
            src_dec = self.dec[preds, : SPAN - 2]
            src_rel = self.rel[preds, : SPAN - 2]
            win_dec = src_dec[w]
            masked = np.where(src_dec != win_dec, np.array(deltas[s])[:, None], REL_MAX)
            new_dec[s, 0] = s & 1
            new_dec[s, 1] = (s >> 1) & 1
            new_rel[s, 0:2] = REL_MAX
            new_dec[s, 2:] = win_dec
            new_rel[s, 2:] = np.minimum(src_rel[w], masked.min(axis=0))
        self.dec = new_dec
        self.rel = new_rel

        best = None
        for s in range(STATES):
            if not self.valid[s]:
                continue
            if best is None or ((self.metric[s] - self.metric[best]) % MODULO) >= 2048:
                best = s
        return (int(self.dec[best, SPAN - 1]), int(self.rel[best, SPAN - 1]),
                int(self.dec[best, SPAN - 2]), int(self.rel[best, SPAN - 2]))


def llr_of(dec, rel, prior):
    app = -rel if dec else rel
    x = app - 2 * prior
    mag = min(31, (abs(x) + 1) >> 1)
    return -mag if x < 0 else mag


def write_lines(path, values, digits):
    with open(path, "w", encoding="ascii") as handle:
        for value in values:
            handle.write(f"{value:0{digits}x}\n")


def gen_tables(outdir):
    rng = np.random.default_rng(11)
    configs = []
    # plain reset values, then random, then the range corners
    configs.append(([0] * 8, [0] * 8, [56] * 8, 45, 12))
    for _ in range(6):
        configs.append(([int(v) for v in rng.integers(-512, 512, 8)],
                        [int(v) for v in rng.integers(-512, 512, 8)],
                        [int(v) for v in rng.integers(0, 128, 8)],
                        int(rng.integers(-128, 128)), int(rng.integers(-128, 128))))
    configs.append(([-512] * 4 + [511] * 4, [511] * 4 + [-512] * 4, [0, 127] * 4, -128, -128))
    configs.append(([511] * 8, [511] * 8, [0] * 8, 127, 127))
    config_words = []
    table_words = []
    for p1, p2, var, g1, g2 in configs:
        word = 0
        for c in range(PATTERNS):
            word |= (p1[c] & 0x3FF) << (10 * c)
            word |= (p2[c] & 0x3FF) << (80 + 10 * c)
            word |= var[c] << (160 + 7 * c)
        word |= (g1 & 0xFF) << 216
        word |= (g2 & 0xFF) << 224
        config_words.append(word)
        table_words.append(derive_table(p1, p2, var, g1, g2)[1])
    write_lines(os.path.join(outdir, "tables_config.hex"), config_words, 58)
    write_lines(os.path.join(outdir, "tables_expected.hex"), table_words, TABLE_W // 4)
    print(f"sova_ref: {len(configs)} table sets written")


def gen_engine(outdir):
    rng = np.random.default_rng(5)
    g1, g2 = 45, 12
    noise_var = 48.0
    tables = [
        derive_table([0] * 8, [0] * 8, [45] * 8, g1, g2),
        derive_table([int(v) for v in rng.integers(-200, 200, 8)],
                     [int(v) for v in rng.integers(-120, 120, 8)],
                     [int(v) for v in rng.integers(30, 70, 8)], g1, g2),
        derive_table([-512, 511, 300, -300, 0, 100, -100, 511],
                     [511, -512, -256, 256, 0, 50, -50, -512],
                     [0, 127, 0, 127, 56, 56, 10, 100], g1, g2),
    ]

    cycles = []

    def bits_to_samples(bits, noise):
        out = []
        for k in range(2, len(bits)):
            a = [2 * bits[k - i] - 1 for i in range(3)]
            level = 32.0 * (a[0] + g1 / 64.0 * a[1] + g2 / 64.0 * a[2])
            value = int(round(level + rng.normal(0.0, math.sqrt(noise))))
            out.append(max(-127, min(127, value)))
        return out

    def add_window(table_index, data_pairs, warm_pairs, tail_pairs, known, prior_mode,
                   erase_run=None, noise=noise_var, saturate=False, flush=False):
        pairs = warm_pairs + data_pairs + tail_pairs
        bits = [int(b) for b in rng.integers(0, 2, 2 * pairs + 6)]
        samples = bits_to_samples(bits, noise)
        # bits[4], bits[5] precede the window, samples[0..1] are their samples
        state = bits[5] | bits[4] << 1 | bits[3] << 2 | bits[2] << 3
        history = (samples[2], samples[3])
        body = samples[4:]
        truth = bits[6:]
        if saturate:
            body = [127 if rng.integers(0, 2) else -127 for _ in body]
        if erase_run is not None:
            start, length = erase_run
            for i in range(start, start + length):
                body[i] = ERASED
        if flush:
            for i in range(2 * (warm_pairs + data_pairs), len(body)):
                body[i] = ERASED
        for n in range(pairs):
            if prior_mode == "zero" or (flush and n >= warm_pairs + data_pairs):
                prior = (0, 0)
            elif prior_mode == "max":
                prior = tuple(int(v) for v in rng.choice([31, -31, -32], 2))
            elif prior_mode == "true":
                prior = tuple(int(rng.integers(0, 12)) * (1 if truth[2 * n + i] == 0 else -1)
                              for i in range(2))
            else:
                prior = tuple(int(v) for v in rng.integers(-32, 32, 2))
            emit = 3 if warm_pairs <= n < warm_pairs + data_pairs else 0
            cycles.append({
                "valid": 1, "first": int(n == 0), "last": int(n == pairs - 1),
                "known": int(known), "state": state, "history": history,
                "sample": (body[2 * n], body[2 * n + 1]), "prior": prior, "emit": emit,
                "table_index": table_index, "table": tables[table_index][0], "reset": 0,
                "truth": (truth[2 * n], truth[2 * n + 1]),
            })

    def add_idle(count, reset=False):
        for _ in range(count):
            cycles.append({
                "valid": 0, "first": 0, "last": 0, "known": 0, "state": 0,
                "history": (0, 0), "sample": (0, 0), "prior": (0, 0), "emit": 0,
                "table_index": 0, "table": None, "reset": int(reset), "truth": (0, 0),
            })

    add_idle(4, reset=True)
    add_window(0, 256, 0, 32, True, "zero")
    add_window(0, 256, 32, 32, False, "true", erase_run=(100, 5), noise=250.0)
    add_idle(9)
    add_window(1, 128, 32, 32, False, "random", noise=250.0)
    add_window(2, 64, 32, 32, False, "random", noise=250.0)
    add_window(0, 64, 0, 32, True, "max", saturate=True)
    add_window(0, 20, 32, 32, False, "random", flush=True, noise=250.0)
    # reset in mid-window, then a window in the first cycle after it
    add_window(0, 64, 0, 32, True, "random", noise=250.0)
    del cycles[-40:]
    add_idle(3, reset=True)
    add_window(1, 64, 0, 32, True, "random", noise=250.0)
    add_idle(LATENCY + 2)

    engine = Engine()
    expected = []
    reset_cycles = [i for i, c in enumerate(cycles) if c["reset"]]
    history = []
    bit_errors = 0
    checked_bits = 0
    for index, cyc in enumerate(cycles):
        if cyc["reset"]:
            engine.reset()
            history.append(None)
            continue
        out = engine.step(cyc)
        history.append(cyc)
        source = index - SPAN_PAIRS
        if source < 0 or history[source] is None:
            continue
        src = history[source]
        if not (src["valid"] and src["emit"]):
            continue
        if any(source <= r <= source + LATENCY for r in reset_cycles):
            continue
        dec_k, rel_k, dec_k1, rel_k1 = out
        llr_k = llr_of(dec_k, rel_k, src["prior"][0])
        llr_k1 = llr_of(dec_k1, rel_k1, src["prior"][1])
        tag = source & 0xFF
        word = ((llr_k & 0x3F) | (llr_k1 & 0x3F) << 6 | dec_k << 12 | dec_k1 << 13
                | src["emit"] << 14 | tag << 16)
        expected.append(word)
        if src["table_index"] == 0 and src["prior"] == (0, 0) and src["known"] and index < 400:
            bit_errors += (dec_k != src["truth"][0]) + (dec_k1 != src["truth"][1])
            checked_bits += 2

    stimulus = []
    for index, cyc in enumerate(cycles):
        word = (cyc["valid"] | cyc["first"] << 1 | cyc["last"] << 2 | cyc["known"] << 3
                | cyc["state"] << 4 | (cyc["history"][0] & 0xFF) << 8
                | (cyc["history"][1] & 0xFF) << 16 | (cyc["sample"][0] & 0xFF) << 24
                | (cyc["sample"][1] & 0xFF) << 32 | (cyc["prior"][0] & 0x3F) << 40
                | (cyc["prior"][1] & 0x3F) << 46 | cyc["emit"] << 52 | cyc["table_index"] << 54
                | cyc["reset"] << 56 | (index & 0xFF) << 64)
        stimulus.append(word)
    write_lines(os.path.join(outdir, "engine_stimulus.hex"), stimulus, 18)
    write_lines(os.path.join(outdir, "engine_expected.hex"), expected, 6)
    write_lines(os.path.join(outdir, "engine_tables.hex"), [t[1] for t in tables], TABLE_W // 4)
    with open(os.path.join(outdir, "engine_counts.txt"), "w", encoding="ascii") as handle:
        handle.write(f"+cycles={len(cycles)} +expected={len(expected)}\n")
    print(f"sova_ref: {len(cycles)} cycles, {len(expected)} emitted pairs expected")
    print(f"sova_ref: window 0 decisions against the written bits: {bit_errors} errors "
          f"in {checked_bits} bits")
    if checked_bits == 0 or bit_errors > checked_bits // 50:
        print("sova_ref: FAIL, the reference detector does not detect the test channel")
        sys.exit(1)


def main():
    if len(sys.argv) != 3 or sys.argv[1] not in ("tables", "engine"):
        print(__doc__)
        sys.exit(2)
    os.makedirs(sys.argv[2], exist_ok=True)
    if sys.argv[1] == "tables":
        gen_tables(sys.argv[2])
    else:
        gen_engine(sys.argv[2])


if __name__ == "__main__":
    main()
