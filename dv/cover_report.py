#!/usr/bin/env python3
"""Functional coverage report: every covergroup bin of a merged coverage file with its count."""

import re
import sys


def main():
    if len(sys.argv) != 3:
        print("usage: cover_report.py MERGED.dat SUMMARY.txt")
        return 2
    merged, summary = sys.argv[1], sys.argv[2]

    # Read the bins of every covergroup
    bins = []
    try:
        with open(merged, encoding="latin-1") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        print(f"coverage-func: FAIL cannot read {merged}: {error}")
        return 1
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        print(f"coverage-func: FAIL {merged} is not a coverage file")
        return 1
    for line in lines[1:]:
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            print(f"coverage-func: FAIL unparsed line in {merged}: {line!r}")
            return 1
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        if fields.get("t") != "covergroup":
            continue
        if "h" not in fields:
            print(f"coverage-func: FAIL covergroup point without a name: {line!r}")
            return 1
        bins.append((fields["h"], int(match.group(2))))
    if not bins:
        print("coverage-func: FAIL no covergroup bin in the coverage file")
        return 1

    # Print every bin, then the figure
    print("coverage-func: bin hits")
    for name, count in sorted(bins):
        print(f"  {name:60s} {count:10d}{'' if count else '  (not hit)'}")
    hit = sum(1 for _, count in bins if count)
    print(f"coverage-func: {hit} of {len(bins)} bins hit")

    # The tool's own summary must agree
    try:
        with open(summary, encoding="utf-8") as handle:
            text = handle.read()
    except OSError as error:
        print(f"coverage-func: FAIL cannot read {summary}: {error}")
        return 1
    match = re.search(r"covergroup\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", text)
    if not match:
        print("coverage-func: FAIL no covergroup line in the verilator_coverage summary")
        return 1
    if (int(match.group(1)), int(match.group(2))) != (hit, len(bins)):
        print(f"coverage-func: FAIL verilator_coverage counts {match.group(1)} of {match.group(2)} bins")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
