#!/usr/bin/env python3
"""Summarize one layout run and check it against the sign-off limits."""
import json
import os
import re
import subprocess
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CLOCK = "clk"
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay", "set_disable_timing",
              "set_case_analysis", "set_clock_groups")
SETUP_CHECKS = {"unconstrained_endpoints": "unconstrained endpoints", "no_clock": "unclocked register pins",
                "no_input_delay": "inputs without a delay", "no_output_delay": "outputs without a delay"}

# Query of the final database in the flow's own session, one tagged line per figure
QUERY = """
if {[catch {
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
  foreach clock [all_clocks] {
    set sources [lmap pin [$clock sources] {get_full_name $pin}]
    puts "pnr_query clock [get_name $clock] [$clock period] [join $sources ,]"
  }
  set ports [open ports.txt w]
  foreach port [all_inputs] {
    puts $ports "input [get_full_name $port]"
  }
  foreach port [all_outputs] {
    puts $ports "output [get_full_name $port]"
  }
  close $ports
  puts "pnr_query ports [file normalize ports.txt]"
  write_sdc -no_timestamp constraints.sdc
  puts "pnr_query constraints [file normalize constraints.sdc]"
  foreach check {%s} {
    set clean [check_setup -verbose -$check > check_$check.txt]
    puts "pnr_query check $check $clean [file normalize check_$check.txt]"
  }
} message]} {
  puts "pnr_query error [join [split $message \\n] { }]"
}
exit
""" % (" ".join(CORNERS), " ".join(SETUP_CHECKS))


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


def port_delays(path, clock):
    """Extremes and edges of the input and output delays of each port on a clock, and the exceptions."""
    delays = {}
    exceptions = []
    for line in re.sub(r"\\\n\s*", " ", path.read_text()).splitlines():
        if line.split(" ", 1)[0] in EXCEPTIONS:
            exceptions.append(line)
        if not line.startswith(("set_input_delay ", "set_output_delay ")):
            continue
        match = re.fullmatch(r"(set_\w+_delay) -?[\d.]+ -clock \[get_clocks \{(\S+)\}\]((?: -\w+)*) "
                             r"\[get_ports \{([^{}]+)\}\]", line)
        flags = match.group(3).split() if match else []
        if not match or set(flags) - {"-min", "-max", "-rise", "-fall", "-add_delay"}:
            fail(f"unparsed port delay in {path}: {line}")
        if match.group(2) != clock:
            continue
        extremes = [e for e in ("min", "max") if f"-{e}" in flags] or ["min", "max"]
        edges = [e for e in ("rise", "fall") if f"-{e}" in flags] or ["rise", "fall"]
        direction = "input" if match.group(1) == "set_input_delay" else "output"
        for port in match.group(4).split():
            delays.setdefault((direction, port), set()).update((x, e) for x in extremes for e in edges)
    return delays, exceptions


def setup_check(path, clean):
    """Count of the pins that one check_setup check lists, which must match its warning."""
    lines = [line for line in path.read_text().splitlines() if line.strip()]
    if clean == "1" and not lines:
        return 0
    header = re.fullmatch(r"Warning: There (?:is|are) (\d+) .+\.", lines[0]) if lines else None
    if clean != "0" or not header or int(header.group(1)) != len(lines) - 1 \
            or not all(line.startswith("  ") for line in lines[1:]):
        fail(f"unparsed check_setup report {path}")
    return int(header.group(1))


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

    # Refuse timing on estimated parasitics, which the open step falls back to when it finds no SPEF
    if not re.search(r"^read_spef \S+/6_final\.spef$", result.stdout + result.stderr, re.M):
        fail("the query did not read the extracted parasitics of 6_final.spef")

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
    clocks = {}
    checks = {}
    cells = nets = ports = constraints = exceptions = None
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
        elif fields[0] == "clock" and len(fields) in (3, 4):
            clocks[fields[1]] = (float(fields[2]) * 1e12, fields[3].split(",") if len(fields) == 4 else [])
        elif fields[0] == "ports" and len(fields) == 2:
            ports = [tuple(line.split()) for line in Path(fields[1]).read_text().splitlines()]
            if not ports or any(len(port) != 2 or port[0] not in ("input", "output") for port in ports):
                fail(f"unparsed port list {fields[1]}")
        elif fields[0] == "constraints" and len(fields) == 2:
            constraints, exceptions = port_delays(Path(fields[1]), CLOCK)
        elif fields[0] == "check" and len(fields) == 4:
            checks[fields[1]] = setup_check(Path(fields[3]), fields[2])
        elif fields[0] == "error":
            fail(f"the query stopped with: {' '.join(fields[1:])}")
        else:
            fail(f"unparsed query line: {' '.join(fields)}")
    missing = [f"{c} {m}" for c in CORNERS for m in ("max", "min") if (c, m) not in slack]
    missing += [f"power {c}" for c in CORNERS if c not in power]
    missing += [f"latency {c}" for c in CORNERS if c not in latency]
    missing += [f"check {c}" for c in SETUP_CHECKS if c not in checks]
    missing += [name for name, value in (("cells", cells), ("nets", nets), ("clocks", clocks or None),
                                         ("ports", ports), ("port delays", constraints)) if value is None]
    if missing:
        fail(f"the query left out {', '.join(missing)}")

    # Minimum and maximum delay of every port but the clock's
    sources = clocks[CLOCK][1] if CLOCK in clocks else []
    timed = [port for port in ports if port[1] not in sources]
    no_min = [port for port in timed
              if not {("min", "rise"), ("min", "fall")} <= constraints.get(port, set())]
    no_max = [port for port in timed
              if not {("max", "rise"), ("max", "fall")} <= constraints.get(port, set())]

    lines = [f"unit {unit}",
             f"cells {cells[0]} macros {cells[1]} physical {cells[2]}",
             f"utilization {100 * utilization:.1f}%",
             f"nets {nets[0]} unrouted {nets[1]}",
             f"drc {drc}",
             f"antenna {antenna}",
             f"runtime_min {seconds / 60:.0f} peak_memory_gb {peak / 1e6:.1f}"]
    for name, (period, _sources) in sorted(clocks.items()):
        lines.append(f"clock {name} period_ps {period:.1f}")
    inputs = sum(direction == "input" for direction, _name in timed)
    lines.append(f"ports inputs {inputs} outputs {len(timed) - inputs} no_min_delay {len(no_min)} "
                 f"no_max_delay {len(no_max)} exceptions {len(exceptions)}")
    lines.append("check_setup " + " ".join(f"{c} {checks[c]}" for c in SETUP_CHECKS))
    for corner in CORNERS:
        setup, hold = slack[(corner, "max")], slack[(corner, "min")]
        lines.append(f"corner {corner} setup_wns_ps {setup[0]:.1f} setup_tns_ps {setup[1]:.1f} "
                     f"hold_wns_ps {hold[0]:.1f} hold_tns_ps {hold[1]:.1f} power_mw {power[corner]:.3f} "
                     f"clock_latency_ps {latency[corner][0]:.1f} {latency[corner][1]:.1f}")

    # Clock period and insertion delay that the SDC states for every unit
    stated = float(last_match(repo / "syn" / "constraint.sdc", r"^set period (\d+)$"))
    insertion = float(last_match(repo / "syn" / "constraint.sdc", r"^set io_insertion (\d+)$"))

    # Sign-off limits
    failures = []
    if nets[1]:
        failures.append(f"{nets[1]} unrouted nets")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if antenna:
        failures.append(f"{antenna} nets with antenna violations")
    if list(clocks) != [CLOCK]:
        failures.append(f"clocks {' '.join(sorted(clocks))}, not {CLOCK} alone")
    # Compare to a tenth of a picosecond, because OpenSTA keeps the period in single precision
    if CLOCK in clocks and abs(clocks[CLOCK][0] - stated) >= 0.05:
        failures.append(f"clock period {clocks[CLOCK][0]:.1f} ps, not the SDC's {stated:.0f} ps")
    for extreme, lacking in (("minimum", no_min), ("maximum", no_max)):
        if lacking:
            failures.append(f"{len(lacking)} ports without a {extreme} delay on {CLOCK} "
                            f"({', '.join(port for _direction, port in lacking[:3])})")
    # Fail any timing exception, because the SDC sets none for layout
    if exceptions:
        failures.append(f"{len(exceptions)} timing exceptions ({exceptions[0]})")
    for check in SETUP_CHECKS:
        if checks[check]:
            failures.append(f"{checks[check]} {SETUP_CHECKS[check]}")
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
