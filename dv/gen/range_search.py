#!/usr/bin/env python3
"""Seed search of the four-engine busy run: the model's engines in a global iteration at once."""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

GLOBAL_START = re.compile(r"^be: cycle (\d+) global_start (\d+)$")
ABORT = re.compile(r"^be: cycle (\d+) abort (\d+) ")
JOB_DISPATCH = re.compile(r"^be: cycle (\d+) job dispatch (\d+) ")
JOB_DONE = re.compile(r"^be: cycle (\d+) job done (\d+) ")
GATE = re.compile(r"^gate (\d+) tag (0x[0-9a-f]+) status (-?\d+) iterations \d+ globals (\d+) .* "
                  r"dispatch (-?\d+) engine (-?\d+) done (-?\d+) ")
SUMMARY = re.compile(r"^read_chain: back end \d+ cycles, (\d+) committed, (\d+) forced, (\d+) refused, OK (\d+)")


def parse():
    p = argparse.ArgumentParser(description=__doc__)
    p.add_argument("--root", default=".", help="repository root")
    p.add_argument("--bin", required=True, help="folder of the model tools")
    p.add_argument("--rows", required=True, help="zone rows of the run")
    p.add_argument("--snr", type=float, required=True)
    p.add_argument("--sectors", type=int, default=48)
    p.add_argument("--first-seed", type=int, required=True)
    p.add_argument("--step", type=int, default=48, help="seed step between candidates")
    p.add_argument("--runs", type=int, required=True, help="number of candidates")
    p.add_argument("--tag", default="0x4C00", help="tag of the first sector")
    p.add_argument("--backend", type=int, nargs=3, default=(16, 4, 2), metavar=("SLOTS", "ENGINES", "RECOVERY"))
    p.add_argument("--reset-lead", type=int, required=True)
    p.add_argument("--jobs", type=int, default=2)
    p.add_argument("--out", required=True, help="output folder")
    return p.parse_args()


def run(command, out_path=None):
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        sys.stderr.write(result.stdout[-2000:] + result.stderr[-2000:])
        raise RuntimeError(f"{' '.join(command)} failed with status {result.returncode}")
    if out_path:
        with open(out_path, "w", encoding="ascii") as handle:
            handle.write(result.stdout)
    return result.stdout


def spans_of(trace, engines, sectors):
    """Spans [start, end) in which each engine is in a global iteration, and the run's counts."""
    starts = [[] for _ in range(engines)]
    ends = [[] for _ in range(engines)]
    gates = 0
    globals_decoded = 0
    summary = None
    for line in trace.splitlines():
        match = GLOBAL_START.match(line)
        if match:
            starts[int(match.group(2))].append(int(match.group(1)) + 1)
            continue
        match = ABORT.match(line) or JOB_DONE.match(line) or JOB_DISPATCH.match(line)
        if match:
            # o_abort follows the decision by one cycle, a job's o_done is in the cycle of its line
            offset = 1 if ABORT.match(line) or JOB_DISPATCH.match(line) else 0
            ends[int(match.group(2))].append(int(match.group(1)) + offset)
            continue
        match = GATE.match(line)
        if match:
            gates += 1
            globals_decoded += int(match.group(4))
            dispatch, engine, done = int(match.group(5)), int(match.group(6)), int(match.group(7))
            if dispatch > 0:
                ends[engine].append(dispatch)
            if done > 0:
                ends[engine].append(done)
            continue
        match = SUMMARY.match(line)
        if match:
            summary = [int(v) for v in match.groups()]
    if gates != sectors:
        raise RuntimeError(f"{gates} gate lines for {sectors} sectors")
    if summary is None:
        raise RuntimeError("no back-end summary line")
    if not any(line.startswith("be: cycle") for line in trace.splitlines()):
        raise RuntimeError("no back-end event lines, the trace is off")

    # Close each start at the engine's first done, abort or dispatch at or after it. A second
    # global iteration of one dispatch falls inside the span of the first.
    spans = []
    for engine in range(engines):
        later = sorted(ends[engine])
        span_end = None
        for start in sorted(starts[engine]):
            if span_end is not None and start < span_end:
                continue
            span_end = next((cycle for cycle in later if cycle >= start), None)
            if span_end is None:
                raise RuntimeError(f"engine {engine} starts a global iteration in {start} and never ends it")
            spans.append((start, span_end))
    global_starts = sum(len(s) for s in starts)
    if global_starts < globals_decoded:
        raise RuntimeError(f"{global_starts} global starts, but the decoded sectors took {globals_decoded}")
    return spans, global_starts, globals_decoded, summary


def busy_of(spans, engines):
    """Greatest number of engines in a global iteration at once, and the cycles and spans with all."""
    events = []
    for start, end in spans:
        if end > start:
            events.append((start, 1))
            events.append((end, -1))
    # Ends sort ahead of starts in one cycle, because a span stops before the cycle of its end
    events.sort()
    count = peak = 0
    all_cycles = all_spans = 0
    previous = None
    for cycle, step in events:
        if count >= engines:
            all_cycles += cycle - previous
        was_all = count >= engines
        count += step
        peak = max(peak, count)
        if count >= engines and not was_all:
            all_spans += 1
        previous = cycle
    return peak, all_cycles, all_spans


def candidate(args, index):
    seed = args.first_seed + args.step * index
    folder = os.path.join(args.out, f"seed_{seed}")
    os.makedirs(folder, exist_ok=True)
    prefix = os.path.join(folder, "run")
    root = args.root
    run([sys.executable, os.path.join(root, "dv/gen/rt_run.py"), "--root", root, "--bin", args.bin, "--sectors",
         str(args.sectors), "--snr", str(args.snr), "--seed", str(seed), "--tag", args.tag, "--out", prefix],
        os.path.join(folder, "run.log"))
    slots, engines, recovery = args.backend
    trace = run([os.path.join(args.bin, "read_chain"), "--code", os.path.join(root, "dv/tests/cases/codes"),
                 "code_23x152", "--rows", args.rows, "--samples", prefix + ".samples", "--gates", prefix + ".gates",
                 "--backend", str(slots), str(engines), str(recovery), "--reset-lead", str(args.reset_lead),
                 "--trace"], os.path.join(folder, "trace.txt"))
    shutil.rmtree(prefix + ".work", ignore_errors=True)
    spans, global_starts, globals_decoded, summary = spans_of(trace, engines, args.sectors)
    peak, all_cycles, all_spans = busy_of(spans, engines)
    committed, forced, refused, decoded_ok = summary
    return {"index": index, "seed": seed, "peak": peak, "all_cycles": all_cycles, "all_spans": all_spans,
            "global_starts": global_starts, "globals": globals_decoded, "committed": committed, "forced": forced,
            "refused": refused, "ok": decoded_ok}


def main():
    args = parse()
    engines = args.backend[1]
    os.makedirs(args.out, exist_ok=True)
    print(f"range-wide-search: {args.runs} candidates from seed {args.first_seed} in steps of {args.step}, "
          f"{args.sectors} sectors at {args.snr} dB, {engines} engines, {args.jobs} at a time", flush=True)

    # Run candidates in seed order until every one below the lowest qualifying one is done
    results = {}
    best = None
    failed = []
    printed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        running = {}
        following = 0
        while running or following < args.runs:
            while len(running) < args.jobs and following < args.runs and (best is None or following < best):
                running[pool.submit(candidate, args, following)] = following
                following += 1
            if not running:
                break
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                index = running.pop(future)
                try:
                    results[index] = future.result()
                except RuntimeError as error:
                    results[index] = None
                    failed.append(index)
                    print(f"range-wide-search: FAIL seed {args.first_seed + args.step * index}: {error}",
                          flush=True)
                    continue
                if results[index]["peak"] >= engines and (best is None or index < best):
                    best = index

            # Report finished candidates in seed order
            while printed in results:
                result = results[printed]
                if result is not None:
                    print(f"range-wide-search: seed {result['seed']}: at most {result['peak']} engines in a global "
                          f"iteration at once, {result['all_cycles']} cycles with all {engines} in "
                          f"{result['all_spans']} spans, {result['global_starts']} global starts, "
                          f"{result['committed']} committed, {result['ok']} OK, {result['forced']} forced",
                          flush=True)
                printed += 1

    if failed:
        print(f"range-wide-search: FAIL, {len(failed)} candidates did not run")
        return 1
    if best is None:
        print(f"range-wide-search: no candidate of {args.runs} has {engines} engines in a global iteration at once")
        return 3
    seed = args.first_seed + args.step * best
    with open(os.path.join(args.out, "seed.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{seed}\n")
    print(f"range-wide-search: seed {seed} (candidate {best}) is the lowest with {engines} engines in a global "
          f"iteration at once")
    return 0


if __name__ == "__main__":
    sys.exit(main())
