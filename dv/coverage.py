#!/usr/bin/env python3
"""Line, branch and toggle coverage per unit from the merged lcov files of make coverage."""
import argparse
import os
import sys


def parse():
    p = argparse.ArgumentParser(description=__doc__)
    p.add_argument("--line", required=True)
    p.add_argument("--branch", required=True)
    p.add_argument("--toggle", required=True)
    p.add_argument("--tests", required=True)
    p.add_argument("--waivers", required=True)
    p.add_argument("--target", type=float, default=90.0)
    return p.parse_args()


def unit_of(path):
    """rtl/UNIT/... gives UNIT; testbench and other files give None."""
    parts = os.path.normpath(path).split(os.sep)
    if "rtl" not in parts:
        return None
    index = len(parts) - 1 - parts[::-1].index("rtl")
    return parts[index + 1] if index + 2 < len(parts) else None


def rtl_path(path):
    """The path from rtl/ on, as the waiver table names it."""
    parts = os.path.normpath(path).split(os.sep)
    index = len(parts) - 1 - parts[::-1].index("rtl")
    return os.path.join(*parts[index:])


def read_info(path, kind):
    """Coverage points of the RTL as (file, line, hit); kind is DA for lines, BRDA for branches."""
    points = []
    source = None
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            tag = line.split(":")[0]
            if line.startswith("SF:"):
                source = line[3:]
            elif tag in ("DA", "BRDA"):
                fields = line[len(tag) + 1:].split(",")
                if source is None or len(fields) < (2 if tag == "DA" else 4):
                    raise SystemExit(f"coverage: FAIL unparsed line {number} of {path}: {line}")
                if tag != kind or unit_of(source) is None:
                    continue
                count = fields[-1]
                if count != "-" and not count.isdigit():
                    raise SystemExit(f"coverage: FAIL unparsed line {number} of {path}: {line}")
                points.append((rtl_path(source), int(fields[0]), count != "-" and int(count) > 0))
            elif line == "end_of_record":
                source = None
            elif line and tag not in ("TN", "FN", "FNDA", "FNF", "FNH", "LF", "LH", "BRF", "BRH"):
                raise SystemExit(f"coverage: FAIL unparsed line {number} of {path}: {line}")
    return points


def read_waivers(path):
    """Rows of file, first-last lines, text of the first line and reason. A row whose first line
    no longer holds its text fails the report, so that a waiver never drifts onto other code."""
    waivers = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            if not raw.strip() or raw.startswith("#"):
                continue
            fields = raw.rstrip("\n").split("\t")
            if len(fields) != 4 or not fields[3].strip():
                raise SystemExit(f"coverage: FAIL waiver on line {number} needs file, lines, text and reason")
            source, span, text, reason = fields
            first, _, last = span.partition("-")
            first, last = int(first), int(last or first)
            try:
                with open(source, encoding="utf-8") as rtl:
                    lines = rtl.read().splitlines()
            except OSError as error:
                raise SystemExit(f"coverage: FAIL waiver on line {number}: {error}") from error
            if first > len(lines) or text.strip() not in lines[first - 1]:
                raise SystemExit(f"coverage: FAIL waiver on line {number}: line {first} of {source} "
                                 f"no longer holds '{text.strip()}'")
            waivers.append((source, first, last, reason, number))
    return waivers


def waived(point, waivers):
    for source, first, last, _, number in waivers:
        if point[0] == source and first <= point[1] <= last:
            return number
    return None


def tally(points, waivers):
    """Hit and total per unit, without and with the waivers, and the waiver rows that matched."""
    plain = {}
    kept = {}
    used = set()
    for point in points:
        unit = unit_of(point[0])
        hit, total = plain.get(unit, (0, 0))
        plain[unit] = (hit + point[2], total + 1)
        row = waived(point, waivers)
        if row is not None:
            used.add(row)
            continue
        hit, total = kept.get(unit, (0, 0))
        kept[unit] = (hit + point[2], total + 1)
    return plain, kept, used


def figure(table, unit):
    hit, total = table.get(unit, (0, 0))
    return f"{hit}/{total} {100.0 * hit / total:.1f}%" if total else "not measured"


def percent(table, unit):
    hit, total = table.get(unit, (0, 0))
    return 100.0 * hit / total if total else None


def main():
    args = parse()
    print("coverage: tests (name, result, and no-data where no coverage file was left)")
    with open(args.tests, encoding="utf-8") as handle:
        rows = [row.split() for row in handle if row.strip()]
    for row in rows:
        print(f"coverage:   {' '.join(row)}")
    merged = sum(1 for row in rows if "no-data" not in row)
    print(f"coverage: {merged} of {len(rows)} tests left coverage data")

    waivers = read_waivers(args.waivers)
    lines = read_info(args.line, "DA")
    branches = read_info(args.branch, "BRDA")
    toggles = read_info(args.toggle, "DA")
    line_plain, line_kept, used = tally(lines, waivers)
    branch_plain, branch_kept, branch_used = tally(branches, waivers)
    toggle_plain, _, _ = tally(toggles, [])
    used |= branch_used

    # Print each unit, before and after the waivers
    units = sorted(d for d in os.listdir("rtl") if os.path.isdir(os.path.join("rtl", d)))
    failed = []
    print(f"{'unit':10} {'line':>18} {'line waived':>18} {'branch':>18} {'branch waived':>18} "
          f"{'toggle':>20}")
    for unit in units:
        print(f"{unit:10} {figure(line_plain, unit):>18} {figure(line_kept, unit):>18} "
              f"{figure(branch_plain, unit):>18} {figure(branch_kept, unit):>18} "
              f"{figure(toggle_plain, unit):>20}")
        value = percent(line_kept, unit)
        if value is None or value < args.target:
            failed.append(unit)
    tables = (line_plain, line_kept, branch_plain, branch_kept, toggle_plain)
    for table in tables:
        table["all"] = tuple(sum(table.get(u, (0, 0))[i] for u in units) for i in (0, 1))
    print(f"{'all':10} " + " ".join(f"{figure(t, 'all'):>{20 if t is toggle_plain else 18}}" for t in tables))
    for source, first, last, _, number in waivers:
        if number not in used:
            print(f"coverage: waiver on line {number} of the table ({source} {first}-{last}) matches no "
                  "coverage point of the tests merged")

    # List what is left uncovered, by file
    for name, points in (("line", lines), ("branch", branches)):
        missed = {}
        for point in points:
            if not point[2] and waived(point, waivers) is None:
                missed.setdefault(point[0], set()).add(point[1])
        with open(os.path.splitext(args.line)[0].replace("_line", "") + f"_{name}_missed.txt", "w",
                  encoding="utf-8") as handle:
            for source in sorted(missed):
                handle.write(f"{source}: {' '.join(str(n) for n in sorted(missed[source]))}\n")

    if failed:
        print(f"coverage: FAIL line coverage after waivers below {args.target:.0f}% or not measured in: "
              f"{' '.join(failed)}")
        sys.exit(1)
    print(f"coverage: PASS every unit at {args.target:.0f}% line coverage or more after waivers")


if __name__ == "__main__":
    main()
