#!/usr/bin/env python3
"""Summarize test results and fail on any failure not listed as a known issue."""
import pathlib
import sys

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
