#!/usr/bin/env python3
"""Baud samples, gate rows and least-squares taps for the equalizer LMS test."""
import argparse

import numpy as np

LANES = 8
TAPS = 16
CENTRE = 8
ROW_BITS = 128
CHANNEL = [0.05, 0.25, 1.0, 0.6, 0.2]
CURSOR = 2
AMPLITUDE = 24.0
SIGMA = 1.0
FAR = 32


def parse():
    p = argparse.ArgumentParser(description=__doc__)
    p.add_argument("--readers", type=int, default=1)
    p.add_argument("--seed", type=int, default=11)
    p.add_argument("--out", required=True, help="output folder")
    return p.parse_args()


def rows_value(taps, g1, g2, ctrl, reserved):
    """Rows 4 to 8 as five 128-bit integers, reserved bits kept from reserved."""
    fir = reserved[0] | (reserved[1] << ROW_BITS) | (reserved[2] << (2 * ROW_BITS))
    for r, reader_taps in enumerate(taps):
        for j, tap in enumerate(reader_taps):
            low = 12 * (TAPS * r + j)
            fir &= ~(0xFFF << low)
            fir |= (int(tap) & 0xFFF) << low
    mask = (1 << ROW_BITS) - 1
    target = (reserved[3] & ~0xFFFF) | ((g2 & 0xFF) << 8) | (g1 & 0xFF)
    control = (reserved[4] & ~0xFFFFFF) | ctrl
    return [fir & mask, (fir >> ROW_BITS) & mask, (fir >> (2 * ROW_BITS)) & mask, target, control]


def control(mu_fir, mu_target, freeze_fir, freeze_target, g1_limit, g2_limit):
    return (mu_fir | (mu_target << 4) | (freeze_fir << 8) | (freeze_target << 9)
            | (g1_limit << 10) | (g2_limit << 17))


def main():
    args = parse()
    rng = np.random.default_rng(args.seed)
    readers = args.readers

    # Lay out the gates: set, beats, copy flag, adapt flag and the case kind
    gates = [
        dict(kind="fir", set=2, beats=6000, work=0, adapt=1),
        dict(kind="keep", set=2, beats=300, work=1, adapt=1),
        dict(kind="restore", set=2, beats=300, work=0, adapt=1),
        dict(kind="joint", set=9, beats=8000, work=0, adapt=1),
        dict(kind="limit", set=9, beats=3000, work=0, adapt=1),
        dict(kind="held", set=9, beats=400, work=1, adapt=1),
        dict(kind="off", set=9, beats=400, work=1, adapt=0),
    ]
    # A gate cut by reset, then a gate that must load although its rows came from the working copy
    extra = [
        dict(kind="cut", set=9, beats=400, work=1, adapt=1),
        dict(kind="after", set=9, beats=300, work=1, adapt=1),
    ]
    gap = 160
    base = sum(g["beats"] for g in gates) + gap * (len(gates) + 1)
    more = sum(g["beats"] for g in extra) + gap * len(extra)
    total = base + more
    gates += extra

    # Draw bits and samples, each reader with its own noise, the reset gates from their own generator
    a = np.zeros(total * LANES)
    x = np.zeros((readers, total * LANES), dtype=int)
    for first_beat, count, source in ((0, base, rng), (base, more, np.random.default_rng(args.seed + 1))):
        bits = source.integers(0, 2, count * LANES + 64)
        symbols = 2.0 * bits - 1.0
        clean = np.zeros(count * LANES)
        for i, c in enumerate(CHANNEL):
            clean += c * symbols[32 - i + CURSOR:32 - i + CURSOR + count * LANES]
        span = slice(first_beat * LANES, (first_beat + count) * LANES)
        a[span] = symbols[32:32 + count * LANES]
        for r in range(readers):
            noisy = AMPLITUDE * clean + SIGMA * source.standard_normal(count * LANES)
            x[r][span] = np.clip(np.round(noisy), -128, 127).astype(int)

    # Mistuned start, a single centre tap on reader 0
    start = np.zeros((readers, TAPS), dtype=int)
    start[0, CENTRE] = int(round(16 * 256 / AMPLITUDE))

    def regressors(first, count):
        """FIR inputs of output beats first to first + count - 1, one row per bit."""
        k = np.arange(first * LANES, (first + count) * LANES)
        cols = []
        for r in range(readers):
            for j in range(TAPS):
                n = np.clip(k + CENTRE - j, 0, total * LANES - 1)
                cols.append(x[r][n] / 64.0)
        return k, np.stack(cols, axis=1)

    def fit_fir(first, count, g1, g2):
        k, m = regressors(first, count)
        d = 64 * a[k] + g1 * a[k - 1] + g2 * a[k - 2]
        h = np.linalg.lstsq(m, d, rcond=None)[0]
        return h.reshape(readers, TAPS)

    def fit_joint(first, count):
        k, m = regressors(first, count)
        m = np.concatenate([m, -a[k - 1][:, None], -a[k - 2][:, None]], axis=1)
        h = np.linalg.lstsq(m, 64 * a[k], rcond=None)[0]
        return h[:-2].reshape(readers, TAPS), h[-2], h[-1]

    lines = []
    first = gap
    joint = None
    for g in gates:
        reserved = [int(rng.integers(0, 1 << 62)) << 66 | int(rng.integers(0, 1 << 62))
                    for _ in range(5)]
        kind = g["kind"]
        expect_taps = np.zeros((readers, TAPS))
        expect_g = (0.0, 0.0)
        if kind == "fir":
            taps, g1, g2 = start, 38, 13
            ctrl = control(13, 12, 0, 1, 127, 127)
            expect_taps = fit_fir(first, g["beats"], g1, g2)
            expect_g = (g1, g2)
        elif kind in ("keep", "restore"):
            taps = start + rng.integers(-20, 21, start.shape)
            g1, g2 = 20, -7
            ctrl = control(13, 12, 1, 1, 127, 127)
            expect_taps = taps
            expect_g = (g1, g2)
        elif kind == "joint":
            taps, g1, g2 = start, 30, 8
            ctrl = control(13, 12, 0, 0, 127, 127)
            joint = fit_joint(first, g["beats"])
            expect_taps, expect_g = joint[0], (joint[1], joint[2])
        elif kind == "limit":
            limit = int(np.floor(joint[1])) - 8
            taps = np.round(joint[0]).astype(int)
            g1, g2 = limit, int(round(joint[2]))
            ctrl = control(13, 12, 1, 0, limit, 127)
            expect_taps = taps
            expect_g = (limit, joint[2])
        elif kind == "after":
            taps = start + 9
            g1, g2 = 17, -4
            ctrl = control(13, 12, 1, 1, 127, 127)
            expect_taps = taps
            expect_g = (g1, g2)
        else:
            taps = start - 7
            g1, g2 = 11, 3
            ctrl = control(13, 12, 0, 0, 127, 127)
        rows = rows_value(taps, g1, g2, ctrl, reserved)
        far = int(np.max(np.abs(expect_taps - start))) if kind in ("fir", "joint") else 0
        fields = [kind, g["set"], first, g["beats"], g["work"], g["adapt"], far]
        fields += ["%032x" % v for v in rows]
        fields += ["%.3f" % v for v in expect_taps.reshape(-1)]
        fields += ["%.3f" % v for v in expect_g]
        lines.append(" ".join(str(f) for f in fields))
        print("eq_lms_case: gate %s set %d beats %d, start-to-fit distance %d LSB"
              % (kind, g["set"], g["beats"], far))
        first += g["beats"] + gap

    with open(args.out + "/gates.txt", "w") as f:
        f.write("%d\n" % len(gates))
        f.write("\n".join(lines) + "\n")
    with open(args.out + "/beats.hex", "w") as f:
        for b in range(total):
            word = 0
            for r in range(readers):
                for lane in range(LANES):
                    word |= (int(x[r][b * LANES + lane]) & 0xFF) << (8 * (LANES * r + lane))
            f.write("%0*x\n" % (16 * readers, word))
    print("eq_lms_case: %d beats for %d reader(s) written to %s" % (total, readers, args.out))


if __name__ == "__main__":
    main()
