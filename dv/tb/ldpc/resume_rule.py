#!/usr/bin/env python3
"""Check that a_resume_after_done failed once for every illegal resume of the misuse run and never
for the legal one."""
import re
import sys

EVENT = re.compile(r"ldpc: (illegal|legal) resume at (\d+)")
FIRED = re.compile(r"^\[(\d+)\].*Assertion failed in \S*\.(\w+)")
END = "ldpc: resume misuse: 3 illegal and 1 legal resumes driven"


def main():
    text = open(sys.argv[1], errors="replace").read()
    events = [(int(m.group(2)), m.group(1)) for m in EVENT.finditer(text)]
    fired = []
    for line in text.splitlines():
        found = FIRED.search(line)
        if found:
            fired.append((int(found.group(1)), found.group(2)))
    bad = []
    if END not in text:
        bad.append("the misuse run did not reach its end")
    if [kind for _, kind in events] != ["illegal", "legal", "illegal", "illegal"]:
        bad.append(f"expected 3 illegal and 1 legal resumes in order, found {events}")
    others = [f for f in fired if f[1] != "a_resume_after_done"]
    if others:
        bad.append(f"other assertions failed: {others}")

    # Each resume owns the time up to the next one
    times = [f[0] for f in fired if f[1] == "a_resume_after_done"]
    for index, (start, kind) in enumerate(events):
        stop = events[index + 1][0] if index + 1 < len(events) else float("inf")
        count = sum(start <= t < stop for t in times)
        want = 1 if kind == "illegal" else 0
        print(f"resume_rule: {kind} resume at {start}: a_resume_after_done failed {count} times,"
              f" expected {want}")
        if count != want:
            bad.append(f"{kind} resume at {start} failed the assertion {count} times, expected {want}")
    if times and events and min(times) < events[0][0]:
        bad.append("the assertion failed before the first resume")
    for line in bad:
        print(f"resume_rule: FAIL {line}")
    if bad:
        sys.exit(1)
    print("resume_rule: PASS")


if __name__ == "__main__":
    main()
