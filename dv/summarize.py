#!/usr/bin/env python3
"""Collect TEST lines from the test outputs and apply the known-failures list."""
import pathlib
import re
import sys

out_dir = pathlib.Path(sys.argv[1])
known_file = pathlib.Path(sys.argv[2])

known = set()
if known_file.exists():
    for line in known_file.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            known.add(line)

line_re = re.compile(r"^TEST\s+(\S+)\s+(PASS|FAIL)\b")
results = {}
silent = []
for out in sorted(out_dir.glob("*.out")):
    seen = False
    for line in out.read_text(errors="replace").splitlines():
        match = line_re.match(line.strip())
        if match:
            seen = True
            name, verdict = match.groups()
            if results.get(name) != "FAIL":
                results[name] = verdict
    if not seen:
        silent.append(out.stem)

passed = [n for n, v in results.items() if v == "PASS"]
failed = [n for n, v in results.items() if v == "FAIL" and n not in known]
known_failed = [n for n, v in results.items() if v == "FAIL" and n in known]
known_passing = sorted(n for n in known if results.get(n) == "PASS")
known_missing = sorted(n for n in known if n not in results)

for name in silent:
    print(f"target {name} printed no test result")
for name in sorted(failed):
    print(f"failed: {name}")
for name in sorted(known_failed):
    print(f"known issue, still failing: {name}")
for name in known_passing:
    print(f"known issue now passing, remove it from the list: {name}")
for name in known_missing:
    print(f"listed known issue did not run: {name}")

print(f"{len(passed)} passed, {len(failed) + len(silent) + len(known_missing)} failed")
if known_failed:
    print(f"({len(known_failed)} listed known issues failed and are not counted)")
sys.exit(1 if (failed or silent or known_missing or not results) else 0)
