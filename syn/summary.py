#!/usr/bin/env python3
"""Summarize one synthesis run: cells, flops, area, macros, worst path per unit, and macro pin fanout."""
import re
import sys
from pathlib import Path

PERIOD_PS = 2778
FLOP = re.compile(r"^(DFF|ASYNC_DFF|SDF|DHL|DLL)")


def unit_of(pin):
    """Group an endpoint by its first two instance levels. A part taken whole at the top level
    is a group of its own."""
    path = pin.replace("\\", "").rsplit("/", 1)[0].replace("/", ".").split(".")
    levels = []
    for part in path[:-1]:
        if not part.startswith(("u_", "g_")) or len(levels) == 2:
            break
        levels.append(part)
    if not levels and len(path) == 1 and path[0].startswith("u_"):
        levels = path
    return ".".join(levels) if levels else "(top)"


def read_stat(run):
    """Cells, area, macros and flops of one run's own netlist."""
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
    flops = sum(int(m.group(1)) for m in re.finditer(r"^\s*(\d+)\s+\S+\s+(\w+)\s*$", text, re.M)
                if FLOP.match(m.group(2)))
    return int(cells.group(1)), float(area.group(1)), macros, flops


OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "H", "L"}
GENERATED = re.compile(r"^_\d+_$")


def top_module(run):
    """Name of the module a run synthesized."""
    netlist = next(run.glob("results/asap7/*/base/1_2_yosys.v"), None)
    if netlist is None:
        sys.exit(f"summary: no netlist under {run}")
    with netlist.open() as handle:
        for line in handle:
            found = re.match(r"^module\s+(\S+?)\s*\(", line)
            if found:
                return netlist, found.group(1)
    sys.exit(f"summary: no module in {netlist}")


def cell_areas(run):
    """Area of one cell of each type from the run's statistics."""
    stat = next(run.glob("reports/asap7/*/base/synth_stat.txt"))
    areas = {}
    for m in re.finditer(r"^\s*(\d+)\s+(\d[\d.E+-]*)\s+(\w+)\s*$", stat.read_text(), re.M):
        areas[m.group(3)] = float(m.group(2)) / int(m.group(1))
    return areas


def unit_cells(run, parts):
    """Cells, area, flops and macros per unit instance. A gate that synthesis left unnamed is counted in the
    unit of the nearest named cell that it feeds, and a unit taken from its own run counts
    that run's cells."""
    netlist, _top = top_module(run)
    areas = cell_areas(run)
    cells = {}
    inputs = {}
    driver = {}
    name = None
    kind = None
    for line in netlist.read_text().splitlines():
        # Black-box instances carry their parameters between the type and the name
        with_parameters = re.match(r"^\s+([A-Za-z_]\w*)\s+#\($", line)
        if with_parameters:
            kind = with_parameters.group(1)
            continue
        if kind is not None:
            named = re.match(r"^\s+\)\s+(\\\S+|[A-Za-z_$][\w$]*)\s+\($", line)
            if named:
                name = named.group(1).lstrip("\\")
                cells[name] = kind
                inputs[name] = []
                kind = None
            continue
        head = re.match(r"^\s+([A-Za-z_]\w*)\s+(\\\S+|[A-Za-z_$][\w$]*)\s+\($", line)
        if head and head.group(1) not in ("input", "output", "wire", "module"):
            name = head.group(2).lstrip("\\")
            cells[name] = head.group(1)
            inputs[name] = []
            continue
        pin = re.match(r"^\s+\.(\w+)\((.*)\),?$", line)
        if pin and name is not None:
            net = pin.group(2).strip()
            if pin.group(1) in OUTPUT_PINS and cells[name] in areas:
                driver[net] = name
            else:
                inputs[name].append(net)
        elif line.strip() == ");":
            name = None
    if not cells:
        sys.exit(f"summary: no cells read from {netlist}")

    # Walk back from the named cells, one level at a time
    unit = {}
    frontier = []
    for cell in cells:
        if not GENERATED.match(cell):
            unit[cell] = unit_of(cell + "/pin")
            frontier.append(cell)
    while frontier:
        following = []
        for cell in frontier:
            for net in inputs[cell]:
                source = driver.get(net)
                if source is not None and source not in unit:
                    unit[source] = unit[cell]
                    following.append(source)
        frontier = following

    totals = {}
    for cell, kind in cells.items():
        owner = unit.get(cell, "(top)")
        total = totals.setdefault(owner, [0, 0.0, 0, 0])
        if kind in parts:
            own = parts[kind]
        elif kind in areas:
            own = (1, areas[kind], int(bool(FLOP.match(kind))), int(kind.startswith("fake")))
        else:
            sys.exit(f"summary: no area for cell {kind} in {netlist}")
        for index, value in enumerate(own):
            total[index] += value
    return totals


def part_total(run):
    """Cells, area, flops and macros of a run with its own parts, from its summary."""
    summary = run / "summary.txt"
    if not summary.exists():
        sys.exit(f"summary: no summary.txt in {run}")
    fields = dict(line.split()[:2] for line in summary.read_text().splitlines() if line.strip())
    if any(key not in fields for key in ("cells", "area_um2", "flops", "macros")):
        sys.exit(f"summary: no cells, area, flops or macros in {summary}")
    return int(fields["cells"]), float(fields["area_um2"]), int(fields["flops"]), int(fields["macros"])


def read_fanout(run):
    """Nets that drive more than 16 macro pins, most loaded first."""
    fanout = run / "fanout.txt"
    if not fanout.exists():
        sys.exit(f"summary: no fanout.txt in {run}")
    rows = []
    for line in fanout.read_text().splitlines():
        fields = line.split()
        if len(fields) != 5 or not fields[0].isdigit():
            sys.exit(f"summary: unparsed fanout line: {line}")
        rows.append((int(fields[0]), *fields[1:]))
    return sorted(rows, key=lambda row: -row[0])


def main():
    run = Path(sys.argv[1])
    cells, area, macros, flops = read_stat(run)

    # Add the netlists linked in, each as often as it is instantiated
    parts = {}
    for part in sys.argv[2:]:
        name, copies = part.split(":")
        part_cells, part_area, part_macros, part_flops = read_stat(run.parent / name)
        parts[top_module(run.parent / name)[1]] = part_total(run.parent / name)
        cells += int(copies) * part_cells
        area += int(copies) * part_area
        flops += int(copies) * part_flops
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

    lines = [f"cells {cells}", f"flops {flops}", f"area_um2 {area:.0f}",
             f"macros {sum(macros.values())} " + " ".join(f"{k}={v}" for k, v in sorted(macros.items())),
             f"endpoints {count}", f"period_ps {PERIOD_PS}",
             f"raw_wns {raw_fields['raw_wns']} raw_tns {raw_fields['raw_tns']}",
             f"wns {min(w[0] for w in worst.values()):.1f} failing {sum(failing.values())}"]
    totals = unit_cells(run, parts)
    for unit in sorted(set(worst) | set(totals), key=lambda u: worst.get(u, (PERIOD_PS,))[0]):
        count, unit_area, unit_flops, unit_macros = totals.get(unit, (0, 0.0, 0, 0))
        if unit in worst:
            slack, start, end = worst[unit]
            timing = f"wns {slack:.1f} failing {failing.get(unit, 0)} from {start} to {end}"
        else:
            timing = "wns none, no endpoint"
        lines.append(f"unit {unit} cells {count} flops {unit_flops} area_um2 {unit_area:.0f} "
                     f"macros {unit_macros} {timing}")

    # List the nets that drive more than 16 macro pins
    rows = read_fanout(run)
    lines.append(f"fanout_nets {len(rows)}")
    for pins, net, driver, kind, role in rows:
        lines.append(f"fanout {pins} {net} driver {driver} {kind} {role}")
    (run / "summary.txt").write_text("\n".join(lines) + "\n")
    for line in lines[:40]:
        print(f"synth: {line}")


if __name__ == "__main__":
    main()
