#!/usr/bin/env python3
"""Apply each active mutant to a copy of the tree and run the tests that must catch it."""
import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
# Wall-clock limit of one test run. A time-out is never a kill, and on a loaded machine the
# mutated write path's write_random run passed 600 s, so the limit leaves room for that
RUN_SECONDS = 1200
VJOBS = 2


def rows(table):
    for line in table.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != 8:
            sys.exit(f"mutants: {table.name} row has {len(fields)} columns, expected 8: {line}")
        ident, unit, kind, path, number, test, old, new = fields
        yield dict(id=ident, unit=unit, kind=kind, path=path, line=int(number), tests=test.split(","),
                   old=old, new=new)


def listed(name):
    path = HERE / name
    return {l.split()[0] for l in path.read_text().splitlines() if l.strip() and not l.startswith("#")}


def configuration(test):
    """Top-level configuration that a test runs in, from its run command, or None for a unit test."""
    command = subprocess.run(["make", "--no-print-directory", "-n", f"run-{test}"], cwd=ROOT,
                             capture_output=True, text=True, check=False)
    if command.returncode != 0:
        sys.exit(f"mutants: no make target run-{test}")
    found = re.search(r"/top_(\w+)/sim ", command.stdout)
    return found.group(1) if found else None


def run_one(row, build, run_seconds=RUN_SECONDS):
    copy = build / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split()
    for name in files:
        source = ROOT / name
        if source.is_file():
            target = copy / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target)

    # Apply the fault to the copy only
    target = copy / row["path"]
    text = target.read_text().split("\n")
    if text[row["line"] - 1] != row["old"]:
        return row, "line gone"
    text[row["line"] - 1] = row["new"]
    target.write_text("\n".join(text))

    # Run the tests in the row's order, which puts a two-reader round trip first where the row
    # must exercise the TDMR build, and build each test just before it runs. A copy's top-level
    # configuration holds only the row's own top-level tests, because a copy of the whole test set
    # took several times longer to build in CI, even with the compiler cache.
    log = open(copy / "mutant.log", "w")
    tests = row["tests"]
    for test in tests:
        log.write(f"mutant: {test} runs in {row['configs'][test] or 'its unit build'}\n")
    make = ["make", "--no-print-directory", f"VJOBS={VJOBS}", f"TOP_ONLY={' '.join(row['tests'])}"]
    for test in tests:
        log.write(f"mutant: building {test}\n")
        log.flush()
        built = subprocess.run(make + [f"build-{test}"], cwd=copy, stdout=log, stderr=subprocess.STDOUT)
        if built.returncode != 0:
            return row, "does not build"
        log.write(f"mutant: running {test}\n")
        log.flush()
        try:
            ran = subprocess.run(make + [f"run-{test}"], cwd=copy, stdout=log, stderr=subprocess.STDOUT,
                                 timeout=run_seconds)
        except subprocess.TimeoutExpired:
            return row, f"timed out in {test}"
        if ran.returncode != 0:
            return row, f"killed by {test}"
    return row, "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--rows", help="comma-separated row ids to run instead of every active row")
    parser.add_argument("--table", default=str(HERE / "mutants.tsv"),
                        help="table of rows, the committed one unless a scratch copy is given")
    parser.add_argument("--run-seconds", type=int, default=RUN_SECONDS, help="time limit of one test run")
    parser.add_argument("--list", action="store_true", help="print each row's tests and builds, run nothing")
    parser.add_argument("--extra", action="store_true",
                        help="run only the rows of extra.txt, which make mutants leaves out of CI")
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    active = listed("active.txt")
    waived = listed("waived.txt") | listed("equivalent.txt")
    known = listed("known.txt")
    extra = listed("extra.txt")
    selected = [r for r in rows(pathlib.Path(args.table).resolve())
                if r["unit"] in active and (r["id"] in extra) == args.extra]
    if args.rows:
        wanted = set(args.rows.split(","))
        selected = [r for r in selected if r["id"] in wanted]
        if not selected:
            print(f"mutants: no active row among {args.rows}")
            sys.exit(1)
    names = sorted({test for row in selected for test in row["tests"]})
    with concurrent.futures.ThreadPoolExecutor(max_workers=8) as pool:
        configs = dict(zip(names, pool.map(configuration, names)))
    for row in selected:
        row["configs"] = {test: configs[test] for test in row["tests"]}
    if args.list:
        for row in selected:
            tests = ", ".join(f"{t} ({row['configs'][t] or 'unit'})" for t in row["tests"])
            print(f"mutants: {row['id']} {row['unit']} {row['path']}:{row['line']} {tests}")
        sys.exit(0)
    print(f"mutants: {len(selected)} active rows of units {' '.join(sorted(active)) or 'none'}", flush=True)
    # Start the slowest rows first: a two-reader build before a one-reader build before unit
    # builds. A row expected to survive runs every test to its end, and it goes first within its
    # build, while a killed row is judged by its first test alone.
    def cost(row):
        survives = row["id"] in waived | known
        tests = row["tests"] if survives else row["tests"][:1]
        configs = {row["configs"][test] for test in tests}
        build = 2 if "tdmr" in configs else 1 if configs - {None} else 0
        return (-build, not survives)

    order = sorted(selected, key=cost)
    print(f"mutants: start order {' '.join(row['id'] for row in order)}", flush=True)
    bad = 0
    started = time.monotonic()

    def timed(row):
        begin = time.monotonic()
        row, outcome = run_one(row, build, args.run_seconds)
        return row, outcome, time.monotonic() - begin

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for done in concurrent.futures.as_completed([pool.submit(timed, r) for r in order]):
            row, outcome, seconds = done.result()
            accepted = outcome == "survived" and row["id"] in waived
            listed_known = outcome == "survived" and row["id"] in known
            ok = outcome.startswith("killed") or accepted or listed_known
            bad += not ok
            note = " (waived or proved equivalent)" if accepted else ""
            note += " (known issue)" if listed_known else ""
            print(f"mutants: {row['id']} {row['unit']} {row['path']}:{row['line']} {outcome}{note}"
                  f" in {seconds:.0f} s", flush=True)
    print(f"mutants: every row done in {time.monotonic() - started:.0f} s")
    killed = len(selected) - bad
    print(f"mutants: {killed} passed, {bad} failed")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
