#!/usr/bin/env python3
"""Summarize one layout run and check it against the sign-off limits."""
import json
import os
import re
import subprocess
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# Query of the final database in the flow's own session, one tagged line per figure
QUERY = """
foreach scene {%s} {
  foreach check {max min} {
    puts "pnr_query slack $scene $check [sta::worst_slack_scene $scene $check] [sta::total_negative_slack_scene_cmd $scene $check]"
  }
  report_power -scene $scene > power_$scene.txt
  puts "pnr_query power $scene [file normalize power_$scene.txt]"
  report_clock_latency -clock clk -scenes $scene > latency_$scene.txt
  puts "pnr_query latency $scene [file normalize latency_$scene.txt]"
}
set block [ord::get_db_block]
set cells 0
set macros 0
set physical 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if {[string match BLOCK* $type]} {
    incr macros
  } elseif {[regexp {^(CORE_SPACER|CORE_WELLTAP|CORE_ANTENNACELL|ENDCAP.*)$} $type]} {
    incr physical
  } else {
    incr cells
  }
}
puts "pnr_query cells $cells $macros $physical"
set open 0
set nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr open
  }
}
puts "pnr_query nets $nets $open"
exit
""" % " ".join(CORNERS)


def fail(message):
    sys.exit(f"pnr: cannot report, {message}")


def last_match(path, pattern):
    """Last match of a pattern in a report, which must exist and hold it."""
    if not path.exists():
        fail(f"no {path}")
    found = re.findall(pattern, path.read_text(errors="replace"), re.M)
    if not found:
        fail(f"no '{pattern}' in {path}")
    return found[-1]


def query(run, unit, repo):
    """Time and count the final database in the flow's open step."""
    print(f"pnr: querying the final database of {unit}")
    command = ["make", "-s", "--no-print-directory", "-f", f"{os.environ['FLOW_HOME']}/Makefile",
               f"DESIGN_CONFIG={repo}/syn/pnr.mk", f"UNIT={unit}", f"WORK_HOME={run.resolve()}",
               "open_6_final.odb", "GUI_TIMING=1"]
    environment = dict(os.environ, MK_LAYOUT="1")
    result = subprocess.run(command, input=QUERY, capture_output=True, text=True, cwd=run,
                            env=environment, check=False)
    (run / "final_query.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        fail(f"the query of the final database exited with {result.returncode}")
    lines = [line.split()[1:] for line in result.stdout.splitlines() if line.startswith("pnr_query ")]
    if not lines:
        fail("the query printed nothing")
    return lines


def main():
    run = Path(sys.argv[1])
    unit = run.name
    repo = Path(__file__).resolve().parent.parent
    base = f"asap7/{unit}/base"
    logs = run / "logs" / base
    reports = run / "reports" / base

    # Router and antenna checks
    drc = int(last_match(logs / "5_2_route.log", r"Number of violations = (\d+)"))
    antenna = int(last_match(logs / "5_2_route.log", r"Found (\d+) net violations"))

    # Run time and peak memory of the flow's steps
    steps = sorted(logs.glob("[1-6]_*.log"))
    seconds = 0.0
    peak = 0
    for step in steps:
        for elapsed, memory in re.findall(r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB",
                                          step.read_text(errors="replace")):
            for part, scale in zip(reversed(elapsed.split(":")), (1, 60, 3600)):
                seconds += float(part) * scale
            peak = max(peak, int(memory))
    if not peak:
        fail(f"no step times in {logs}")

    # Utilization from the final metrics
    metrics_path = logs / "6_report.json"
    if not metrics_path.exists():
        fail(f"no {metrics_path}")
    metrics = json.loads(metrics_path.read_text())
    if "finish__design__instance__utilization" not in metrics:
        fail(f"no utilization in {metrics_path}")
    utilization = float(metrics["finish__design__instance__utilization"])
    if not (reports / "6_finish.rpt").exists():
        fail(f"no {reports / '6_finish.rpt'}")

    # Slack, power, cells and routed nets from the final database
    slack = {}
    power = {}
    latency = {}
    cells = nets = None
    for fields in query(run, unit, repo):
        if fields[0] == "slack" and len(fields) == 5:
            slack[(fields[1], fields[2])] = (float(fields[3]) * 1e12, float(fields[4]) * 1e12)
        elif fields[0] == "power" and len(fields) == 3:
            total = re.search(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)", Path(fields[2]).read_text(), re.M)
            if not total:
                fail(f"no Total row in {fields[2]}")
            power[fields[1]] = float(total.group(4)) * 1e3
        elif fields[0] == "latency" and len(fields) == 3:
            rise = re.search(r"^rise -> rise\n(?:.*\n)*?\s*([\d.]+)\s+([\d.]+)\s+latency$",
                             Path(fields[2]).read_text(), re.M)
            if not rise:
                fail(f"no rising latency row in {fields[2]}")
            latency[fields[1]] = (float(rise.group(1)), float(rise.group(2)))
        elif fields[0] == "cells" and len(fields) == 4:
            cells = tuple(int(f) for f in fields[1:])
        elif fields[0] == "nets" and len(fields) == 3:
            nets = tuple(int(f) for f in fields[1:])
        else:
            fail(f"unparsed query line: {' '.join(fields)}")
    missing = [f"{c} {m}" for c in CORNERS for m in ("max", "min") if (c, m) not in slack]
    missing += [f"power {c}" for c in CORNERS if c not in power]
    missing += [f"latency {c}" for c in CORNERS if c not in latency]
    if missing or cells is None or nets is None:
        fail(f"the query left out {', '.join(missing) or 'cells or nets'}")

    lines = [f"unit {unit}",
             f"cells {cells[0]} macros {cells[1]} physical {cells[2]}",
             f"utilization {100 * utilization:.1f}%",
             f"nets {nets[0]} unrouted {nets[1]}",
             f"drc {drc}",
             f"antenna {antenna}",
             f"runtime_min {seconds / 60:.0f} peak_memory_gb {peak / 1e6:.1f}"]
    for corner in CORNERS:
        setup, hold = slack[(corner, "max")], slack[(corner, "min")]
        lines.append(f"corner {corner} setup_wns_ps {setup[0]:.1f} setup_tns_ps {setup[1]:.1f} "
                     f"hold_wns_ps {hold[0]:.1f} hold_tns_ps {hold[1]:.1f} power_mw {power[corner]:.3f} "
                     f"clock_latency_ps {latency[corner][0]:.1f} {latency[corner][1]:.1f}")

    # Insertion delay that the minimum input delay assumes for every unit
    insertion = float(last_match(repo / "syn" / "constraint.sdc", r"^set io_insertion (\d+)$"))

    # Sign-off limits
    failures = []
    if nets[1]:
        failures.append(f"{nets[1]} unrouted nets")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if antenna:
        failures.append(f"{antenna} nets with antenna violations")
    if latency["BC"][0] < insertion:
        failures.append(f"earliest clock sink {latency['BC'][0]:.1f} ps at BC, under the SDC's {insertion:.0f} ps")
    for (corner, check), (worst, _total) in sorted(slack.items()):
        if worst < 0:
            failures.append(f"{'setup' if check == 'max' else 'hold'} slack {worst:.1f} ps at {corner}")
    lines.append("result " + ("FAIL " + ", ".join(failures) if failures else "PASS"))

    (run / "pnr.txt").write_text("\n".join(lines) + "\n")
    for line in lines:
        print(f"pnr: {line}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
