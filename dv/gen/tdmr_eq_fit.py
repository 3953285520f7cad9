#!/usr/bin/env python3
"""Two-reader equalizer and detector zone rows fitted to the channel generator's read-back."""
import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import channel  # noqa: E402

TAPS = 16
CENTRE = 8
CONDITIONS = 32
CONDITION_BITS = 40
ADC_SCALE = 24.0
MARGIN = 24


def parse():
    p = argparse.ArgumentParser(description=__doc__)
    p.add_argument("--pw50", type=float, default=2.5, help="Lorentzian PW50 in bits")
    p.add_argument("--jitter", type=float, default=0.02, help="rms transition jitter in bits")
    p.add_argument("--snr", type=float, default=26.0, help="reader 0 transition peak over noise rms, dB")
    p.add_argument("--snr1", type=float, help="reader 1 SNR in dB, --snr if omitted")
    p.add_argument("--cross", type=float, nargs=2, default=(0.0, 0.0), metavar=("R0", "R1"))
    p.add_argument("--iti", type=float, default=0.0)
    p.add_argument("--alone", action="store_true", help="fit reader 0 alone and leave reader 1's taps zero")
    p.add_argument("--bits", type=int, default=40000, help="training bits")
    p.add_argument("--seed", type=int, default=7)
    p.add_argument("--out", required=True, help="output file of zone rows")
    return p.parse_args()


def baud_samples(args):
    """Both readers' conditioned samples (8-bit scale) at the bit centres, and the symbols."""
    rng = np.random.default_rng(args.seed)
    model = argparse.Namespace(pw50=args.pw50, jitter=args.jitter, cross=args.cross, iti=args.iti)
    symbols = 2.0 * rng.integers(0, 2, args.bits) - 1.0

    # Read track at bit period 1, so sample n lies on the centre of bit n for both readers
    track, jitter = channel.render(symbols, 0, 1.0, 0.0, model, rng, 0, args.bits, 0.0)

    # Adjacent tracks with their own data and a random phase
    sides = []
    for _ in range(2):
        data = 2.0 * rng.integers(0, 2, args.bits + 2 * MARGIN) - 1.0
        phase = float(rng.uniform(0.0, 1.0))
        sides.append(channel.render(data, -MARGIN, 1.0, phase, model, rng, 0, args.bits, 0.0)[0])

    readers = []
    for r in range(2):
        main, minus, plus = channel.track_weights(model, r)
        snr = args.snr if r == 0 or args.snr1 is None else args.snr1
        x = main * track + minus * sides[0] + plus * sides[1]
        x = x + 10.0 ** (-snr / 20.0) * rng.standard_normal(args.bits)
        readers.append(4.0 * np.clip(np.floor(ADC_SCALE * x + 0.5), -32, 31))
    return readers, symbols, jitter


def regressors(readers, symbols, delay):
    """Rows of FIR inputs x_r(n + 8 - j) and the past symbols of the target."""
    index = np.arange(MARGIN, len(symbols) - MARGIN)
    fir = np.stack([x[index + CENTRE - j] for x in readers for j in range(TAPS)], axis=1)
    return fir, symbols[index - delay], symbols[index - delay - 1], symbols[index - delay - 2]


def fit(readers, symbols, delay):
    """Joint least squares for taps (real, output LSBs) and g1, g2."""
    fir, now, past1, past2 = regressors(readers, symbols, delay)
    taps = fir.shape[1]
    matrix = np.concatenate([fir / 256.0, -16.0 * past1[:, None], -16.0 * past2[:, None]], axis=1)
    solution, _, _, _ = np.linalg.lstsq(matrix, 16.0 * now, rcond=None)
    return solution[taps], solution[taps + 1]


def quantized(readers, symbols, delay, g1_q, g2_q):
    """Refit the taps for the quantized target and measure the error in y LSBs."""
    fir, now, past1, past2 = regressors(readers, symbols, delay)
    target = 16.0 * now + g1_q / 4.0 * past1 + g2_q / 4.0 * past2
    taps, _, _, _ = np.linalg.lstsq(fir / 256.0, target, rcond=None)
    taps_q = np.clip(np.round(taps), -2048, 2047).astype(np.int64)
    y = np.clip(np.floor((fir @ taps_q + 128) / 256.0), -128, 127)
    error = 4.0 * y - 4.0 * target
    return taps_q, float(np.sqrt(np.mean(error * error)))


def pack_rows(taps, g1, g2, weight):
    """Zone rows 4 to 8 and 12 to 22 as 128-bit integers, reader 1's taps from bit 192."""
    rows = {}
    fir = 0
    for j, tap in enumerate(taps):
        fir |= (int(tap) & 0xFFF) << (12 * j)
    for r in range(3):
        rows[4 + r] = (fir >> (128 * r)) & ((1 << 128) - 1)
    rows[7] = (g1 & 0xFF) | (g2 & 0xFF) << 8
    rows[8] = 0
    vector = 0
    for c in range(CONDITIONS):
        vector |= (weight & 0xFF) << (CONDITION_BITS * c + 27)
    for r in range(10):
        rows[12 + r] = (vector >> (128 * r)) & ((1 << 128) - 1)
    rows[22] = 0x3
    return rows


def main():
    args = parse()
    readers, symbols, _ = baud_samples(args)
    used = readers[:1] if args.alone else readers

    # Pick the target delay with the smallest error
    best = None
    for delay in range(-2, 3):
        g1, g2 = fit(used, symbols, delay)
        if abs(g1) >= 1.95 or abs(g2) >= 1.95:
            continue
        g1_q = int(math.floor(64.0 * g1 + 0.5))
        g2_q = int(math.floor(64.0 * g2 + 0.5))
        taps_q, sigma = quantized(used, symbols, delay, g1_q, g2_q)
        print(f"tdmr_eq_fit: delay {delay:+d} target [1, {g1_q / 64:.3f}, {g2_q / 64:.3f}] "
              f"error {sigma:.2f} quarter LSBs")
        if best is None or sigma < best[0]:
            best = (sigma, delay, taps_q, g1_q, g2_q)
    if best is None:
        raise SystemExit("tdmr_eq_fit: no target delay gives a usable fit")
    sigma, delay, taps_q, g1_q, g2_q = best
    if args.alone:
        taps_q = np.concatenate([taps_q, np.zeros(TAPS, dtype=np.int64)])

    # Plain Euclidean metric, one LLR LSB near half a nat
    weight = int(min(255, max(1, math.floor(16384.0 / (sigma * sigma) + 0.5))))
    rows = pack_rows(taps_q, g1_q, g2_q, weight)

    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("# generated by python3 dv/gen/tdmr_eq_fit.py " + " ".join(sys.argv[1:]) + "\n")
        handle.write(f"# delay {delay} g1 {g1_q} g2 {g2_q} weight {weight} error {sigma:.2f} "
                     f"taps {' '.join(str(int(t)) for t in taps_q)}\n")
        for row in sorted(rows):
            handle.write(f"{row} {rows[row]:032x}\n")
    print(f"tdmr_eq_fit: {'reader 0 alone' if args.alone else 'both readers'}, delay {delay}, "
          f"G1 {g1_q}, G2 {g2_q}, W {weight}, error {sigma:.2f}, written {args.out}")


if __name__ == "__main__":
    main()
