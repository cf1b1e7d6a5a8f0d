#!/usr/bin/env python3
"""Print the whole-design timing of `make synth-top` with the cells and area of every unit."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

WORST = re.compile(r"worst slack max (-?\d+)$")
TNS = re.compile(r"tns max (-?\d+)$")
LEAVES = re.compile(r"leaf cells (\d+)$")
BOUNDARY = re.compile(r"boundary (\S+) (input|output) (?:(-?\d+) (\S+) (\S+) (\S+) (\S+)|none)$")
PATH = re.compile(r"path (-?\d+) (\S+) (\S+) (\S+) (\S+)$")
PEAK = re.compile(r"sta peak (\d+) KB, (\d+\.\d+) s$")
SECTIONS = ("worst setup slack (ps)", "unit boundaries", "worst paths", "worst path",
            "end of report")
PART_ROW = re.compile(r"(\S+)\s+(-?\d+|none)\s+(\d+)\s+(\d+)$")
OUTPUT_ROW = re.compile(r"\(outputs\)\s+(-?\d+)$")
CELL_LINE = re.compile(r"^\s+\w+_ASAP7_75t_R\s", re.MULTILINE)


class ReportError(Exception):
    pass


def split_sections(text, path):
    sections = {}
    current = None
    for line in text.splitlines():
        if line in SECTIONS:
            current = line
            sections[current] = []
        elif current is not None and line.strip():
            sections[current].append(line)
    for name in SECTIONS:
        if name not in sections:
            raise ReportError(f"{path}: no section '{name}'")
    return sections


def parse_lines(lines, pattern, path, section):
    parsed = []
    for line in lines:
        match = pattern.match(line)
        if not match:
            raise ReportError(f"{path}: unparsed line in '{section}': {line}")
        parsed.append(match)
    return parsed


def unit_figures(work):
    """Worst slack, cells, area and parts from the timing report of `make synth`."""
    path = work / "timing.txt"
    if not path.is_file():
        raise ReportError(f"missing {path}")
    lines = path.read_text(errors="replace").splitlines()
    worst = [WORST.match(line) for line in lines if line.startswith("worst slack max")]
    if not worst or not worst[0]:
        raise ReportError(f"{path}: no worst slack line")
    if "worst setup slack per unit (ps)" not in lines:
        raise ReportError(f"{path}: no table of parts")
    start = lines.index("worst setup slack per unit (ps)") + 2
    parts = []
    for line in lines[start:]:
        if not line.strip():
            break
        if OUTPUT_ROW.match(line):
            continue
        match = PART_ROW.match(line)
        if not match:
            raise ReportError(f"{path}: unparsed line in the table of parts: {line}")
        parts.append((match[1], int(match[3]), int(match[4])))
    if not parts:
        raise ReportError(f"{path}: empty table of parts")
    return int(worst[0][1]), parts


def rtl_state(work, sources):
    """The RTL commit of a netlist, and the sources that differ from it in this tree."""
    commit_file = work / "rtl_commit"
    if not commit_file.is_file():
        return "unrecorded", None
    commit = commit_file.read_text().strip()
    if not commit or commit.endswith("with uncommitted changes"):
        return commit or "unrecorded", None
    result = subprocess.run(["git", "diff", "--name-only", commit, "--", *sources],
                            capture_output=True, text=True)
    if result.returncode:
        raise ReportError(f"git diff against {commit} failed: {result.stderr.strip()}")
    return commit, result.stdout.split()


def unit_sources(unit):
    folder = unit.removeprefix("gal_")
    sources = ["rtl/gal_pkg.sv"]
    for listing in ("rtl/common/common.f", f"rtl/{folder}/{folder}.f"):
        result = subprocess.run(["syn/files.sh", listing], capture_output=True, text=True)
        if result.returncode:
            raise ReportError(f"syn/files.sh {listing} failed: {result.stderr.strip()}")
        sources += result.stdout.split()
    return sources


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("timing", type=Path, help="the output of syn/top_timing.tcl")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--build", type=Path, default=Path("build"))
    args = parser.parse_args()

    try:
        if not args.timing.is_file():
            raise ReportError(f"missing {args.timing}")
        text = args.timing.read_text(errors="replace")
        sections = split_sections(text, args.timing)
        peak = [PEAK.match(line) for line in text.splitlines() if line.startswith("sta peak")]
        if not peak or not peak[-1]:
            raise ReportError(f"{args.timing}: no run time line")

        figures = {}
        for line in sections["worst setup slack (ps)"]:
            for name, pattern in (("worst", WORST), ("tns", TNS), ("leaves", LEAVES)):
                match = pattern.match(line)
                if match:
                    figures[name] = int(match[1])
                    break
            else:
                raise ReportError(f"{args.timing}: unparsed line in 'worst setup slack': {line}")
        if set(figures) != {"worst", "tns", "leaves"}:
            raise ReportError(f"{args.timing}: worst slack, tns or leaf count missing")

        boundaries = parse_lines(sections["unit boundaries"], BOUNDARY, args.timing,
                                 "unit boundaries")
        instances = {f"u_{unit.removeprefix('gal_')}" for unit in args.units}
        if {match[1] for match in boundaries} != instances:
            raise ReportError(f"{args.timing}: the unit instances are not {sorted(instances)}")
        paths = parse_lines(sections["worst paths"], PATH, args.timing, "worst paths")
        if not paths:
            raise ReportError(f"{args.timing}: no paths")
        if not any(line.strip().endswith(("slack (MET)", "slack (VIOLATED)"))
                   for line in sections["worst path"]):
            raise ReportError(f"{args.timing}: the worst path has no slack line")

        units = {}
        for unit in args.units:
            work = args.build / "synth" / unit
            netlist = work / "results/asap7" / unit / "base/1_2_yosys.v"
            if not netlist.is_file():
                raise ReportError(f"missing {netlist}")
            units[unit] = unit_figures(work) + rtl_state(work, unit_sources(unit))
        shell_work = args.build / "synth-top" / "gal_top"
        shell = shell_work / "gal_top.v"
        shell_cells = len(CELL_LINE.findall(shell.read_text()))
        shell_state = rtl_state(shell_work, ["rtl/top/gal_top.sv", "rtl/common/gal_rst_sync.sv",
                                             "rtl/gal_pkg.sv"])
        total_cells = shell_cells + sum(sum(part[1] for part in units[unit][1]) for unit in units)
        if total_cells != figures["leaves"]:
            raise ReportError(f"OpenSTA linked {figures['leaves']} leaf cells, the unit reports "
                              f"and gal_top's netlist hold {total_cells}")
    except (ReportError, OSError) as error:
        print(f"TEST synth_top FAIL ({error})")
        return 1

    print(f"worst setup slack {figures['worst']} ps, total negative slack {figures['tns']} ps, "
          f"{figures['leaves']:,} cells linked")
    print(f"\n{'unit':<10} {'alone':>6} {'cells':>10} {'area um2':>9}  two largest parts "
          "(cells, um2)")
    total_area = 0
    for unit, (worst, parts, _, _) in units.items():
        cells = sum(part[1] for part in parts)
        area = sum(part[2] for part in parts)
        total_area += area
        largest = sorted(parts, key=lambda part: part[2], reverse=True)[:2]
        named = ", ".join(f"{name} {count:,} {part_area:,}" for name, count, part_area in largest)
        print(f"{unit:<10} {worst:>6} {cells:>10,} {area:>9,}  {named}")
    print(f"{'gal_top':<10} {'':>6} {shell_cells:>10,}")
    print(f"{'total':<10} {'':>6} {total_cells:>10,} {total_area:>9,}")

    print("\nworst path through each unit's inputs and outputs (ps)")
    for match in boundaries:
        if match[3] is None:
            print(f"{match[1]:<7} {match[2]:<7} none")
        else:
            print(f"{match[1]:<7} {match[2]:<7} {match[3]:>6}  {match[5]} -> {match[7]}")

    print("\nworst paths (ps)")
    for match in paths:
        print(f"{match[1]:>6}  {match[2]} -> {match[4]}  {match[3]} -> {match[5]}")

    print("\nnetlists")
    for unit, (_, _, commit, changed) in list(units.items()) + [("gal_top", (0, 0) + shell_state)]:
        if changed is None:
            note = ", sources in this tree not compared"
        elif changed:
            note = f", {len(changed)} of its sources differ in this tree ({' '.join(changed)})"
        else:
            note = ", as in this tree"
        print(f"{unit:<10} RTL of {commit}{note}")
    print(f"\nsta {int(peak[-1][1]) / 2**20:.1f} GB, {float(peak[-1][2]):.0f} s")

    verdict = "PASS" if figures["worst"] >= 0 else "FAIL"
    print(f"TEST synth_top {verdict}")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
