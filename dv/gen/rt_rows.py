#!/usr/bin/env python3
"""Zone rows of a round-trip set, as the top-level tests program them."""
import argparse
import math

PRE_LEN = 200
SM1_LEN = 24
SM1_PATTERN = 0x6D9C37
PAD_LEN = 32
PAD_PATTERN = 0xC3A5
SYNC_MARGIN = 16
SYNC_LEN = 32
SM1_TOL = 2
PRE_GATE_BITS = 48
AGC_GAIN0 = 64
ASYM = -9


def parse():
    p = argparse.ArgumentParser(description=__doc__)
    p.add_argument("--set", type=int, required=True)
    p.add_argument("--ratio", type=float, required=True)
    p.add_argument("--seed", type=lambda s: int(s, 0), required=True, help="scrambler seed")
    p.add_argument("--iter-limit", type=int, default=20)
    p.add_argument("--budget", type=int, default=200000)
    p.add_argument("--sector-time", type=int, default=20000)
    p.add_argument("--commit-time", type=int, default=1000)
    p.add_argument("--global-cost", type=int, default=60000)
    p.add_argument("--global-limit", type=int, default=0)
    p.add_argument("--eq", required=True, help="rows file of dv/gen/rt_eq_fit.py")
    p.add_argument("--tap-scale", type=float, default=1.0, help="factor on every fitted FIR tap")
    p.add_argument("--target-offset", type=int, nargs=2, default=(0, 0), metavar=("G1", "G2"),
                   help="added to the fitted target taps, in 1/64")
    p.add_argument("--lms", type=int, nargs=4, metavar=("MU_FIR", "MU_TARGET", "G1_LIMIT", "G2_LIMIT"),
                   help="row 8, equalizer adaptation")
    p.add_argument("--det-adapt", type=int, nargs=2, metavar=("MU_PRED", "MU_BIAS"),
                   help="row 23, detector adaptation")
    p.add_argument("--weight-adapt", type=int, metavar="MU_WEIGHT",
                   help="row 23, adapt the detector weights and offsets with this step")
    p.add_argument("--reader-delay", type=float, default=0.0, help="row 0, reader 1 lag in samples")
    p.add_argument("--timing-gains", type=int, nargs=4, metavar=("KP", "KP_FRAC", "KI", "KI_FRAC"),
                   help="row 0 loop gains instead of the round-trip defaults")
    p.add_argument("--both-readers", action="store_true", help="row 0, timing recovery on both readers")
    p.add_argument("--acq-gains", type=int, nargs=5, default=(0, 0, 0, 0, 0),
                   metavar=("KP_ACQ", "KP_ACQ_FRAC", "KI_ACQ", "KI_ACQ_FRAC", "ACQ_LEN"),
                   help="row 0 acquisition gains and their length in units of 8 bits, ACQ_LEN 0 for none")
    p.add_argument("--out", required=True)
    return p.parse_args()


def field(value, low, width):
    return (value & ((1 << width) - 1)) << low


def signed(value, low, width):
    value = (value >> low) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def mistune(rows, scale, offset):
    """Scale the 16 taps of reader 0 and move the target, saturating to the field widths."""
    fir = rows.get(4, 0) | rows.get(5, 0) << 128
    for j in range(16):
        tap = int(round(signed(fir, 12 * j, 12) * scale))
        tap = max(-2048, min(2047, tap))
        fir = (fir & ~field(-1, 12 * j, 12)) | field(tap, 12 * j, 12)
    rows[4] = fir & ((1 << 128) - 1)
    rows[5] = (rows.get(5, 0) & ~((1 << 64) - 1)) | (fir >> 128)
    target = rows.get(7, 0)
    for i in range(2):
        g = max(-128, min(127, signed(target, 8 * i, 8) + offset[i]))
        target = (target & ~field(-1, 8 * i, 8)) | field(g, 8 * i, 8)
    rows[7] = target


def main():
    args = parse()
    rows = {}

    # Timing recovery with the round-trip gains, or the given ones
    kp = 12 if args.ratio < 1.35 else 11 if args.ratio < 2.0 else 10
    ki = 20 if args.ratio < 1.35 else 18
    kp_frac = ki_frac = 0
    if args.timing_gains:
        kp, kp_frac, ki, ki_frac = args.timing_gains
    ratio_q = int(math.floor(args.ratio * 4194304.0 + 0.5))
    freq_q = int(math.floor(16777216.0 / (4.0 * args.ratio) + 0.5))
    rows[0] = (field(ratio_q, 0, 24) | field(freq_q, 24, 24) | field(kp, 48, 5) | field(ki, 53, 5)
               | field(48, 58, 7) | field(-25, 65, 8) | field(18, 73, 8)
               | field(int(math.floor(args.reader_delay * 32 + 0.5)), 81, 8)
               | field(kp_frac, 89, 2) | field(ki_frac, 91, 2) | field(int(args.both_readers), 93, 1)
               | field(args.acq_gains[0], 94, 5) | field(args.acq_gains[2], 99, 5)
               | field(args.acq_gains[1], 104, 2) | field(args.acq_gains[3], 106, 2)
               | field(args.acq_gains[4], 108, 8))
    rows[1] = field(ASYM, 8, 8) | field(AGC_GAIN0, 16, 8)
    rows[2] = (field(PRE_LEN, 0, 12) | field(SM1_LEN, 16, 6) | field(SM1_PATTERN, 32, 32)
               | field(PAD_LEN, 64, 8) | field(PAD_PATTERN, 80, 16))
    rows[3] = (field(8, 0, 6) | field(PRE_LEN + SM1_LEN - 1 - PRE_GATE_BITS - SYNC_MARGIN, 64, 16)
               | field(SYNC_LEN, 80, 16) | field(SYNC_MARGIN, 96, 8) | field(SM1_TOL, 104, 4)
               | field(SM1_TOL, 108, 4))
    rows[24] = field(args.seed, 0, 16)
    rows[25] = (field(args.iter_limit, 0, 8) | field(args.budget, 8, 20) | field(args.sector_time, 28, 16)
                | field(args.commit_time, 44, 16) | field(args.global_cost, 60, 16)
                | field(args.global_limit, 76, 3))
    rows[26] = 0

    # Equalizer and detector rows of the fit
    with open(args.eq, encoding="ascii") as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            index, value = line.split()[:2]
            rows[int(index)] = int(value, 16)

    # Mistuned start and adaptation steps
    if args.tap_scale != 1.0 or args.target_offset != (0, 0):
        mistune(rows, args.tap_scale, args.target_offset)
    if args.lms:
        mu_fir, mu_target, g1_limit, g2_limit = args.lms
        rows[8] = field(mu_fir, 0, 4) | field(mu_target, 4, 4) | field(g1_limit, 10, 7) | field(g2_limit, 17, 7)
    if args.det_adapt:
        rows[23] = field(args.det_adapt[0], 0, 4) | field(args.det_adapt[1], 4, 4)
    if args.weight_adapt is not None:
        rows[23] = rows.get(23, 0) | field(args.weight_adapt, 10, 4) | field(1, 14, 1)

    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(f"# zone rows of set {args.set}, generated by dv/gen/rt_rows.py\n")
        for index in sorted(rows):
            handle.write(f"{args.set} {index} {rows[index]:032x}\n")
    print(f"rt_rows: set {args.set}, {len(rows)} rows, written {args.out}")


if __name__ == "__main__":
    main()
