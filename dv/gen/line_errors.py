#!/usr/bin/env python3
"""Line detector bit errors of one gate, from read_chain --llr-out and the written bits."""
import argparse
import os
import sys

LLR_W = 6


def parse():
    p = argparse.ArgumentParser(description=__doc__)
    p.add_argument("--bits", required=True, help="written bits, one line per cycle: count then hex bits")
    p.add_argument("--header", type=int, required=True, help="written bits ahead of the codeword")
    p.add_argument("--llr", required=True, help="first-pass LLR file of the gate")
    p.add_argument("--parity-rows", type=int, required=True, help="block rows of the base matrix")
    p.add_argument("--payload", type=int, default=32800, help="payload and CRC bits of a sector")
    return p.parse_args()


def read_bits(path):
    bits = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            count, value = line.split()[:2]
            word = int(value, 16)
            bits.extend((word >> i) & 1 for i in range(int(count)))
    return bits


def read_llr(path):
    columns = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            if not line.startswith("l "):
                continue
            digits = line.split()[1]
            word = int(digits, 16)
            size = len(digits) * 4 // LLR_W
            values = []
            for k in range(size):
                value = (word >> (LLR_W * k)) & ((1 << LLR_W) - 1)
                values.append(value - (1 << LLR_W) if value >> (LLR_W - 1) else value)
            columns.append(values)
    if not columns:
        raise SystemExit(f"line_errors: no LLR lines in {path}")
    return columns


def main():
    args = parse()

    # A gate without a codeword writes no LLR file
    if not os.path.exists(args.llr):
        print("errors -1")
        return

    # Transmitted bit t sits at codeword bit t, or past the shortened payload bits
    columns = read_llr(args.llr)
    z = len(columns[0])
    llr = [value for column in columns for value in column]
    info = (len(columns) - args.parity_rows) * z
    sent = len(llr) - (info - args.payload)
    bits = read_bits(args.bits)
    if len(bits) < args.header + sent:
        raise SystemExit(f"line_errors: {args.bits} holds {len(bits)} bits, the codeword needs {args.header + sent}")

    # Count the signs that differ from the written bits
    errors = 0
    for t in range(sent):
        position = t if t < args.payload else t + info - args.payload
        errors += (llr[position] < 0) != bits[args.header + t]
    print(f"errors {errors}")


if __name__ == "__main__":
    sys.exit(main())
