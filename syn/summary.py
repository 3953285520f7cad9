#!/usr/bin/env python3
"""Summarize one synthesis run: cells, area, macros and the worst paths per unit."""
import re
import sys
from pathlib import Path

PERIOD_PS = 2778


def unit_of(pin):
    """Group an endpoint by its first two instance levels."""
    levels = []
    for part in pin.replace("\\", "").rsplit("/", 1)[0].replace("/", ".").split(".")[:-1]:
        if not part.startswith(("u_", "g_")) or len(levels) == 2:
            break
        levels.append(part)
    return ".".join(levels) if levels else "(top)"


def read_stat(run):
    """Cells, area and macros of one run's own netlist."""
    stat = next(run.glob("reports/asap7/*/base/synth_stat.txt"), None)
    if stat is None:
        sys.exit(f"summary: no synth_stat.txt under {run}")
    text = stat.read_text()
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", text, re.M)
    area = re.search(r"Chip area for (?:top )?module.*?:\s+([\d.]+)", text)
    if not cells or not area:
        sys.exit(f"summary: cannot read cells or area in {stat}")
    macros = {}
    for m in re.finditer(r"^\s*(\d+)\s+\S+\s+(fake\w+)\s*$", text, re.M):
        macros[m.group(2)] = int(m.group(1))
    return int(cells.group(1)), float(area.group(1)), macros


def main():
    run = Path(sys.argv[1])
    cells, area, macros = read_stat(run)

    # Add the netlists linked in, each as often as it is instantiated
    for part in sys.argv[2:]:
        name, copies = part.split(":")
        part_cells, part_area, part_macros = read_stat(run.parent / name)
        cells += int(copies) * part_cells
        area += int(copies) * part_area
        for macro, count in part_macros.items():
            macros[macro] = macros.get(macro, 0) + int(copies) * count

    ends = run / "endpoints.txt"
    if not ends.exists():
        sys.exit(f"summary: no endpoints.txt in {run}")
    worst = {}
    failing = {}
    count = 0
    for line in ends.read_text().splitlines():
        fields = line.split()
        if len(fields) != 3:
            sys.exit(f"summary: unparsed endpoint line: {line}")
        slack, end, start = float(fields[0]), fields[1], fields[2]
        count += 1
        unit = unit_of(end)
        if unit not in worst or slack < worst[unit][0]:
            worst[unit] = (slack, start, end)
        if slack < 0:
            failing[unit] = failing.get(unit, 0) + 1
    if count == 0:
        sys.exit("summary: no endpoints timed")

    raw = run / "raw.txt"
    if not raw.exists():
        sys.exit(f"summary: no raw.txt in {run}")
    raw_fields = dict(line.split() for line in raw.read_text().splitlines())

    lines = [f"cells {cells}", f"area_um2 {area:.0f}",
             f"macros {sum(macros.values())} " + " ".join(f"{k}={v}" for k, v in sorted(macros.items())),
             f"endpoints {count}", f"period_ps {PERIOD_PS}",
             f"raw_wns {raw_fields['raw_wns']} raw_tns {raw_fields['raw_tns']}",
             f"wns {min(w[0] for w in worst.values()):.1f} failing {sum(failing.values())}"]
    for unit in sorted(worst, key=lambda u: worst[u][0]):
        slack, start, end = worst[unit]
        lines.append(f"unit {unit} wns {slack:.1f} failing {failing.get(unit, 0)} from {start} to {end}")
    (run / "summary.txt").write_text("\n".join(lines) + "\n")
    for line in lines[:25]:
        print(f"synth: {line}")


if __name__ == "__main__":
    main()
