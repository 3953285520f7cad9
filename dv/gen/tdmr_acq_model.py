#!/usr/bin/env python3
"""Double-precision two-reader acquisition model."""
import argparse
import math
import sys

import numpy as np

LANES = 8
FIRST_BIT = 96
LAST_BIT = 1119
TARGET = 0.04
TAP = -25.0
THRESHOLD = 18.0
HANDOVER = 48
READER_DELAY = 0.75
ESTIMATOR_LEAD = 34
ISSUE_LATENCY = 21
EQUALIZER_LATENCY = 9


def parse():
    p = argparse.ArgumentParser(description=__doc__)
    p.add_argument("--candidate", choices=("present", "a", "b", "c", "ca", "cb"), default="present",
                   help="present: terms of both readers summed; a: readers combined with weights 1 "
                   "and 1 ahead of one detector; b: detector on equalizer-grade decisions with the "
                   "equalizer's extra latency; c: frequency re-estimate; ca, cb: c with a or b")
    p.add_argument("--group", type=int, default=0, help="gates per point")
    p.add_argument("cases", nargs="+", help="case prefixes of dv/gen/channel.py")
    return p.parse_args()


def gains(ratio):
    """Recommended gains of the zone table, each exponent one higher for two summed readers."""
    if ratio < 1.35:
        kp, kpf, ki, kif, kpa, kpaf, kia, kiaf, length = 12, 1, 21, 3, 12, 3, 19, 3, 16
    else:
        kp, kpf, ki, kif, kpa, kpaf, kia, kiaf, length = 12, 2, 20, 2, 11, 2, 19, 3, 32
    gain = lambda k, m: (4 + m) * 2.0 ** (-(k + 1) - 2)
    return gain(kp, kpf), gain(ki, kif), gain(kpa, kpaf), gain(kia, kiaf), 8 * length


def read_case(prefix):
    """Samples of both readers, gate and stop cycles, true centres and period."""
    words = []
    gate = stop = None
    with open(prefix + ".samples", encoding="ascii") as handle:
        for line in handle:
            if line.startswith("# cycles"):
                fields = line.split()
                gate, stop = int(fields[6]), int(fields[8])
            if line.startswith("#"):
                continue
            words.append([int(w, 16) for w in line.split()])
    readers = []
    for r in range(2):
        raw = np.array([[(w[r] >> (8 * lane)) & 0xFF for lane in range(LANES)] for w in words],
                       dtype=np.int64).reshape(-1)
        readers.append(np.where(raw > 127, raw - 256, raw).astype(np.float64))
    centres = []
    period = None
    with open(prefix + ".truth", encoding="ascii") as handle:
        for line in handle:
            if line.startswith("# bits"):
                period = float(line.split()[4])
            elif not line.startswith("#"):
                centres.append(float(line))
    with open(prefix + ".zone", encoding="ascii") as handle:
        row = int([l for l in handle if not l.startswith("#")][0], 16)
    ratio = (row & 0xFFFFFF) / float(1 << 22)
    return readers, gate, stop, np.array(centres), period, ratio


def kernel(frac):
    """Six interpolator taps for a fraction of a sample, as the coefficient formula without rounding."""
    d = np.arange(6) - 2.0 - frac
    w = np.sinc(d) * (1.0 + np.cos(np.pi * d / 3.0)) / 2.0
    return w / w.sum()


def estimate(readers, base, ratio):
    """Six-window fit of the preamble fundamental on both readers: period and the centre of bit 48."""
    f = 1.0 / (4.0 * ratio)
    angles = []
    for k in range(6):
        lo, hi = math.ceil(16 * k * ratio), math.ceil(16 * (k + 1) * ratio)
        i = np.arange(lo, hi, dtype=np.float64)
        total = 0j
        for r, lag in ((0, 0.0), (1, READER_DELAY)):
            theta = (i - lag) * f
            hann = np.sin(np.pi * np.mod(theta, 4.0) / 4.0) ** 2
            total += np.sum(readers[r][base + lo:base + hi] * hann * np.exp(2j * np.pi * theta))
        angles.append(np.angle(total) / (2.0 * np.pi))

    # Fit peak positions in bits against window centres, unwrapped about the first window
    position = [4.0 * a for a in angles]
    unwrapped = [position[0]]
    for p in position[1:]:
        unwrapped.append(unwrapped[0] + ((p - unwrapped[0] + 2.0) % 4.0) - 2.0)
    t = np.array([16.0 * k + 8.0 for k in range(6)])
    slope, at48 = np.polyfit(t - 48.0, np.array(unwrapped), 1)

    # A peak drifting by slope bits per nominal bit means the true period is ratio / (1 - slope)
    est_period = ratio / (1.0 - slope)
    peak48 = at48 + 4.0 * round((48.0 - at48) / 4.0)
    return est_period, peak48 * ratio + 0.5 * est_period


def interpolate(x, position):
    base = math.floor(position)
    return float(np.dot(x[base - 2:base + 4], kernel(position - base)))


def run_gate(prefix, candidate):
    readers, gate, stop, centres, period, ratio = read_case(prefix)
    clean = None
    if candidate in ("b", "cb"):
        clean = read_case(prefix + "_clean")[0]
    kp, ki, kp_acq, ki_acq, span = gains(ratio)
    combine = candidate in ("a", "ca")
    reestimate = candidate in ("c", "ca", "cb")
    latency = EQUALIZER_LATENCY if candidate in ("b", "cb") else 0
    threshold = 2.0 * THRESHOLD if combine else THRESHOLD
    streams = 1 if combine else 2
    base = gate * LANES

    # Combined correction: issue cycle, new period two cycles later, step six cycles later
    est_period, centre48 = estimate(readers, base, ratio)
    last_word = (math.ceil(96 * ratio) - 1) // LANES
    issue = max(last_word - ESTIMATOR_LEAD + ISSUE_LATENCY, 1)
    cycles = int(math.ceil((LAST_BIT + 40) * ratio / LANES)) + 16
    end_cycle = stop - gate

    mu = 0.0
    bits = 0
    freq = 0.0
    phi = {}
    step_cycle = issue + 6
    span_end = None
    acq_sum = 0.0
    acq_done = not reestimate
    history = [[] for _ in range(streams)]
    clean_history = [[] for _ in range(streams)]
    tracked_history = []
    errors = {}
    instants = []
    for c in range(cycles):
        # Period from the frequency register of the previous cycle, then this cycle's register
        p = ratio + freq
        if c == issue + 1:
            freq = est_period - ratio
        else:
            source = c - 7 - latency
            update = errors.get(source)
            if update is not None:
                total, ki_now, acquiring = update
                freq += ki_now * total
                if not acq_done and acquiring:
                    acq_sum += kp_acq * total
                elif not acq_done and span_end is not None and total != 0.0:
                    # Add the mean phase correction per bit of the span once, after its last window
                    freq += acq_sum / span
                    acq_done = True

        offset = phi.get(c, 0.0) + phi.get(c + 1, 0.0)
        laid = []
        k = 0
        while mu + k * p < 8.0:
            laid.append(mu + k * p)
            k += 1
        first_bit = bits
        bits += len(laid)
        step = 0.0
        if c == step_cycle:
            here = base + 8 * c + mu
            step = (centre48 + base - here) % est_period
            span_end = first_bit + span
        mu = laid[-1] + p - 8.0 + phi.get(c, 0.0) + step if laid else mu - 8.0 + phi.get(c, 0.0)
        acquiring = span_end is not None and step_cycle < c < end_cycle and first_bit < span_end

        # Baud samples of the window and their tracked flags
        total = 0.0
        for j, position in enumerate(laid):
            where = base + 8 * c + position + offset
            instants.append(where - base)
            values = [interpolate(readers[0], where), interpolate(readers[1], where + READER_DELAY)]
            tracked = c > step_cycle and c < end_cycle and first_bit + j >= HANDOVER
            tracked_history.append(tracked)
            sources = [values[0] + values[1]] if combine else values
            ideal = None
            if clean is not None:
                ideal = [interpolate(clean[0], where), interpolate(clean[1], where + READER_DELAY)]
            for s in range(streams):
                history[s].append(sources[s])
                if ideal is not None:
                    clean_history[s].append(ideal[s])
                h = history[s]
                if len(h) < 4 or not all(tracked_history[-4:]):
                    continue

                # Short path on samples i - 2 to i + 1, term completed by sample i
                z_now = h[-2] + TAP / 64.0 * (h[-3] + h[-1])
                z_last = h[-3] + TAP / 64.0 * (h[-4] + h[-2])
                if ideal is not None:
                    g = clean_history[s]
                    y_now = g[-2] + TAP / 64.0 * (g[-3] + g[-1])
                    y_last = g[-3] + TAP / 64.0 * (g[-4] + g[-2])
                else:
                    y_now, y_last = z_now, z_last
                d_now = 1.0 if y_now > threshold else -1.0 if y_now < -threshold else 0.0
                d_last = 1.0 if y_last > threshold else -1.0 if y_last < -threshold else 0.0
                total += z_now * d_last - z_last * d_now

        # Phase now and frequency a cycle later from the window's terms, after the path's latency
        kp_now, ki_now = (kp_acq, ki_acq) if acquiring else (kp, ki)
        phi[c + 6 + latency] = kp_now * total
        errors[c] = (total, ki_now, acquiring)

    # Rms and slips over bits 96 to 1119
    square, n, slips, lead = 0.0, 0, 0, None
    for i, t in enumerate(instants):
        k = int(round((t - centres[0]) / period))
        if k < FIRST_BIT or k > LAST_BIT:
            continue
        if lead is not None and i - k != lead:
            slips += 1
        lead = i - k
        square += ((t - centres[k]) / period) ** 2
        n += 1
    return math.sqrt(square / n) if n else 1.0, n, slips


def main():
    args = parse()
    over = slipped = 0
    worst = 0.0
    point = []
    for prefix in args.cases:
        rms, n, slips = run_gate(prefix, args.candidate)
        if n < 900:
            print(f"tdmr_acq_model: FAIL too few instants measured in {prefix}")
            return 1
        print(f"tdmr_acq_model: {prefix} rms {100 * rms:.2f}% slips {slips}"
              f"{' OVER' if rms >= TARGET else ''}{' SLIPPED' if slips else ''}", flush=True)
        over += rms >= TARGET
        slipped += slips != 0
        worst = max(worst, rms)
        point.append((rms, slips))
        if args.group and len(point) == args.group:
            name = prefix.rsplit("_g", 1)[0]
            print(f"tdmr_acq_model: point {name} worst {100 * max(r for r, s in point):.2f}% over "
                  f"{sum(r >= TARGET for r, s in point)} slipped {sum(s != 0 for r, s in point)}")
            point = []
    print(f"tdmr_acq_model: candidate {args.candidate}, {len(args.cases)} gates, worst {100 * worst:.2f}%, "
          f"{over} at or above 4%, {slipped} slipped")
    return 0


if __name__ == "__main__":
    sys.exit(main())
