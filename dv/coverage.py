#!/usr/bin/env python3
"""Line and toggle coverage per unit from the merged lcov files of make coverage."""
import argparse
import os
import sys


def parse():
    p = argparse.ArgumentParser(description=__doc__)
    p.add_argument("--line", required=True)
    p.add_argument("--toggle", required=True)
    p.add_argument("--tests", required=True)
    p.add_argument("--target", type=float, default=90.0)
    return p.parse_args()


def unit_of(path):
    """rtl/UNIT/... gives UNIT; testbench and other files give None."""
    parts = os.path.normpath(path).split(os.sep)
    if "rtl" not in parts:
        return None
    index = len(parts) - 1 - parts[::-1].index("rtl")
    return parts[index + 1] if index + 2 < len(parts) else None


def read_info(path):
    """Hit and total points per unit, and uncovered lines per file."""
    units = {}
    missed = {}
    source = None
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if line.startswith("SF:"):
                source = line[3:]
            elif line.startswith("DA:"):
                fields = line[3:].split(",")
                if source is None or len(fields) < 2:
                    raise SystemExit(f"coverage: FAIL unparsed line {number} of {path}: {line}")
                unit = unit_of(source)
                if unit is None:
                    continue
                hit, total = units.get(unit, (0, 0))
                covered = int(fields[1]) > 0
                units[unit] = (hit + covered, total + 1)
                if not covered:
                    missed.setdefault(source, []).append(int(fields[0]))
            elif line == "end_of_record":
                source = None
            elif line and line.split(":")[0] not in ("TN", "FN", "FNDA", "FNF", "FNH", "LF", "LH",
                                                      "BRDA", "BRF", "BRH"):
                raise SystemExit(f"coverage: FAIL unparsed line {number} of {path}: {line}")
    return units, missed


def main():
    args = parse()
    print("coverage: tests merged (name and result)")
    with open(args.tests, encoding="utf-8") as handle:
        for row in handle:
            print(f"coverage:   {row.strip()}")
    line_units, missed = read_info(args.line)
    toggle_units, _ = read_info(args.toggle)
    units = sorted(d for d in os.listdir("rtl") if os.path.isdir(os.path.join("rtl", d)))
    failed = []
    print(f"{'unit':10} {'line':>18} {'toggle':>20}")
    for unit in units:
        row = []
        for table in (line_units, toggle_units):
            hit, total = table.get(unit, (0, 0))
            row.append((hit, total, 100.0 * hit / total if total else None))
        line_text = f"{row[0][0]}/{row[0][1]} {row[0][2]:.1f}%" if row[0][2] is not None else "not measured"
        toggle_text = f"{row[1][0]}/{row[1][1]} {row[1][2]:.1f}%" if row[1][2] is not None else "not measured"
        print(f"{unit:10} {line_text:>18} {toggle_text:>20}")
        if row[0][2] is None or row[0][2] < args.target:
            failed.append(unit)
    with open(os.path.splitext(args.line)[0] + "_missed.txt", "w", encoding="utf-8") as handle:
        for source in sorted(missed):
            handle.write(f"{source}: {' '.join(str(n) for n in sorted(missed[source]))}\n")
    if failed:
        print(f"coverage: FAIL line coverage below {args.target:.0f}% or not measured in: {' '.join(failed)}")
        sys.exit(1)
    print(f"coverage: PASS every unit at {args.target:.0f}% line coverage or more")


if __name__ == "__main__":
    main()
