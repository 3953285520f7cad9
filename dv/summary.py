#!/usr/bin/env python3
"""Summarize test results and fail on any failure not listed as a known issue, or give CI stage times."""
import pathlib
import sys


def times(path):
    """Wall-clock and processor seconds summed over the runs in a GNU time file, or None where no run
    ended. GNU time writes a line of its own before the times of a command that failed."""
    lines = path.read_text().splitlines() if path.exists() else []
    runs = [line.split() for line in lines if len(line.split()) == 3 and not line.startswith("Command")]
    if not runs:
        return None
    wall = sum(float(run[0]) for run in runs)
    processor = sum(float(run[1]) + float(run[2]) for run in runs)
    return wall, processor


def stages(build):
    """Print the wall-clock and processor time of each stage of make ci and of each build."""
    rows = [(name, times(build / "ci" / f"{name}.time")) for name in ("lint", "elab", "formal")]
    tops = sorted(build.glob("top_*/build.time"))
    units = [times(path) for path in sorted(build.glob("vbuild/*/build.time"))]
    builds = [(f"build {path.parent.name[4:]}", times(path)) for path in tops]
    unit_cpu = sum(entry[1] for entry in units if entry)
    builds.append((f"unit builds ({len(units)})", (0.0, unit_cpu) if units else None))
    test = times(build / "ci" / "test.time")
    mutants = times(build / "ci" / "mutants.time")
    runs = None
    if test and mutants:
        inside = sum(entry[1] for _, entry in builds if entry) + mutants[1]
        runs = (0.0, test[1] - inside)
    rows += builds + [("test runs and data", runs), ("mutants", mutants), ("test stage in all", test)]
    print("ci: stage times (wall-clock s, processor s)")
    for name, entry in rows:
        if entry is None:
            print(f"ci:   {name:<26} no time")
        elif entry[0]:
            print(f"ci:   {name:<26} {entry[0]:8.0f} {entry[1]:8.0f}")
        else:
            print(f"ci:   {name:<26} {'':8} {entry[1]:8.0f}")


if sys.argv[1] == "--stages":
    stages(pathlib.Path(sys.argv[2]))
    sys.exit(0)

results = pathlib.Path(sys.argv[1])
tests = sys.argv[2].split()
known = set(sys.argv[3].split())

passed, failed, unexpected, missing = [], [], [], []
for name in tests:
    status = results / f"{name}.status"
    if not status.exists():
        missing.append(name)
        continue
    if status.read_text().strip() == "pass":
        passed.append(name)
    else:
        failed.append(name)
        if name not in known:
            unexpected.append(name)

if not tests:
    print("test: no tests registered")
    sys.exit(1)
for name in failed:
    print(f"test: failed {name}" + (" (known issue)" if name in known else ""))
for name in missing:
    print(f"test: no result for {name}")
for name in sorted(known & set(passed)):
    print(f"test: {name} is listed as a known issue but passed")
print(f"{len(passed)} passed, {len(failed) + len(missing)} failed")
sys.exit(1 if unexpected or missing else 0)
