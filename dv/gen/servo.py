#!/usr/bin/env python3
"""Servo wedge generator."""
import argparse
import math
import shlex
import sys

import numpy as np

LANES = 8
CELL = 8
ADC_SCALE = 24.0
SAM_PATTERN = 0xF289
MARK_CELL = 96
PRE_FIRST = -6
FIELD_BITS = 24
BURST_CELLS = 132
BURST_STARTS = (51, 185, 319, 453)
WINDOW_SKIP = 2
BURST_LEN = 128
BURST_SHIFT = 8
FILTER = (1.0, 2.0, 1.0)


def parse():
    p = argparse.ArgumentParser(description=__doc__)
    p.add_argument("--frames", type=int, default=6, help="servo gates in the file")
    p.add_argument("--tracks", help="comma-separated track numbers, random if omitted")
    p.add_argument("--sectors", help="comma-separated sector numbers, random if omitted")
    p.add_argument("--offsets", help="comma-separated reader offsets in tracks, random if omitted")
    p.add_argument("--drift", type=float, default=0.0003, help="cell rate error, 0.001 is +0.1%%")
    p.add_argument("--pw50", type=float, default=4.0, help="Lorentzian PW50 in samples")
    p.add_argument("--jitter", type=float, default=0.1, help="rms transition jitter in samples")
    p.add_argument("--snr", type=float, default=26.0, help="transition peak over noise rms, dB")
    p.add_argument("--asym", type=float, default=0.0, help="MR asymmetry coefficient")
    p.add_argument("--nomark", default="", help="comma-separated frame indices written without a mark")
    p.add_argument("--mark-errors", default="", help="frame:count pairs of flipped mark transitions")
    p.add_argument("--tolerance", type=int, default=2, help="SAM_TOL programmed in the zone row")
    p.add_argument("--acq-delay", type=int, default=0, help="ACQ_DELAY programmed in the zone row")
    p.add_argument("--short", default="", help="comma-separated frame indices whose gate falls early")
    p.add_argument("--inject", default="", help="frame:bit pairs with a spike on the bit's middle boundary")
    p.add_argument("--spike", type=float, default=1.5, help="spike height against the transition")
    p.add_argument("--space", type=int, default=40, help="cycles between a gate's end and the next gate")
    p.add_argument("--lead", type=int, default=30, help="cycles before the first gate")
    p.add_argument("--seed", type=int, default=1)
    p.add_argument("--out", required=True, help="output prefix")
    return p.parse_args()


def int_list(text, count, draw):
    if text:
        values = [int(v, 0) for v in text.split(",")]
        return [values[i % len(values)] for i in range(count)]
    return [draw() for _ in range(count)]


def float_list(text, count, draw):
    if text:
        values = [float(v) for v in text.split(",")]
        return [values[i % len(values)] for i in range(count)]
    return [draw() for _ in range(count)]


def index_set(text):
    return {int(v) for v in text.split(",") if v != ""}


def band_overlap(lo, hi, start, width, period=2.0):
    """Overlap of [lo, hi] with the bands [start + period n, start + period n + width)."""
    total = 0.0
    first = math.floor((lo - start) / period) - 1
    for n in range(first, first + 4):
        a = start + period * n
        total += max(0.0, min(hi, a + width) - max(lo, a))
    return total


def burst_weights(track, offset):
    """Read weights of bursts A, B, C, D for a one-track reader."""
    centre = track + offset
    lo, hi = centre - 0.5, centre + 0.5
    return (band_overlap(lo, hi, 0.0, 1.0), band_overlap(lo, hi, -1.0, 1.0),
            band_overlap(lo, hi, -0.5, 1.0), band_overlap(lo, hi, 0.5, 1.0))


def exact_ratios(samples, gate):
    """PES and QPES from an exact floating-point DFT of the quantized samples."""
    amps = []
    for first in BURST_STARTS:
        start = (gate + MARK_CELL + first + WINDOW_SKIP) * LANES
        window = samples[start:start + BURST_LEN * LANES].astype(np.float64)
        n = np.arange(len(window))
        amps.append(abs(np.sum(window * np.exp(-2j * np.pi * n / (2 * CELL)))))
    a, b, c, d = amps
    return ((a - b) / (a + b) if a + b > 0 else 0.0, (c - d) / (c + d) if c + d > 0 else 0.0)


def lorentz(x, pw50):
    u = 2.0 * x / pw50
    return 1.0 / (1.0 + u * u)


def mark_levels(last_level, flips):
    """Cell levels of the mark from its transition flags, bit 0 oldest, some flipped."""
    levels = []
    level = last_level
    for i in range(16):
        level ^= ((SAM_PATTERN >> i) & 1) ^ int(i in flips)
        levels.append(level)
    return levels


def frame_cells(track, sector, with_mark, flips):
    """Full-width cell levels from cell PRE_FIRST up to the last field cell."""
    cells = {}
    for k in range(PRE_FIRST, MARK_CELL - 15):
        cells[k] = (k - PRE_FIRST + 1) % 2
    last = cells[MARK_CELL - 16]
    if with_mark:
        marks = mark_levels(last, flips)
    else:
        marks = [(MARK_CELL - 15 + i - PRE_FIRST + 1) % 2 for i in range(16)]
    for i in range(16):
        cells[MARK_CELL - 15 + i] = marks[i]
    gray = track ^ (track >> 1)
    bits = [(gray >> (15 - i)) & 1 for i in range(16)] + [(sector >> (7 - i)) & 1 for i in range(8)]
    for i, b in enumerate(bits):
        cells[MARK_CELL + 1 + 2 * i] = b
        cells[MARK_CELL + 2 + 2 * i] = 1 - b
    return cells, bits


def first_mark(cells, tolerance, acq_delay):
    """First word whose noiseless transition flags match the mark within the tolerance."""
    first = 24 + acq_delay + 36 + 15
    for word in range(first, MARK_CELL + 31):
        errors = 0
        for i in range(16):
            k = word - 15 + i
            flag = int(cells.get(k, 0) != cells.get(k - 1, 0))
            errors += flag ^ ((SAM_PATTERN >> i) & 1)
        if errors <= tolerance:
            return word
    return None


def add_transitions(wave, levels, weight, first_cell, origin, period, args, rng):
    """Add the pulses of a level sequence that starts at first_cell."""
    reach = 12.0 * args.pw50
    for j in range(1, len(levels)):
        step = levels[j] - levels[j - 1]
        if step == 0:
            continue
        where = origin + (first_cell + j) * period + args.jitter * rng.standard_normal()
        lo = max(0, int(math.floor(where - reach)))
        hi = min(len(wave), int(math.ceil(where + reach)) + 1)
        times = np.arange(lo, hi, dtype=np.float64)
        wave[lo:hi] += weight * step * lorentz(times - where, args.pw50)


def main():
    args = parse()
    rng = np.random.default_rng(args.seed)
    nomark = index_set(args.nomark)
    mark_errors = {}
    for pair in args.mark_errors.split(","):
        if pair:
            frame, count = pair.split(":")
            mark_errors[int(frame)] = int(count)
    short = index_set(args.short)
    inject = {}
    for pair in args.inject.split(","):
        if pair:
            frame, bit = pair.split(":")
            inject.setdefault(int(frame), []).append(int(bit))

    tracks = int_list(args.tracks, args.frames, lambda: int(rng.integers(0, 1 << 16)))
    sectors = int_list(args.sectors, args.frames, lambda: int(rng.integers(0, 256)))
    offsets = float_list(args.offsets, args.frames, lambda: float(rng.uniform(-0.45, 0.45)))
    period = CELL * (1.0 + args.drift)
    last_word = MARK_CELL + max(s + WINDOW_SKIP + BURST_LEN for s in BURST_STARTS) - 1

    # Lay the gates out and draw each boundary phase
    plans = []
    start = args.lead
    for f in range(args.frames):
        phase = float(rng.uniform(-2.5, 2.5))
        length = last_word + 6
        # A short gate falls inside the bursts, but the wedge on the media is whole
        stop = start + (length if f not in short else MARK_CELL + 60)
        plans.append((start, stop, phase))
        start += length + args.space
    cycles = start + 10
    wave = np.zeros(cycles * LANES)
    rows = []

    # Write each wedge: full-width fields, then the bursts on their bands
    for f, (gate, stop, phase) in enumerate(plans):
        origin = gate * LANES + phase
        # Flip inner mark flags only, so the mark's last transition stays in place
        flips = set()
        if mark_errors.get(f, 0) > 0:
            flips = {int(i) for i in rng.choice(np.arange(1, 15), mark_errors[f], replace=False)}
        cells, bits = frame_cells(tracks[f], sectors[f], f not in nomark, flips)
        found = first_mark(cells, args.tolerance, args.acq_delay)
        if found not in (None, MARK_CELL):
            sys.exit(f"servo: frame {f} mark would match at word {found}, not {MARK_CELL}")
        if (found is None) != (f in nomark or mark_errors.get(f, 0) > args.tolerance):
            sys.exit(f"servo: frame {f} mark outcome differs from its layout")
        end_cell = MARK_CELL + BURST_STARTS[-1] + BURST_CELLS + 4
        full = [cells.get(k, 0) for k in range(PRE_FIRST - 1, end_cell)]
        full[0] = 1 - full[1]
        add_transitions(wave, full, 1.0, PRE_FIRST - 1, origin, period, args, rng)
        weights = burst_weights(tracks[f], offsets[f])
        for x, first in enumerate(BURST_STARTS):
            levels = [0] + [(j + 1) % 2 for j in range(BURST_CELLS)] + [0]
            add_transitions(wave, levels, weights[x], MARK_CELL + first - 1, origin, period, args,
                            rng)

        # Put a spike against the middle transition of each chosen bit
        slicer_wrong = []
        for bit in inject.get(f, []):
            cell = MARK_CELL + 2 + 2 * bit
            where = origin + cell * period
            sign = 1.0 if bits[bit] == 0 else -1.0
            times = np.arange(len(wave), dtype=np.float64)
            lo, hi = int(where) - 40, int(where) + 40
            wave[lo:hi] -= args.spike * sign * lorentz(times[lo:hi] - where, args.pw50)
            slicer_wrong.append((bit, sign))
        rows.append((f, gate, stop, phase, bits, weights, slicer_wrong))

    y = wave + args.asym * wave * wave
    y = y + 10.0 ** (-args.snr / 20.0) * rng.standard_normal(len(y))
    q = np.clip(np.floor(ADC_SCALE * y + 0.5), -32, 31).astype(np.int64)
    samples = 4 * q

    command = "python3 dv/gen/servo.py " + " ".join(shlex.quote(a) for a in sys.argv[1:])
    header = f"# generated by {command}\n"

    with open(args.out + ".samples", "w", encoding="ascii") as handle:
        handle.write(header)
        handle.write(f"# cycles {cycles} readers 1 frames {args.frames}\n")
        for c in range(cycles):
            word = 0
            for lane in range(LANES):
                word |= (int(samples[c * LANES + lane]) & 0xFF) << (8 * lane)
            handle.write(f"{word:016x}\n")

    # Write what each gate should yield, judged from the written pattern
    with open(args.out + ".truth", "w", encoding="ascii") as handle:
        handle.write(header)
        handle.write("# frame gate stop kind track sector mark pes qpes spikes slicer_wrong "
                     "pes_dft qpes_dft\n")
        for f, gate, stop, phase, bits, weights, spikes in rows:
            missed = f in nomark or mark_errors.get(f, 0) > args.tolerance
            kind = "nomark" if missed else "short" if f in short else "frame"
            a, b, c, d = weights
            pes = (a - b) / (a + b) if a + b > 0 else 0.0
            qpes = (c - d) / (c + d) if c + d > 0 else 0.0
            dft_pes, dft_qpes = exact_ratios(samples, gate)
            wrong = 0
            for bit, sign in spikes:
                cell = MARK_CELL + 2 + 2 * bit
                centre = gate * LANES + int(round(phase + cell * period))
                value = sum(w * samples[centre - 1 + i] for i, w in enumerate(FILTER))
                wrong += int(value * sign < 0)
            handle.write(f"{f} {gate} {stop} {kind} {tracks[f]} {sectors[f]} {MARK_CELL} "
                         f"{pes:.6f} {qpes:.6f} {len(spikes)} {wrong} "
                         f"{dft_pes:.6f} {dft_qpes:.6f}\n")

    # Write the servo rows the tests program
    row28 = (SAM_PATTERN | args.tolerance << 16 | BURST_SHIFT << 20 | args.acq_delay << 24 | 150 << 32
             | 300 << 48 | (MARK_CELL + 30) << 64)
    row29 = 0
    for x, first in enumerate(BURST_STARTS):
        row29 |= (first + WINDOW_SKIP) << (16 * x)
    row29 |= BURST_LEN << 64
    with open(args.out + ".zone", "w", encoding="ascii") as handle:
        handle.write(header)
        handle.write(f"{row28:032x}\n{row29:032x}\n")

    print(f"servo: {cycles} cycles, {args.frames} gate(s), drift {args.drift:+.4f}, "
          f"written {args.out}.samples/.truth/.zone")


if __name__ == "__main__":
    main()
