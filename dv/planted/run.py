#!/usr/bin/env python3
"""Apply each planted bug to a copy of the tree and check that its assertion fails in its test or proof."""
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
RUN_SECONDS = 900


def rows(table):
    for line in table.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != 6:
            sys.exit(f"planted: row has {len(fields)} columns, expected 6: {line}")
        ident, path, old, new, test, assertion = fields
        yield dict(id=ident, path=path, old=old, new=new, test=test, assertion=assertion)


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

    # Break the copy only, on the one line that holds the old text
    target = copy / row["path"]
    text = target.read_text().split("\n")
    if text.count(row["old"]) != 1:
        return row, "line gone"
    text[text.index(row["old"])] = row["new"]
    target.write_text("\n".join(text))

    # Build and run the test, or run the proof; only a failure of the named assertion counts
    log_path = copy / "planted.log"
    make = ["make", "--no-print-directory", "VJOBS=2"]
    steps = [row["test"]] if row["test"].startswith("proof-") else [f"build-{row['test']}", f"run-{row['test']}"]
    with open(log_path, "w") as log:
        for step in steps:
            log.write(f"planted: make {step}\n")
            log.flush()
            try:
                ran = subprocess.run(make + [step], cwd=copy, stdout=log, stderr=subprocess.STDOUT,
                                     timeout=RUN_SECONDS)
            except subprocess.TimeoutExpired:
                return row, "timed out"
            if ran.returncode != 0 and step.startswith("build-"):
                return row, "does not build"
    output = log_path.read_text(errors="replace")
    for formal_log in (copy / "build" / "formal").glob("*.log"):
        output += formal_log.read_text(errors="replace")
    label = re.escape(row["assertion"])
    fired = re.search(r"(Assertion failed in|failed assertion) \S*\." + label + r"\b", output)
    if ran.returncode == 0:
        return row, "test passed"
    if not fired:
        return row, "test failed without the assertion"
    return row, "caught"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/planted")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--rows", help="comma-separated row ids to run instead of every row")
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    selected = list(rows(HERE / "bugs.tsv"))
    if args.rows:
        wanted = set(args.rows.split(","))
        selected = [r for r in selected if r["id"] in wanted]
    if not selected:
        sys.exit("planted: no row selected")
    print(f"planted: {len(selected)} rows", flush=True)
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(lambda r: (time.monotonic(), run_one(r, build)), r) for r in selected]
        for done in concurrent.futures.as_completed(futures):
            begin, (row, outcome) = done.result()
            bad += outcome != "caught"
            print(f"planted: {row['id']} {row['path']} {row['assertion']} in {row['test']}: {outcome}"
                  f" ({time.monotonic() - begin:.0f} s)", flush=True)
    print(f"planted: {len(selected) - bad} caught, {bad} not caught")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
