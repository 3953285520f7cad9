#!/usr/bin/env python3
"""Recovery job list of the two-reader re-decode test, for read_chain --rec-jobs."""
import argparse

TAPS = 16
TAP_W = 12
ROW_FIR = 4
ROW_TARGET = 7
CMD_LIMITS = 0x8
CMD_FIR_TARGET = 0x3


def parse():
    p = argparse.ArgumentParser(description=__doc__)
    p.add_argument("--eq-alone", required=True, help="rows of dv/gen/tdmr_eq_fit.py --alone")
    p.add_argument("--iter-limit", type=int, default=20)
    p.add_argument("--out", required=True)
    return p.parse_args()


def read_rows(path):
    rows = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            index, value = line.split()[:2]
            rows[int(index)] = int(value, 16)
    return rows


def job(command, limit, target, taps):
    """One job line: taps from index 31 down to 0, as the test writes them."""
    text = "".join(f"{taps[k]:03x}" for k in range(2 * TAPS - 1, -1, -1))
    return f"job 0 {command:x} {limit} 0 0 0 0 {target & 0xFF} {(target >> 8) & 0xFF} {text}"


def main():
    args = parse()
    rows = read_rows(args.eq_alone)

    # Reader 0's taps and the target of the reader 0 fit
    fir = 0
    for i in range(3):
        fir |= rows[ROW_FIR + i] << (128 * i)
    alone = [(fir >> (TAP_W * j)) & ((1 << TAP_W) - 1) for j in range(TAPS)]
    if any((fir >> (TAP_W * j)) & ((1 << TAP_W) - 1) for j in range(TAPS, 2 * TAPS)):
        raise SystemExit("tdmr_rec_jobs: the reader 0 fit has a reader 1 tap that is not zero")
    target = rows[ROW_TARGET] & 0xFFFF

    # Both readers with the slot's own settings, then reader 1 alone, then reader 0 alone
    lines = [job(CMD_LIMITS, args.iter_limit, 0, [0] * (2 * TAPS))]
    lines.append(job(CMD_FIR_TARGET, args.iter_limit, target, [0] * TAPS + alone))
    lines.append(job(CMD_FIR_TARGET, args.iter_limit, target, alone + [0] * TAPS))
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"tdmr_rec_jobs: {len(lines)} jobs, written {args.out}")


if __name__ == "__main__":
    main()
