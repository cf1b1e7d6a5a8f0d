#!/usr/bin/env python3
"""Compares the search benchmark of the shipped build with that of the one-engine build.

Each run's output must hold a passing search_bench and one figure line per memory model,
both builds must have run the same benchmark (equal fingerprints), every planted DCI must be
found in both, and the shipped build's cycles must be at most 60% of the one-engine build's.
Usage: search_engines.py <shipped run output> <engine1 run output>
"""

import re
import sys

SHARE_MAX = 60.0
MEMORIES = ("ideal", "random")
FIGURE_RE = re.compile(
    r"bench figure: memory\s+(\w+) threshold 0x([0-9a-f]+) engines (\d+) cycles (\d+) "
    r"dci found (\d+) of 4 fingerprint ([0-9a-f]+)$")


def read_run(path, errors):
    figures = {}
    passed = False
    try:
        lines = open(path, errors="replace").read().splitlines()
    except OSError as err:
        errors.append(f"{path}: {err}")
        return figures
    for line in lines:
        if re.match(r"^TEST search_bench PASS\b", line):
            passed = True
        if "bench figure:" not in line:
            continue
        match = FIGURE_RE.search(line.strip())
        if not match:
            errors.append(f"{path}: unparsed figure line: {line.strip()}")
            continue
        memory, threshold, engines, cycles, found, fingerprint = match.groups()
        if memory in figures:
            errors.append(f"{path}: two figure lines for {memory} memory")
        figures[memory] = {
            "threshold": int(threshold, 16),
            "engines": int(engines),
            "cycles": int(cycles),
            "found": int(found),
            "fingerprint": fingerprint,
        }
    if not passed:
        errors.append(f"{path}: search_bench did not pass")
    return figures


def main():
    if len(sys.argv) != 3:
        print(__doc__)
        return 2
    errors = []
    shipped = read_run(sys.argv[1], errors)
    single = read_run(sys.argv[2], errors)
    for memory in MEMORIES:
        two = shipped.get(memory)
        one = single.get(memory)
        if two is None or one is None:
            errors.append(f"{memory} memory: figure line missing")
            continue
        for name, run in (("shipped", two), ("engine1", one)):
            if run["threshold"] != 0:
                errors.append(f"{memory} memory, {name} build: threshold {run['threshold']:#x}, not 0")
            if run["found"] != 4:
                errors.append(f"{memory} memory, {name} build: {run['found']} of 4 planted DCIs found")
        if one["engines"] != 1:
            errors.append(f"{memory} memory: the engine1 build reports {one['engines']} engines")
        if two["fingerprint"] != one["fingerprint"]:
            errors.append(f"{memory} memory: the builds ran different benchmarks "
                          f"({two['fingerprint']} and {one['fingerprint']})")
        if one["cycles"] == 0 or two["cycles"] == 0:
            errors.append(f"{memory} memory: no cycle count")
            continue
        share = 100.0 * two["cycles"] / one["cycles"]
        print(f"search bench, {memory} memory, threshold 0: {two['cycles']} cycles with "
              f"{two['engines']} engines, {one['cycles']} with 1, {share:.1f}% (target at most "
              f"{SHARE_MAX:.0f}%)")
        if share > SHARE_MAX:
            errors.append(f"{memory} memory: {share:.1f}% of the one-engine cycles, over "
                          f"{SHARE_MAX:.0f}%")
    for error in errors:
        print(f"ERROR {error}")
    verdict = "FAIL" if errors else "PASS"
    print(f"TEST top.search_bench_engines {verdict}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
