#!/usr/bin/env python3
"""Read-back channel generator."""
import argparse
import math
import shlex
import sys

import numpy as np

LANES = 8
PATTERN = (1, 1, 0, 0)
PRE_GATE_BITS = 48
ADC_SCALE = 24.0

# Recommended acquisition gains below 1.35 and from 1.35: KP_ACQ, KP_ACQ_FRAC, KI_ACQ, KI_ACQ_FRAC, ACQ_LEN
RECOMMENDED_ACQ = ((12, 3, 19, 3, 16), (11, 2, 19, 3, 32))


def parse():
    p = argparse.ArgumentParser(description=__doc__)
    p.add_argument("--ratio", type=float, default=1.5, help="nominal samples per bit")
    p.add_argument("--offset", type=float, default=0.0, help="bit-rate offset, 0.003 is +0.3%%")
    p.add_argument("--pw50", type=float, default=2.5, help="Lorentzian PW50 in bits")
    p.add_argument("--jitter", type=float, default=0.02, help="rms transition jitter in bits")
    p.add_argument("--snr", type=float, default=26.0, help="transition peak over noise rms, dB")
    p.add_argument("--asym", type=float, default=0.05, help="MR asymmetry coefficient")
    p.add_argument("--phase", type=float, default=0.5, help="first bit centre after the gate, bits")
    p.add_argument("--pattern", type=int, default=0, help="preamble pattern phase at the gate")
    p.add_argument("--pre-bits", type=int, default=96, help="preamble bits from the gate")
    p.add_argument("--bits", type=int, default=1200, help="bits from the gate")
    p.add_argument("--bits-file", help="written bits, one line per cycle: count then hex bits")
    p.add_argument("--readers", type=int, default=1, choices=(1, 2))
    p.add_argument("--reader-delay", type=float, default=0.0, help="reader 1 lag in samples")
    p.add_argument("--cross", type=float, nargs=2, default=(0.0, 0.0), metavar=("R0", "R1"),
                   help="cross-track offset of each reader in track pitches, positive towards track +1")
    p.add_argument("--iti", type=float, default=0.0,
                   help="side reading of each adjacent track at zero offset, as a fraction of the signal")
    p.add_argument("--adjacent-format", choices=("data", "sector"), default="data",
                   help="adjacent tracks carry random data throughout, or a sector of the read "
                   "track's format (preamble, then random data) beside each gate")
    p.add_argument("--adjacent-offset", type=float, default=0.0,
                   help="each adjacent track's own bit-rate offset, drawn uniformly within +/- this, "
                   "0 writes it at the gate's rate")
    p.add_argument("--adjacent-skew", type=float, default=0.0,
                   help="start of each adjacent sector, drawn uniformly within +/- this many bits of "
                   "the read track's (sector format)")
    p.add_argument("--snr1", type=float, help="reader 1 electronics SNR in dB, --snr if omitted")
    p.add_argument("--lead", type=int, default=40, help="cycles before the gate")
    p.add_argument("--tail", type=int, default=80, help="cycles after the gate")
    p.add_argument("--seed", type=int, default=1)
    p.add_argument("--kp", type=int, help="phase gain exponent, by ratio if omitted")
    p.add_argument("--ki", type=int, help="frequency gain exponent, by ratio if omitted")
    p.add_argument("--recommended-gains", action="store_true",
                   help="take the zone field table's gains by ratio, else the earlier ones")
    p.add_argument("--kp-frac", type=int, help="phase gain mantissa, by ratio if omitted")
    p.add_argument("--ki-frac", type=int, help="frequency gain mantissa, by ratio if omitted")
    p.add_argument("--acq-gains", type=int, nargs=5,
                   metavar=("KP_ACQ", "KP_ACQ_FRAC", "KI_ACQ", "KI_ACQ_FRAC", "ACQ_LEN"),
                   help="acquisition gains and their length in units of 8 bits, by ratio with "
                   "--recommended-gains, else ACQ_LEN 0 (off)")
    p.add_argument("--handover", type=int, default=48)
    p.add_argument("--both-readers", action="store_true",
                   help="set BOTH_READERS, so that the estimator and the tracking loop use both readers")
    p.add_argument("--weights", type=int, nargs=2, default=(0, 0), metavar=("WEIGHT0", "WEIGHT1"),
                   help="weights of the combined stream of the short path, in quarters (0 0 sums the terms)")
    p.add_argument("--threshold", type=int, default=18, help="slicer threshold of the short path")
    p.add_argument("--next-ratio", type=float, help="ratio of a second gate")
    p.add_argument("--next-offset", type=float, default=0.0)
    p.add_argument("--next-phase", type=float, default=0.25)
    p.add_argument("--next-pattern", type=int, default=3)
    p.add_argument("--next-reader-delay", type=float, help="reader 1 lag of a second gate, as the first if omitted")
    p.add_argument("--gap", type=int, default=1, help="cycles from the first stop to the next gate")
    p.add_argument("--asperity", action="append", default=[], metavar="GATE:BIT:BITS:HEIGHT:DECAY[:READERS]",
                   help="baseline pulse from bit BIT of gate GATE (from 1, BIT may be negative) for "
                   "BITS bits, HEIGHT in transition peaks, decaying with a time constant of DECAY bits, "
                   "on the readers listed in READERS (0, 1 or 01, every reader if omitted)")
    p.add_argument("--dropout", action="append", default=[], metavar="GATE:BIT:BITS:DEPTH[:READERS]",
                   help="signal scaled by 1 - DEPTH from bit BIT of gate GATE for BITS bits, on the "
                   "readers listed in READERS")
    p.add_argument("--out", required=True, help="output prefix")
    return p.parse_args()


def read_bits(path):
    """Read o_wr_bits lines (count, hex bits with bit 0 first in time)."""
    bits = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            count, value = line.split()[:2]
            word = int(value, 16)
            bits.extend((word >> i) & 1 for i in range(int(count)))
    return bits


def lorentz(x, pw50):
    u = 2.0 * x / pw50
    return 1.0 / (1.0 + u * u)


def render(symbols, start_bit, period, phase_bits, args, rng, first_sample, count, lag, jitter=None):
    """Sum jittered transitions into count samples starting at first_sample."""
    times = first_sample + np.arange(count, dtype=np.float64) - lag
    wave = np.zeros(count)
    if jitter is None:
        jitter = args.jitter * rng.standard_normal(len(symbols))
    reach = 40.0 * period
    for i in range(1, len(symbols)):
        amp = 0.5 * (symbols[i] - symbols[i - 1])
        if amp == 0.0:
            continue
        k = start_bit + i
        where = (phase_bits + k - 0.5 + jitter[i]) * period
        lo = max(0, int(math.floor(where - reach - times[0])))
        hi = min(count, int(math.ceil(where + reach - times[0])) + 1)
        if lo >= hi:
            continue
        wave[lo:hi] += amp * lorentz((times[lo:hi] - where) / period, args.pw50)
    return wave, jitter


def track_weights(args, reader):
    """Signal of the read track and side reading of tracks -1 and +1 for one reader."""
    offset = args.cross[reader]
    if abs(offset) >= 1.0 or args.iti < 0.0:
        raise SystemExit("channel: cross-track offsets must lie inside one pitch and --iti be positive")
    return 1.0 - abs(offset), args.iti + max(-offset, 0.0), args.iti + max(offset, 0.0)


def adjacent_draws(args, plans):
    """Draw each adjacent track's offset, skew and preamble phase beside each gate. The draws come
    from their own generator, so the data and jitter of the tracks do not depend on them."""
    rng = np.random.default_rng([args.seed, 3])
    draws = []
    for side in range(2):
        row = []
        for _ in plans:
            offset = float(rng.uniform(-args.adjacent_offset, args.adjacent_offset))
            skew = float(rng.uniform(-args.adjacent_skew, args.adjacent_skew))
            pattern = int(rng.integers(0, 4))
            row.append((offset, skew, pattern))
        draws.append(row)
    return draws


def adjacent_tracks(args, plans, cycles, delays, draws):
    """Read-back of tracks -1 and +1 for each reader. Each track has its own data and phase and
    is written at the bit period of the gate whose samples it joins, as a zone's tracks are,
    unless it draws an offset of its own."""
    rng = np.random.default_rng([args.seed, 1])
    waves = [[np.zeros(cycles * LANES) for _ in range(args.readers)] for _ in range(2)]
    for side in range(2):
        for index, (ratio, period, phase, payload, count, first, stop) in enumerate(plans):
            offset, skew, pattern = draws[side][index]
            if args.adjacent_offset > 0.0:
                period = ratio / (1.0 + offset)
            begin = first * LANES if index > 0 else 0
            end = plans[index + 1][5] * LANES if index + 1 < len(plans) else cycles * LANES
            bits = int(math.ceil((end - begin) / period)) + 2 * PRE_GATE_BITS
            symbols = 2.0 * rng.integers(0, 2, bits) - 1.0
            track_phase = float(rng.uniform(0.0, 1.0))
            jitter = args.jitter * rng.standard_normal(bits)

            # Lay a sector beside the gate: bit k of its preamble sits skew bits after bit k of the
            # read track's, with the pattern phase of its own
            origin = 0
            if args.adjacent_format == "sector":
                origin = begin - first * LANES
                track_phase = phase + skew
                bits = int(math.ceil((end - first * LANES) / period - track_phase)) + PRE_GATE_BITS + 2
                symbols = symbols[:bits] if bits <= len(symbols) else np.concatenate(
                    (symbols, 2.0 * rng.integers(0, 2, bits - len(symbols)) - 1.0))
                jitter = np.resize(jitter, bits)
                for k in range(-PRE_GATE_BITS, min(args.pre_bits, bits - PRE_GATE_BITS)):
                    symbols[k + PRE_GATE_BITS] = 2.0 * PATTERN[(k + pattern) % 4] - 1.0
            for r in range(args.readers):
                lag = delays[index] if r == 1 else 0.0
                waves[side][r][begin:end] = render(symbols, -PRE_GATE_BITS, period, track_phase, args,
                                                   rng, origin, end - begin, lag, jitter)[0]
    return waves


def gate_bits_of(args, rng, pattern, count):
    """Draw one sector's bits, the preamble running from before the gate."""
    if args.bits_file:
        return read_bits(args.bits_file)
    payload = []
    for k in range(-PRE_GATE_BITS, count):
        if k < args.pre_bits:
            payload.append(PATTERN[(k + pattern) % 4])
        else:
            payload.append(int(rng.integers(0, 2)))
    return payload


def zone_row(args, ratio, reader_delay):
    """Pack the timing recovery zone row with the gains for the ratio."""
    low = ratio < 1.35
    if args.recommended_gains:
        kp, kp_frac, ki, ki_frac = (12, 1, 21, 3) if low else (12, 2, 20, 2)
    else:
        kp, kp_frac = (12 if low else 11 if ratio < 2.0 else 10), 0
        ki, ki_frac = (20 if low else 18), 0
    kp = args.kp if args.kp is not None else kp
    ki = args.ki if args.ki is not None else ki
    kp_frac = args.kp_frac if args.kp_frac is not None else (0 if args.kp is not None else kp_frac)
    ki_frac = args.ki_frac if args.ki_frac is not None else (0 if args.ki is not None else ki_frac)
    if args.acq_gains is not None:
        acq = tuple(args.acq_gains)
    elif args.recommended_gains:
        acq = RECOMMENDED_ACQ[0] if low else RECOMMENDED_ACQ[1]
    else:
        acq = (0, 0, 0, 0, 0)
    ratio_q = int(math.floor(ratio * (1 << 22) + 0.5))
    pre_freq = int(math.floor((1 << 24) / (4.0 * ratio) + 0.5))
    delay_q = int(math.floor(reader_delay * 32 + 0.5)) & 0xFF
    return (ratio_q | pre_freq << 24 | kp << 48 | ki << 53 | args.handover << 58
            | ((-25) & 0xFF) << 65 | args.threshold << 73 | delay_q << 81 | kp_frac << 89 | ki_frac << 91
            | int(args.both_readers) << 93 | acq[0] << 94 | acq[2] << 99 | acq[1] << 104
            | acq[3] << 106 | acq[4] << 108 | args.weights[0] << 116 | args.weights[1] << 119)


def parse_event(text, fields, readers):
    """Split one event option into gate, bit, bits, the remaining numbers and its readers."""
    parts = text.split(":")
    if len(parts) not in (fields, fields + 1):
        raise SystemExit(f"channel: event '{text}' needs {fields} fields and may name its readers")
    hit = tuple(range(readers))
    if len(parts) == fields + 1:
        hit = tuple(sorted({int(r) for r in parts.pop()}))
        if not hit or hit[-1] >= readers:
            raise SystemExit(f"channel: event '{text}' names a reader the file does not have")
    return int(parts[0]), int(parts[1]), int(parts[2]), [float(v) for v in parts[3:]], hit


def place_events(args, plans):
    """Turn each event into a sample span on the file's grid."""
    events = []
    for kind, texts, fields in (("asperity", args.asperity, 5), ("dropout", args.dropout, 4)):
        for text in texts:
            gate, bit, bits, values, hit = parse_event(text, fields, args.readers)
            if not 1 <= gate <= len(plans) or bits <= 0:
                raise SystemExit(f"channel: event '{text}' names no gate")
            period, phase, first = plans[gate - 1][1], plans[gate - 1][2], plans[gate - 1][5]
            begin = first * LANES + int(math.ceil((phase + bit) * period))
            end = first * LANES + int(math.ceil((phase + bit + bits) * period))
            if begin < 0:
                raise SystemExit(f"channel: event '{text}' starts before the file")
            events.append((kind, gate, bit, bits, begin, end, values, period, hit))
    return events


def main():
    args = parse()
    rng = np.random.default_rng(args.seed)

    # Describe each gate: ratio, offset, first bit centre, pattern phase
    gates = [(args.ratio, args.offset, args.phase, args.pattern)]
    delays = [args.reader_delay]
    if args.next_ratio is not None:
        gates.append((args.next_ratio, args.next_offset, args.next_phase, args.next_pattern))
        delays.append(args.reader_delay if args.next_reader_delay is None else args.next_reader_delay)

    # Draw the bits and lay each gate on the sample grid
    plans = []
    start = args.lead
    for ratio, offset, phase, pattern in gates:
        period = ratio / (1.0 + offset)
        payload = gate_bits_of(args, rng, pattern, args.bits)
        count = len(payload) - PRE_GATE_BITS
        length = int(math.ceil(count * period / LANES))
        plans.append((ratio, period, phase, payload, count, start, start + length))
        start += length + args.gap
    cycles = plans[-1][6] + args.tail
    sigma = 10.0 ** (-args.snr / 20.0)
    events = place_events(args, plans)

    # Render each reader, switching sectors at the next gate's first sample. Reader 1 sees the
    # same written transitions as reader 0, so it reuses their jitter, and it draws everything of
    # its own from a second generator to leave reader 0 as the one-reader output.
    weights = [track_weights(args, r) for r in range(args.readers)]
    sides = any(w[1] != 0.0 or w[2] != 0.0 for w in weights)
    if args.adjacent_offset < 0.0 or args.adjacent_skew < 0.0:
        raise SystemExit("channel: --adjacent-offset and --adjacent-skew are magnitudes")
    draws = adjacent_draws(args, plans)
    adjacent = adjacent_tracks(args, plans, cycles, delays, draws) if sides else None
    reader_rng = np.random.default_rng([args.seed, 2])
    sigma1 = 10.0 ** (-(args.snr if args.snr1 is None else args.snr1) / 20.0)
    jitters = []
    readers = []
    for r in range(args.readers):
        wave = np.zeros(cycles * LANES)
        for index, (ratio, period, phase, payload, count, first, stop) in enumerate(plans):
            lag = delays[index] if r == 1 else 0.0
            begin = first * LANES if index > 0 else 0
            end = plans[index + 1][5] * LANES if index + 1 < len(plans) else cycles * LANES
            symbols = np.array([2.0 * b - 1.0 for b in payload])
            wave[begin:end], jitter = render(symbols, -PRE_GATE_BITS, period, phase, args, rng,
                                             begin - first * LANES, end - begin, lag,
                                             jitters[index] if r > 0 else None)
            if r == 0:
                jitters.append(jitter)

        # Scale by the reader's position over the track and add the adjacent tracks
        main, minus, plus = weights[r]
        if main != 1.0:
            wave *= main
        if minus != 0.0:
            wave += minus * adjacent[0][r]
        if plus != 0.0:
            wave += plus * adjacent[1][r]

        # Fade the signal over each drop-out
        for kind, gate, bit, bits, begin, end, values, period, hit in events:
            if kind == "dropout" and r in hit:
                wave[begin:min(end, len(wave))] *= 1.0 - values[0]
        if r == 0:
            y = wave + args.asym * wave * wave + sigma * rng.standard_normal(len(wave))
        else:
            y = wave + args.asym * wave * wave + sigma1 * reader_rng.standard_normal(len(wave))

        # Add each asperity as a decaying baseline pulse
        for kind, gate, bit, bits, begin, end, values, period, hit in events:
            if kind == "asperity" and r in hit:
                stop = min(end, len(y))
                elapsed = np.arange(stop - begin, dtype=np.float64) / (values[1] * period)
                y[begin:stop] += values[0] * np.exp(-elapsed)
        q = np.clip(np.floor(ADC_SCALE * y + 0.5), -32, 31).astype(np.int64)
        readers.append(4 * q)

    command = "python3 dv/gen/channel.py " + " ".join(shlex.quote(a) for a in sys.argv[1:])
    header = f"# generated by {command}\n"

    # Write the samples, one cycle per line, lane 0 in the low byte
    with open(args.out + ".samples", "w", encoding="ascii") as handle:
        handle.write(header)
        handle.write(f"# cycles {cycles} readers {args.readers} gate {plans[0][5]} "
                     f"stop {plans[0][6]}\n")
        for plan in plans[1:]:
            handle.write(f"# next gate {plan[5]} stop {plan[6]}\n")
        for c in range(cycles):
            words = []
            for r in range(args.readers):
                word = 0
                for lane in range(LANES):
                    word |= (int(readers[r][c * LANES + lane]) & 0xFF) << (8 * lane)
                words.append(f"{word:016x}")
            handle.write(" ".join(words) + "\n")

    # Write the true bit centres in samples from each gate's first sample
    for index, (ratio, period, phase, payload, count, first, stop) in enumerate(plans):
        suffix = ".truth" if index == 0 else f".truth{index + 1}"
        with open(args.out + suffix, "w", encoding="ascii") as handle:
            handle.write(header)
            handle.write(f"# bits {count} period {period:.9f}\n")
            for k in range(count):
                handle.write(f"{(phase + k) * period:.6f}\n")

    # Write the sample span of every event
    if events:
        with open(args.out + ".events", "w", encoding="ascii") as handle:
            handle.write(header)
            # Name the readers of each event in a last column of a two-reader file only
            if args.readers == 1:
                handle.write("# kind gate bit bits first_sample end_sample (end excluded)\n")
            else:
                handle.write("# kind gate bit bits first_sample end_sample (end excluded) readers\n")
            for kind, gate, bit, bits, begin, end, values, period, hit in events:
                readers_column = "" if args.readers == 1 else " " + "".join(str(r) for r in hit)
                handle.write(f"{kind} {gate} {bit} {bits} {begin} {end}{readers_column}\n")

    # Write each adjacent track's draws beside each gate
    if sides and (args.adjacent_format == "sector" or args.adjacent_offset > 0.0):
        with open(args.out + ".adjacent", "w", encoding="ascii") as handle:
            handle.write(header)
            handle.write(f"# format {args.adjacent_format}\n# track gate offset skew_bits pattern\n")
            for side, name in ((0, "-1"), (1, "+1")):
                for index, (offset, skew, pattern) in enumerate(draws[side]):
                    handle.write(f"{name} {index + 1} {offset:+.6f} {skew:+.4f} {pattern}\n")

    # Write one zone row per gate
    with open(args.out + ".zone", "w", encoding="ascii") as handle:
        handle.write(header)
        for plan, delay in zip(plans, delays):
            handle.write(f"{zone_row(args, plan[0], delay):032x}\n")

    print(f"channel: {cycles} cycles, {len(plans)} gate(s), {len(events)} event(s), "
          f"ratio {args.ratio}, offset {args.offset:+.4f}, written {args.out}.samples/.truth/.zone")


if __name__ == "__main__":
    main()
