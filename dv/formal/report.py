#!/usr/bin/env python3
"""Print one proof's result with its depth or induction length and its run time."""
import re
import sys


def options(sby):
    mode, depth, engine, section = None, None, None, None
    for line in open(sby):
        line = line.strip()
        if line.startswith("["):
            section = line.strip("[]")
            continue
        if section == "options" and line.startswith("mode "):
            mode = line.split()[1]
        if section == "options" and line.startswith("depth "):
            depth = int(line.split()[1])
        if section == "engines" and line and engine is None:
            engine = line
    return mode, depth, engine


def bound(mode, depth, engine):
    # Name what the proof covers, which the engine and mode decide
    if mode == "prove" and engine.startswith("abc pdr"):
        return "unbounded (pdr)"
    if mode == "prove":
        return f"unbounded (k-induction length {depth or 20})"
    if mode == "bmc":
        return f"bounded to depth {depth or 20}"
    if mode == "cover":
        return f"cover to depth {depth or 20}"
    return f"mode {mode}"


def main():
    name, sby, log = sys.argv[1:4]
    text = open(log).read()
    mode, depth, engine = options(sby)
    if mode is None or engine is None:
        print(f"formal: FAIL {name}: no mode or engine in {sby}")
        return 1
    elapsed = re.search(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", text)
    passed = "DONE (PASS" in text
    if not elapsed:
        print(f"formal: FAIL {name}: no run time in the log")
        return 1
    verdict = "PASS" if passed else "FAIL"
    print(f"formal: {verdict} {name} {bound(mode, depth, engine)} in {elapsed.group(1)} s")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
