#!/usr/bin/env python3
"""Print the layout row of one finished `make pnr` run."""

import argparse
import re
import sys
from pathlib import Path

CORNER_LINE = re.compile(r"slack (setup|hold|recovery|removal) (\w+) (-?\d+(?:\.\d+)?)$")
VALUE_LINE = re.compile(r"(unrouted_nets|cells|macros|core_area|utilization) (\d+(?:\.\d+)?)$")
ELAPSED_LINE = re.compile(
    r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\. .*Peak memory: (\d+)KB\.")
DRC_ENTRY = re.compile(r"violation type: \S.*$")
DRC_DETAIL = re.compile(r"\s+(srcs:|bbox = ).*$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def corner_figures(text, path):
    slack = {}
    values = {}
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip():
            continue
        match = CORNER_LINE.match(line)
        if match:
            if (match[1], match[2]) in slack:
                raise ReportError(f"{path}:{number}: second {match[1]} slack at {match[2]}")
            slack[(match[1], match[2])] = float(match[3])
            continue
        match = VALUE_LINE.match(line)
        if match:
            if match[1] in values:
                raise ReportError(f"{path}:{number}: second {match[1]} line")
            values[match[1]] = float(match[2])
            continue
        raise ReportError(f"{path}:{number}: unparsed line: {line}")
    for key in ("unrouted_nets", "cells", "macros", "core_area", "utilization"):
        if key not in values:
            raise ReportError(f"{path}: no {key} line")
    for key in [(check, corner) for check in ("setup", "hold", "recovery", "removal")
                for corner in ("WC", "BC")]:
        if key not in slack:
            raise ReportError(f"{path}: no {key[0]} slack at {key[1]}")
    return slack, values


def drc_count(text, path):
    # the router writes an empty report when it leaves no violation
    count = 0
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip() or DRC_DETAIL.match(line):
            continue
        if not DRC_ENTRY.match(line):
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        count += 1
    return count


def check_current(final, corners_path, log_dir):
    # a run that was started again and stopped leaves the reports of the one before it
    final_time = final.stat().st_mtime
    if corners_path.stat().st_mtime < final_time:
        raise ReportError(f"{corners_path} is older than {final}")
    for log in sorted(log_dir.glob("[1-5]_*.log")):
        if log.stat().st_mtime > final_time:
            raise ReportError(f"{log} is newer than {final}, so the flow did not finish")


def run_time(log_dir):
    # every stage log of the flow ends with one summary line
    logs = sorted(log_dir.glob("[0-9]_*.log"))
    if not logs:
        raise ReportError(f"no stage logs in {log_dir}")
    seconds = 0.0
    peak_kb = 0
    for log in logs:
        lines = [line for line in log.read_text(errors="replace").splitlines()
                 if line.startswith("Elapsed time:")]
        if not lines:
            raise ReportError(f"{log}: no elapsed time line")
        for line in lines:
            match = ELAPSED_LINE.match(line)
            if not match:
                raise ReportError(f"{log}: unparsed line: {line}")
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak_kb = max(peak_kb, int(memory))
    return seconds, peak_kb


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="flow work tree, build/pnr/<unit>")
    parser.add_argument("unit")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--target", default=None, help="make target shown in the row")
    args = parser.parse_args()

    reports = args.work / "reports" / args.platform / args.unit / args.variant
    logs = args.work / "logs" / args.platform / args.unit / args.variant
    results = args.work / "results" / args.platform / args.unit / args.variant

    try:
        if not (results / "6_final.odb").is_file():
            raise ReportError(f"the flow did not finish: no {results / '6_final.odb'}")
        corners_path = reports / "pnr_corners.rpt"
        slack, values = corner_figures(read(corners_path), corners_path)
        drc_path = reports / "5_route_drc.rpt"
        drc = drc_count(read(drc_path), drc_path)
        check_current(results / "6_final.odb", corners_path, logs)
        seconds, peak_kb = run_time(logs)
    except (ReportError, OSError) as error:
        print(f"pnr-report: {error}", file=sys.stderr)
        return 1

    target = args.target or f"`pnr UNIT={args.unit}`"
    macros = int(values["macros"])
    cells = f"{int(values['cells']):,}"
    if macros:
        cells += f" and {macros} macro{'s' if macros > 1 else ''}"
    row = [
        args.unit,
        f"{slack[('setup', 'WC')]:+.0f} / {slack[('setup', 'BC')]:+.0f} ps",
        f"{slack[('hold', 'WC')]:+.0f} / {slack[('hold', 'BC')]:+.0f} ps",
        f"{slack[('recovery', 'WC')]:+.0f} / {slack[('recovery', 'BC')]:+.0f} ps",
        f"{slack[('removal', 'WC')]:+.0f} / {slack[('removal', 'BC')]:+.0f} ps",
        str(drc),
        f"{int(values['unrouted_nets'])}",
        cells,
        f"{values['core_area']:,.0f} um^2",
        f"{values['utilization']:.1f}%",
        f"{seconds / 60:.0f} min",
        f"{peak_kb / 1048576:.1f} GB",
        target,
    ]
    print("| " + " | ".join(row) + " |")

    failures = []
    if drc:
        failures.append(f"{drc} router DRC violations")
    if values["unrouted_nets"]:
        failures.append(f"{int(values['unrouted_nets'])} unrouted nets")
    for (check, corner), value in sorted(slack.items()):
        if value < 0:
            failures.append(f"{check} slack {value:.0f} ps at {corner}")
    for failure in failures:
        print(f"pnr-report: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
