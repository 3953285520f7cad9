#!/usr/bin/env python3
"""Apply each active mutant to a copy of the tree and run the tests that must catch it."""
import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
RUN_SECONDS = 600
VJOBS = 2


def rows():
    for line in (HERE / "mutants.tsv").read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        ident, unit, kind, path, number, test, old, new = line.split("\t")
        yield dict(id=ident, unit=unit, kind=kind, path=path, line=int(number), tests=test.split(","),
                   old=old, new=new)


def listed(name):
    path = HERE / name
    return {l.split()[0] for l in path.read_text().splitlines() if l.strip() and not l.startswith("#")}


def run_one(row, build):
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

    # Build once for every test of the row. Top-level tests of one configuration share one build,
    # which holds only the row's own top-level tests to keep it short.
    log = open(copy / "mutant.log", "w")
    make = ["make", "--no-print-directory", f"VJOBS={VJOBS}", f"TOP_ONLY={' '.join(row['tests'])}"]
    built = subprocess.run(make + [f"build-{test}" for test in row["tests"]], cwd=copy,
                           stdout=log, stderr=subprocess.STDOUT)
    if built.returncode != 0:
        return row, "does not build"

    # Run the tests in turn until one fails
    for test in row["tests"]:
        log.write(f"mutant: running {test}\n")
        log.flush()
        try:
            ran = subprocess.run(make + [f"run-{test}"], cwd=copy, stdout=log, stderr=subprocess.STDOUT,
                                 timeout=RUN_SECONDS)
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
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    active = listed("active.txt")
    waived = listed("waived.txt") | listed("equivalent.txt")
    known = listed("known.txt")
    selected = [r for r in rows() if r["unit"] in active]
    if args.rows:
        wanted = set(args.rows.split(","))
        selected = [r for r in selected if r["id"] in wanted]
        if not selected:
            print(f"mutants: no active row among {args.rows}")
            sys.exit(1)
    print(f"mutants: {len(selected)} active rows of units {' '.join(sorted(active)) or 'none'}", flush=True)
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome in pool.map(lambda r: run_one(r, build), selected):
            accepted = outcome == "survived" and row["id"] in waived
            listed_known = outcome == "survived" and row["id"] in known
            ok = outcome.startswith("killed") or accepted or listed_known
            bad += not ok
            note = " (waived or proved equivalent)" if accepted else ""
            note += " (known issue)" if listed_known else ""
            print(f"mutants: {row['id']} {row['unit']} {row['path']}:{row['line']} {outcome}{note}", flush=True)
    killed = len(selected) - bad
    print(f"mutants: {killed} passed, {bad} failed")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
