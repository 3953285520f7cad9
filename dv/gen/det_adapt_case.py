#!/usr/bin/env python3
"""Equalized samples, zone rows and least-squares predictors for the detector adaptation test."""
import argparse

import numpy as np

LANES = 8
CONDITIONS = 32
G1 = 32
G2 = 0
RHO = 0.5
SIGMA = 3.0
WEIGHT = 84
ROW_BITS = 128

# Weight sectors: ideal target, white noise whose rms in y LSBs depends on the last two transitions
WEIGHT_SIGMA = (2.0, 2.5, 3.0, 3.5)
WEIGHT_MU = 14
WEIGHT_TAIL_BEATS = 2048
ERROR_MAX = 511


def parse():
    p = argparse.ArgumentParser(description=__doc__)
    p.add_argument("--seed", type=int, default=23)
    p.add_argument("--out", required=True, help="output folder")
    return p.parse_args()


def pack_conditions(p, bias, weight, offset):
    """Rows 12 to 21 as ten 128-bit integers."""
    vector = 0
    for c in range(CONDITIONS):
        field = ((p[c][0] & 0x7F) | ((p[c][1] & 0x7F) << 7) | ((p[c][2] & 0x7F) << 14)
                 | ((bias[c] & 0x3F) << 21) | ((weight[c] & 0xFF) << 27) | ((offset[c] & 0x1F) << 35))
        vector |= field << (40 * c)
    mask = (1 << ROW_BITS) - 1
    return [(vector >> (ROW_BITS * r)) & mask for r in range(10)]


def noise_samples(y, bits, first, count, g1=G1, g2=G2):
    """Condition, noise without bias and the three past noise samples of every eligible bit."""
    a = 2 * bits - 1
    rows = []
    for k in range(first + 4, first + count):
        b = bits[k - 4:k + 1]
        cond = 16 * b[0] + 8 * b[1] + 4 * b[2] + 2 * b[3] + b[4]
        n0 = 4 * y[k] - (64 * a[k] + g1 * a[k - 1] + g2 * a[k - 2])
        n1 = 4 * y[k - 1] - (64 * a[k - 1] + g1 * a[k - 2] + g2 * a[k - 3])
        n2 = 4 * y[k - 2] - (64 * a[k - 2] + g1 * a[k - 3] + g2 * a[k - 4])
        n3 = 4 * y[k - 3] - (64 * a[k - 3] + g1 * a[k - 4])
        rows.append((cond, n0, n1, n2, n3))
    return np.array(rows, dtype=float)


def main():
    args = parse()
    rng = np.random.default_rng(args.seed)

    # Sectors: kind, set, beats (the last one is the stop beat), copy flag, adapt flag
    sectors = [
        dict(kind="adapt", set=4, beats=8192, work=0, adapt=1),
        dict(kind="keep", set=4, beats=256, work=1, adapt=1),
        dict(kind="restore", set=4, beats=256, work=0, adapt=1),
        dict(kind="off", set=7, beats=256, work=0, adapt=0),
    ]
    # A sector cut by reset, then one that must load although its rows came from the working copy
    extra = [
        dict(kind="cut", set=7, beats=256, work=1, adapt=1),
        dict(kind="after", set=7, beats=256, work=1, adapt=1),
    ]
    # Weight adaptation with frozen predictors and biases, then a sector that keeps its live values
    weighted = [
        dict(kind="weights", set=9, beats=8192, work=0, adapt=1),
        dict(kind="wkeep", set=9, beats=256, work=1, adapt=1),
    ]
    base_bits = sum(s["beats"] for s in sectors) * LANES + 64
    extra_bits = sum(s["beats"] for s in extra) * LANES
    weighted_bits = sum(s["beats"] for s in weighted) * LANES
    sectors += extra + weighted

    # Condition biases in y LSBs and AR(1) noise, the reset sectors from their own generator
    bias_true = np.round(2.0 * np.sin(np.arange(CONDITIONS) * 0.7)).astype(int)
    parts = []
    for count, source in ((base_bits, rng), (extra_bits, np.random.default_rng(args.seed + 1))):
        part_bits = source.integers(0, 2, count)
        part_a = 2 * part_bits - 1
        w = np.zeros(count)
        for k in range(1, count):
            w[k] = RHO * w[k - 1] + SIGMA * source.standard_normal()
        part_y = np.zeros(count, dtype=int)
        for k in range(4, count):
            cond = (16 * part_bits[k - 4] + 8 * part_bits[k - 3] + 4 * part_bits[k - 2]
                    + 2 * part_bits[k - 1] + part_bits[k])
            level = (64 * part_a[k] + G1 * part_a[k - 1] + G2 * part_a[k - 2]) / 4.0
            part_y[k] = int(np.clip(np.round(level + bias_true[cond] + w[k]), -128, 127))
        parts.append((part_bits, part_y))
    source = np.random.default_rng(args.seed + 2)
    part_bits = source.integers(0, 2, weighted_bits)
    part_a = 2 * part_bits - 1
    part_y = np.zeros(weighted_bits, dtype=int)
    for k in range(4, weighted_bits):
        cond = (16 * part_bits[k - 4] + 8 * part_bits[k - 3] + 4 * part_bits[k - 2]
                + 2 * part_bits[k - 1] + part_bits[k])
        sigma = WEIGHT_SIGMA[(part_bits[k] ^ part_bits[k - 1]) + 2 * (part_bits[k - 1] ^ part_bits[k - 2])]
        level = 16.0 * part_a[k] + bias_true[cond] + sigma * source.standard_normal()
        part_y[k] = int(np.clip(np.round(level), -128, 127))
    parts.append((part_bits, part_y))
    bits = np.concatenate([p[0] for p in parts])
    y = np.concatenate([p[1] for p in parts])

    lines = []
    weight_lines = []
    first = 64
    weight = [WEIGHT] * CONDITIONS
    offset = [0] * CONDITIONS
    for s in sectors:
        count = (s["beats"] - 1) * LANES
        fit = np.zeros((CONDITIONS, 4))
        hits = np.zeros(CONDITIONS, dtype=int)
        g1 = 0 if s["kind"] in ("weights", "wkeep") else G1
        if s["kind"] in ("weights", "wkeep"):
            # Predictors zero and biases at their true values, both frozen
            p = [[0, 0, 0] for _ in range(CONDITIONS)]
            bias = [int(v) for v in bias_true]
            for c in range(CONDITIONS):
                fit[c] = [bias[c]] + p[c]
            if s["kind"] == "weights":
                # Mean squared prediction error of each condition over the sector's last beats
                tail = WEIGHT_TAIL_BEATS * LANES
                samples = noise_samples(y, bits, first + count - tail, tail, g1=0, g2=0)
                power = np.zeros(CONDITIONS)
                for c in range(CONDITIONS):
                    sel = samples[samples[:, 0] == c]
                    hits[c] = len(sel)
                    error = np.clip(sel[:, 1] - 4 * bias[c], -ERROR_MAX, ERROR_MAX)
                    power[c] = np.mean(error ** 2)
                for c in range(CONDITIONS):
                    weight_lines.append("%d %.4f %.4f" % (c, 16384.0 / power[c],
                                                          4.0 * np.log(power[c] / power.min())))
        elif s["kind"] == "adapt":
            p = [[0, 0, 0] for _ in range(CONDITIONS)]
            bias = [0] * CONDITIONS
            samples = noise_samples(y, bits, first, count)
            for c in range(CONDITIONS):
                sel = samples[samples[:, 0] == c]
                hits[c] = len(sel)
                m = np.stack([4.0 * np.ones(len(sel)), sel[:, 2] / 64, sel[:, 3] / 64,
                              sel[:, 4] / 64], axis=1)
                fit[c] = np.linalg.lstsq(m, sel[:, 1], rcond=None)[0]
        else:
            p = [[int(v) for v in rng.integers(-20, 21, 3)] for _ in range(CONDITIONS)]
            bias = [int(v) for v in rng.integers(-6, 7, CONDITIONS)]
            for c in range(CONDITIONS):
                fit[c] = [bias[c]] + p[c]
        rows = pack_conditions(p, bias, weight, offset)
        target = int(rng.integers(0, 1 << 62)) << 16 | ((G2 & 0xFF) << 8) | (g1 & 0xFF)
        control = 13 | (13 << 4)
        if s["kind"] in ("keep", "restore", "after", "weights", "wkeep"):
            control |= (1 << 8) | (1 << 9)
        if s["kind"] == "weights":
            control |= (WEIGHT_MU << 10) | (1 << 14)
        far = int(np.max(np.abs(fit[:, 1:]))) if s["kind"] == "adapt" else 0
        fields = [s["kind"], s["set"], first // LANES, s["beats"], s["work"], s["adapt"], far]
        fields += ["%032x" % v for v in rows] + ["%032x" % target, "%032x" % control]
        fields += ["%.3f" % v for v in fit.reshape(-1)] + ["%d" % h for h in hits]
        lines.append(" ".join(str(f) for f in fields))
        print("det_adapt_case: sector %s set %d, %d beats, largest fitted predictor %d LSB"
              % (s["kind"], s["set"], s["beats"], far))
        first += s["beats"] * LANES

    with open(args.out + "/sectors.txt", "w") as f:
        f.write("%d\n" % len(sectors))
        f.write("\n".join(lines) + "\n")
    with open(args.out + "/weights.txt", "w") as f:
        f.write("\n".join(weight_lines) + "\n")
    with open(args.out + "/beats.hex", "w") as f:
        for beat in range(first // LANES):
            word = 0
            for lane in range(LANES):
                word |= (int(y[beat * LANES + lane]) & 0xFF) << (8 * lane)
            f.write("%016x\n" % word)
    print("det_adapt_case: %d beats written to %s" % (first // LANES, args.out))


if __name__ == "__main__":
    main()
