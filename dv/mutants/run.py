#!/usr/bin/env python3
"""Classify every row of the mutant table: run its tests on a mutated copy, or its proof."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
# Wall-clock limit of one test run. A time-out is never a kill, and on a loaded machine the
# mutated write path's write_random run passed 600 s, so the limit leaves room for that
RUN_SECONDS = 1200
# Wall-clock limit of one proof, the time-out that each miter's script also sets
PROOF_SECONDS = 3600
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


def proofs():
    """Proof target of each row of equivalent.txt, from its 'make TARGET:' text."""
    found = {}
    for line in (HERE / "equivalent.txt").read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        match = re.match(r"(M\d+) make ((?:eqy|miter)-M\d+):", line)
        if not match:
            sys.exit(f"mutants: equivalent.txt line names no proof target: {line}")
        found[match.group(1)] = match.group(2)
    return found


def prove(row, build, target):
    """Run the row's proof on the committed tree; only a passing proof classifies the row."""
    log_path = build / row["id"] / "mutant.log"
    log_path.parent.mkdir(parents=True, exist_ok=True)
    with open(log_path, "w") as log:
        log.write(f"mutant: proving {row['id']} with make {target}\n")
        log.flush()
        # Start the proof in a process group of its own, so that a time-out stops its solvers too
        proof = subprocess.Popen(["make", "--no-print-directory", f"BUILD={build / 'proofs'}", target],
                                 cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            status = proof.wait(timeout=PROOF_SECONDS)
        except subprocess.TimeoutExpired:
            os.killpg(proof.pid, signal.SIGTERM)
            proof.wait()
            return row, f"proof {target} timed out"
    if status != 0:
        return row, f"proof {target} failed or undecided"
    return row, f"proved by {target}"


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

    # Run the tests in the row's order, which puts a unit or write-side test first wherever one
    # kills the row, and build each test just before it runs. A copy's top-level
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
    parser.add_argument("--rows", help="comma-separated row ids to run instead of every row")
    parser.add_argument("--table", default=str(HERE / "mutants.tsv"),
                        help="table of rows, the committed one unless a scratch copy is given")
    parser.add_argument("--run-seconds", type=int, default=RUN_SECONDS, help="time limit of one test run")
    parser.add_argument("--list", action="store_true", help="print each row's tests and builds, run nothing")
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    # Share the tree's compiler cache when run by hand; make mutants passes its own
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    active = listed("active.txt")
    waived = listed("waived.txt")
    known = listed("known.txt")
    proof_of = proofs()
    table = list(rows(pathlib.Path(args.table).resolve()))

    # Check the lists against the table before anything runs
    problems = []
    ids = {r["id"] for r in table}
    for name, group in (("waived", waived), ("known", known), ("equivalent", set(proof_of))):
        for ident in sorted(group - ids):
            problems.append(f"{name}.txt names {ident}, which is not in the table")
    for ident in sorted((waived & known) | (waived & set(proof_of)) | (known & set(proof_of))):
        problems.append(f"{ident} is listed in more than one of waived, known and equivalent")
    if len(waived) > 2:
        problems.append(f"{len(waived)} rows are waived, at most two may be")
    for row in table:
        if row["unit"] not in active:
            problems.append(f"{row['id']} belongs to unit {row['unit']}, which active.txt does not list")
    if problems:
        for problem in problems:
            print(f"mutants: {problem}")
        sys.exit(1)

    selected = table
    if args.rows:
        wanted = set(args.rows.split(","))
        selected = [r for r in selected if r["id"] in wanted]
        if not selected:
            print(f"mutants: no row among {args.rows}")
            sys.exit(1)
    names = sorted({test for row in selected for test in row["tests"]})
    with concurrent.futures.ThreadPoolExecutor(max_workers=8) as pool:
        configs = dict(zip(names, pool.map(configuration, names)))
    for row in selected:
        row["configs"] = {test: configs[test] for test in row["tests"]}
    if args.list:
        for row in selected:
            if row["id"] in proof_of:
                how = f"proof {proof_of[row['id']]}"
            else:
                how = ", ".join(f"{t} ({row['configs'][t] or 'unit'})" for t in row["tests"])
            print(f"mutants: {row['id']} {row['unit']} {row['path']}:{row['line']} {how}")
        sys.exit(0)
    print(f"mutants: {len(selected)} rows of {len(table)} in the table", flush=True)

    # Start the slowest rows first: a two-reader build, a one-reader build, a proof, then unit
    # and write-side builds. A row expected to survive runs every test to its end, and it goes first within its
    # build, while a killed row is judged by its first test alone.
    def cost(row):
        if row["id"] in proof_of:
            return (-1, False)
        survives = row["id"] in waived | known
        tests = row["tests"] if survives else row["tests"][:1]
        configs = {row["configs"][test] for test in tests}
        build = 3 if "tdmr" in configs else 2 if configs - {None, "wside"} else 0
        return (-build, not survives)

    order = sorted(selected, key=cost)
    print(f"mutants: start order {' '.join(row['id'] for row in order)}", flush=True)
    started = time.monotonic()
    counts = dict(killed=0, proved=0, waived=0, known=0, failed=0)

    def timed(row):
        begin = time.monotonic()
        if row["id"] in proof_of:
            row, outcome = prove(row, build, proof_of[row["id"]])
        else:
            row, outcome = run_one(row, build, args.run_seconds)
        return row, outcome, time.monotonic() - begin

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for done in concurrent.futures.as_completed([pool.submit(timed, r) for r in order]):
            row, outcome, seconds = done.result()
            if outcome.startswith("killed"):
                kind = "killed"
            elif outcome.startswith("proved"):
                kind = "proved"
            elif outcome == "survived" and row["id"] in waived:
                kind = "waived"
            elif outcome == "survived" and row["id"] in known:
                kind = "known"
            else:
                kind = "failed"
            counts[kind] += 1
            note = {"waived": " (waived)", "known": " (known issue)", "failed": " (FAIL)"}.get(kind, "")
            print(f"mutants: {row['id']} {row['unit']} {row['path']}:{row['line']} {outcome}{note}"
                  f" in {seconds:.0f} s", flush=True)
    print(f"mutants: every row done in {time.monotonic() - started:.0f} s")
    print(f"mutants: {len(selected)} rows, {counts['killed']} killed, {counts['proved']} proved equivalent,"
          f" {counts['waived']} waived, {counts['known']} known, {counts['failed']} failed")
    sys.exit(1 if counts["failed"] else 0)


if __name__ == "__main__":
    main()
