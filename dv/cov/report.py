#!/usr/bin/env python3
"""Merge the coverage data of a test run and check it per RTL unit and cover point."""
import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
UNITS = ["host", "dma", "srch", "rrec", "cons", "tree", "node", "sort", "crc", "enc", "common",
         "top"]
# gal_top and gal_pkg hold instances, wiring and types only, so Verilator gives them no points
WIRING_ONLY = {"top"}
TARGET = 90.0
COVER_FILE = "dv/tb/gal_tb_cover.sv"
# arms of if, else and case statements are line points of their own kind
ARM_KINDS = {"if", "else", "elsif", "case"}

parser = argparse.ArgumentParser()
parser.add_argument("--data", required=True)
parser.add_argument("--out", required=True)
parser.add_argument("--exclusions", required=True)
parser.add_argument("--expect", nargs="*", default=[])
args = parser.parse_args()

data_dir = pathlib.Path(args.data)
out_dir = pathlib.Path(args.out)
errors = []

# every run of the test targets left its file
missing = [name for name in args.expect if not (data_dir / f"{name}.dat").is_file()]
for name in missing:
    errors.append(f"missing coverage data: {name}.dat")
files = sorted(data_dir.glob("*.dat"))
if not files:
    print("coverage FAIL: no data files in", data_dir)
    sys.exit(1)

merged = out_dir / "merged.dat"
result = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                        capture_output=True, text=True)
if result.returncode != 0 or not merged.is_file():
    print(result.stdout + result.stderr)
    print("coverage FAIL: verilator_coverage could not merge the data")
    sys.exit(1)


def span(text):
    lines = set()
    for part in text.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def relative(path):
    full = pathlib.Path(path)
    if not full.is_absolute():
        full = ROOT / full
    try:
        return str(full.resolve().relative_to(ROOT))
    except ValueError:
        return str(full)


def unit_of(path):
    parts = path.split("/")
    if parts[0] != "rtl":
        return None
    if len(parts) == 2 or parts[1] == "top":
        return "top"
    return parts[1] if parts[1] in UNITS else None


# points are keyed without their hierarchy, so a line is hit when any instance in any run hit it
point_re = re.compile(r"^C '(.*)' (\d+)$")
lines_hit = collections.defaultdict(int)
arms = collections.defaultdict(int)
bins = collections.defaultdict(int)
for number, line in enumerate(merged.read_text(errors="replace").splitlines(), 1):
    if number == 1 and line.startswith("# SystemC::Coverage"):
        continue
    match = point_re.match(line)
    if not match:
        errors.append(f"unparsed line {number} of {merged}: {line[:80]}")
        continue
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
    count = int(match.group(2))
    kind = fields.get("t")
    path = relative(fields.get("f", ""))
    if kind == "covergroup":
        if path == COVER_FILE:
            bins[fields["h"]] += count
        continue
    if unit_of(path) is None or kind not in ("line", "branch"):
        continue
    where = (path, int(fields["l"]), int(fields["n"]), fields.get("o", ""))
    if kind == "branch" or fields.get("o") in ARM_KINDS:
        arms[where] += count
    if kind == "line":
        for source_line in span(fields.get("S", fields["l"])):
            lines_hit[(path, source_line)] += count

# exclusions: path, line or range, reason
excluded = collections.defaultdict(list)
for number, line in enumerate(pathlib.Path(args.exclusions).read_text().splitlines(), 1):
    line = line.split("#", 1)[0].strip()
    if not line:
        continue
    match = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$", line)
    if not match:
        errors.append(f"exclusion line {number} has no path, line and reason: {line}")
        continue
    path, low, high, _ = match.groups()
    excluded[path].append((int(low), int(high or low), number))


def exclusion(path, line):
    for low, high, number in excluded.get(path, []):
        if low <= line <= high:
            return number
    return None


used = set()
totals = {unit: [0, 0, 0, 0] for unit in UNITS}
missed_lines = []
missed_arms = []
for (path, line), count in sorted(lines_hit.items()):
    rule = exclusion(path, line)
    if rule is not None:
        used.add(rule)
        continue
    entry = totals[unit_of(path)]
    entry[1] += 1
    if count:
        entry[0] += 1
    else:
        missed_lines.append(f"{path}:{line}")
for (path, line, column, kind), count in sorted(arms.items()):
    rule = exclusion(path, line)
    if rule is not None:
        used.add(rule)
        continue
    entry = totals[unit_of(path)]
    entry[3] += 1
    if count:
        entry[2] += 1
    else:
        missed_arms.append(f"{path}:{line}:{column} {kind}")
for path, ranges in excluded.items():
    for low, high, number in ranges:
        if number not in used:
            errors.append(f"exclusion line {number} ({path}:{low}) matches no coverage point")


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


print(f"{'unit':8} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
for unit in UNITS:
    line_hit, line_total, arm_hit, arm_total = totals[unit]
    line_pct = percent(line_hit, line_total)
    arm_pct = percent(arm_hit, arm_total)
    if unit in WIRING_ONLY and line_total == 0 and arm_total == 0:
        print(f"{unit:8} {'no points':>15} {'':6} {'no points':>15}")
        continue
    print(f"{unit:8} {line_hit:>7} of {line_total:<5} {line_pct:6.1f} {arm_hit:>7} of "
          f"{arm_total:<5} {arm_pct:6.1f}")
    if line_total == 0 or arm_total == 0:
        errors.append(f"unit {unit} has no line or branch points in the data")
    elif line_pct < TARGET or arm_pct < TARGET:
        errors.append(f"unit {unit} below {TARGET:.0f}%: lines {line_pct:.1f}%, branches "
                      f"{arm_pct:.1f}%")

print()
print("cover points")
if not bins:
    errors.append(f"no cover points from {COVER_FILE} in the data")
for name, count in sorted(bins.items()):
    print(f"  {name:60} {count}")
    if count == 0:
        errors.append(f"cover point never hit: {name}")

(out_dir / "uncovered.txt").write_text("\n".join(missed_lines + missed_arms) + "\n")
print()
print(f"{len(missed_lines)} lines and {len(missed_arms)} branch arms not covered, listed in "
      f"{out_dir / 'uncovered.txt'}")
for error in errors:
    print("coverage FAIL:", error)
print("coverage", "FAIL" if errors else "PASS")
sys.exit(1 if errors else 0)
