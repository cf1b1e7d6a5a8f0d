#!/usr/bin/env python3
"""Print the whole-design timing of `make synth-top` with the cells and area of every unit and the
release of rst_n at every unit."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

WORST = re.compile(r"worst slack max (-?\d+)$")
TNS = re.compile(r"tns max (-?\d+)$")
LEAVES = re.compile(r"leaf cells (\d+)$")
PART = re.compile(r"part (\S+) (\S+) (\d+) (\d+)$")
PATH = re.compile(r"path (-?\d+) (\S+) (\S+) (\S+) (\S+)$")
PEAK = re.compile(r"sta peak (\d+) KB, (\d+\.\d+) s$")
ENGINE_INDEX = re.compile(r"g_engine\\?\[(\d+)\\?\]")
RESET_BUDGET = re.compile(r"reset budget (-?\d+(?:\.\d+)?) (-?\d+(?:\.\d+)?) (\S+)$")
RESET_PORT = re.compile(r"reset port (\S+) (-?\d+\.\d+) (-?\d+\.\d+) (\S+)$")
RESET_REGISTER = re.compile(r"reset register (\S+) (recovery|removal) (-?\d+\.\d+)$")
RESET_REGISTERS = re.compile(r"reset registers (\d+)$")
SECTIONS = ("worst setup slack (ps)", "unit parts", "paths between units", "worst paths",
            "worst path", "reset release", "end of report")
PART_ROW = re.compile(r"(\S+)\s+(-?\d+|none)\s+(\d+)\s+(\d+)$")
OUTPUT_ROW = re.compile(r"\(outputs\)\s+(-?\d+)$")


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


def instance_units(parts, units, path):
    """The unit of every instance with cells under gal_top, in the order of `units`.

    A unit sits under the top as u_<unit>, and a list engine unit of the flattened shell as
    g_engine[<e>].u_engine.u_<unit>, one for each engine."""
    found = {}
    for instance in parts:
        if instance == "(top)":
            continue
        leaf = instance.replace("\\", "").rsplit(".", 1)[-1]
        unit = "gal_" + leaf.removeprefix("u_")
        if not leaf.startswith("u_") or unit not in units:
            raise ReportError(f"{path}: cells in {instance}, which is not a unit")
        found[instance] = unit
    missing = [unit for unit in units if unit not in found.values()]
    if missing or "(top)" not in parts:
        raise ReportError(f"{path}: no cells of {' '.join(missing) or 'gal_top'}")
    return dict(sorted(found.items(), key=lambda item: (units.index(item[1]), item[0])))


def reset_release(lines, instances, path):
    """The budget, the arrival at every unit's rst_n and the checks at gal_top's registers."""
    if not lines or not RESET_BUDGET.match(lines[0]):
        raise ReportError(f"{path}: no reset budget line")
    budget = RESET_BUDGET.match(lines[0])
    ports = {}
    registers = []
    count = None
    for line in lines[1:]:
        port = RESET_PORT.match(line)
        register = RESET_REGISTER.match(line)
        total = RESET_REGISTERS.match(line)
        if port:
            if port[1] in ports:
                raise ReportError(f"{path}: two reset lines of {port[1]}")
            ports[port[1]] = (float(port[2]), float(port[3]), port[4])
        elif register:
            registers.append((register[1], register[2], float(register[3])))
        elif total:
            count = int(total[1])
        else:
            raise ReportError(f"{path}: unparsed line in 'reset release': {line}")
    if count is None:
        raise ReportError(f"{path}: no count of gal_top's registers")
    if set(ports) != set(instances):
        missing = sorted(set(instances) - set(ports))
        extra = sorted(set(ports) - set(instances))
        raise ReportError(f"{path}: rst_n not timed at {' '.join(missing) or '-'}, "
                          f"timed at {' '.join(extra) or '-'}, which is not a unit")
    return float(budget[1]), float(budget[2]), budget[3], ports, registers, count


def instance_label(instance, unit, instances):
    if list(instances.values()).count(unit) == 1:
        return unit
    match = ENGINE_INDEX.search(instance)
    return f"{unit}[{match[1]}]" if match else instance


def unit_alone(work):
    """Worst slack and cells per part from the timing report of `make synth`, if it has ended."""
    path = work / "timing.txt"
    if not path.is_file():
        return None
    lines = path.read_text(errors="replace").splitlines()
    if "worst setup slack per unit (ps)" not in lines:
        return None
    worst = [WORST.match(line) for line in lines if line.startswith("worst slack max")]
    if not worst or not worst[0]:
        raise ReportError(f"{path}: no worst slack line")
    start = lines.index("worst setup slack per unit (ps)") + 2
    parts = {}
    for line in lines[start:]:
        if not line.strip():
            break
        if OUTPUT_ROW.match(line):
            continue
        match = PART_ROW.match(line)
        if not match:
            raise ReportError(f"{path}: unparsed line in the table of parts: {line}")
        parts[match[1]] = int(match[3])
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
    parser.add_argument("--suffix", default="",
                        help="the ending of the netlist folders at a named build (-top-small)")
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

        parts = {}
        for match in parse_lines(sections["unit parts"], PART, args.timing, "unit parts"):
            parts.setdefault(match[1], {})[match[2]] = (int(match[3]), int(match[4]))
        instances = instance_units(parts, args.units, args.timing)
        linked = sum(count for unit in parts.values() for count, _ in unit.values())
        if linked != figures["leaves"]:
            raise ReportError(f"{args.timing}: the parts hold {linked} cells, the design "
                              f"{figures['leaves']}")

        crossing = parse_lines(sections["paths between units"], PATH, args.timing,
                               "paths between units")
        if not crossing:
            raise ReportError(f"{args.timing}: no paths between units")
        paths = parse_lines(sections["worst paths"], PATH, args.timing, "worst paths")
        if not paths:
            raise ReportError(f"{args.timing}: no paths")
        if not any(line.strip().endswith(("slack (MET)", "slack (VIOLATED)"))
                   for line in sections["worst path"]):
            raise ReportError(f"{args.timing}: the worst path has no slack line")
        reset_max, reset_min, port_buffer, reset_ports, reset_registers, top_registers = \
            reset_release(sections["reset release"], instances, args.timing)

        # a unit's own run is compared with the cells linked here, and a unit whose run has
        # not ended is printed as not timed alone
        alone = {}
        states = {}
        for instance, unit in instances.items():
            work = args.build / "synth" / f"{unit}{args.suffix}"
            figures_alone = unit_alone(work)
            if figures_alone is not None:
                counts = {part: count for part, (count, _) in parts[instance].items()}
                if figures_alone[1] != counts:
                    raise ReportError(f"{unit}: the cells of its own run differ from those "
                                      "linked")
                alone[unit] = figures_alone[0]
            states[unit] = rtl_state(work, unit_sources(unit))
        shell_work = args.build / "synth-top" / f"gal_top{args.suffix}"
        states["gal_top"] = rtl_state(shell_work, ["rtl/top/gal_top.sv",
                                                   "rtl/top/gal_engine.sv",
                                                   "rtl/common/gal_rst_sync.sv",
                                                   "rtl/gal_pkg.sv"])
    except (ReportError, OSError) as error:
        print(f"TEST synth_top FAIL ({error})")
        return 1

    print(f"worst setup slack {figures['worst']} ps, total negative slack {figures['tns']} ps, "
          f"{figures['leaves']:,} cells linked")
    print(f"\n{'unit':<10} {'alone':>6} {'cells':>10} {'area um2':>9}  two largest parts "
          "(cells, um2)")
    total_area = 0
    for instance, unit in instances.items():
        cells = sum(count for count, _ in parts[instance].values())
        area = sum(part_area for _, part_area in parts[instance].values())
        total_area += area
        largest = sorted(parts[instance].items(), key=lambda item: item[1][1], reverse=True)[:2]
        named = ", ".join(f"{name} {count:,} {part_area:,}"
                          for name, (count, part_area) in largest)
        slack = str(alone[unit]) if unit in alone else "-"
        label = instance_label(instance, unit, instances)
        print(f"{label:<10} {slack:>6} {cells:>10,} {area:>9,}  {named}")
    shell_cells, shell_area = parts["(top)"]["(top)"]
    total_area += shell_area
    print(f"{'gal_top':<10} {'':>6} {shell_cells:>10,} {shell_area:>9,}")
    print(f"{'total':<10} {'':>6} {figures['leaves']:>10,} {total_area:>9,}")
    untimed = [unit for unit in args.units if unit not in alone]
    if untimed:
        print(f"not timed alone (no finished report of make synth): {' '.join(untimed)}")

    for title, listed in (("worst paths between units", crossing), ("worst paths", paths)):
        print(f"\n{title} (ps)")
        for match in listed:
            print(f"{match[1]:>6}  {match[2]} -> {match[4]}  {match[3]} -> {match[5]}")

    print(f"\nrelease of rst_n at the unit ports (ps), one {port_buffer} at each, latest at the "
          f"slow corner against {reset_max:g}, earliest at the fast corner against {reset_min:g}")
    print(f"{'unit':<11} {'latest':>7} {'slack':>7} {'earliest':>8} {'slack':>7}  launched by")
    reset_slacks = []
    for instance, unit in instances.items():
        latest, earliest, launch = reset_ports[instance]
        late_slack = reset_max - latest
        early_slack = earliest - reset_min
        reset_slacks += [late_slack, early_slack]
        label = instance_label(instance, unit, instances)
        print(f"{label:<11} {latest:>7.1f} {late_slack:>7.1f} {earliest:>8.1f} {early_slack:>7.1f}"
              f"  {launch}")
    print(f"gal_top's own registers: {top_registers}, recovery and removal paths to them: "
          f"{len(reset_registers)}")
    for name, check, slack in reset_registers:
        print(f"  {name} {check} {slack:.1f}")
        reset_slacks.append(slack)
    worst_reset = min(reset_slacks)

    print("\nnetlists")
    for unit, (commit, changed) in states.items():
        if changed is None:
            note = ", sources in this tree not compared"
        elif changed:
            note = f", {len(changed)} of its sources differ in this tree ({' '.join(changed)})"
        else:
            note = ", as in this tree"
        print(f"{unit:<10} RTL of {commit}{note}")
    print(f"\nsta {int(peak[-1][1]) / 2**20:.1f} GB, {float(peak[-1][2]):.0f} s")

    failures = []
    if figures["worst"] < 0:
        failures.append(f"setup slack {figures['worst']} ps")
    if worst_reset < 0:
        failures.append(f"reset release slack {worst_reset:.1f} ps")
    if failures:
        print(f"TEST synth_top FAIL ({', '.join(failures)})")
        return 1
    print("TEST synth_top PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
