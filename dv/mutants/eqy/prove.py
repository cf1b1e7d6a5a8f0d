#!/usr/bin/env python3
"""Prove mutants of the table equivalent to the unchanged RTL with eqy, or with a Yosys
equivalence script where eqy's partitions take too long."""
import argparse
import os
import pathlib
import shutil
import signal
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
import rows as table  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[3]
HERE = pathlib.Path(__file__).parent
# bound on one proof in seconds; the slowest takes about a fifth of it on two cores
TIMEOUT = int(os.environ.get("EQY_TIMEOUT", "1800"))


def file_list(tree, unit):
    rtl = tree / "rtl"
    return "\n".join([str(rtl / "gal_pkg.sv"),
                      "-F " + str(rtl / "common" / "common.f"),
                      "-F " + str(rtl / unit / (unit + ".f"))]) + "\n"


def prove(row, work, jobs=2, timeout=TIMEOUT):
    """Run the row's proof; None when it passed, else the reason. The verdict is also left
    in the row's work folder for a mutant run that reads it instead of proving again."""
    reason = attempt(row, work, jobs, timeout)
    place = pathlib.Path(work) / row[0]
    place.mkdir(parents=True, exist_ok=True)
    (place / "verdict").write_text("PROVED\n" if reason is None else "NOT PROVED (%s)\n" % reason)
    return reason


def verdict(ident, work):
    """The reason a finished proof did not pass, None when it passed."""
    path = pathlib.Path(work) / ident / "verdict"
    if not path.exists():
        return "no verdict in %s" % path.parent
    text = path.read_text().strip()
    return None if text == "PROVED" else text


def attempt(row, work, jobs, timeout):
    ident, unit = row[:2]
    config = HERE / (ident + ".eqy")
    if not config.exists():
        config = HERE / (ident + ".ys")
    if not config.exists():
        return "no eqy config"

    place = pathlib.Path(work) / ident
    if place.exists():
        shutil.rmtree(place)
    gate = place / "gate"
    shutil.copytree(ROOT / "rtl", gate / "rtl")

    if not table.apply(row, gate):
        return "line no longer matches the table"

    (place / "gold.f").write_text(file_list(ROOT, unit))
    (place / "gate.f").write_text(file_list(gate, unit))
    shutil.copy2(config, place / config.name)
    for harness in HERE.glob(ident + "_*.sv"):
        shutil.copy2(harness, place / harness.name)

    # eqy runs yosys from its own working directory, where the .f lists are. a proof that
    # runs out of time is stopped with every solver it started, and counts as not proved
    env = dict(os.environ, TMPDIR=os.environ.get("TMPDIR", "/tmp"))
    script = config.suffix == ".ys"
    log = place / ("yosys.txt" if script else "eqy.txt")
    command = ["yosys", "-q", "-l", log.name, config.name] if script else \
        ["eqy", "-f", "-j", str(jobs), config.name]
    tool = command[0]
    try:
        with (place / "run.txt").open("w") if script else log.open("w") as sink:
            run = subprocess.Popen(command, cwd=place,
                                   env=env, stdout=sink, stderr=subprocess.STDOUT,
                                   start_new_session=True)
            try:
                run.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(run.pid, signal.SIGKILL)
                run.wait()
                return "time-out after %d s, see %s" % (timeout, log)
    except FileNotFoundError:
        return "%s not found" % tool
    output = log.read_text(errors="replace") if log.exists() else ""
    if run.returncode != 0:
        return "%s exit %d, see %s" % (tool, run.returncode, log)
    if script:
        if "Equivalence successfully proven!" not in output:
            return "no equivalence verdict, see %s" % log
    elif "Successfully proved designs equivalent" not in output or "DONE (PASS" not in output:
        return "no equivalence verdict, see %s" % log
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants-eqy"))
    parser.add_argument("--jobs", type=int,
                        default=int(os.environ.get("JOBS") or len(os.sched_getaffinity(0))))
    parser.add_argument("--timeout", type=int, default=TIMEOUT)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    rows = {fields[0]: fields for fields in table.load()}

    # without ids, every row waived as equivalent is proved and must have a config. a config
    # kept for a row with another waiver runs only when it is named
    configs = {p.stem for p in HERE.glob("*.eqy")} | {p.stem for p in HERE.glob("*.ys")}
    waived = sorted(i for i, r in rows.items() if r[9].startswith("equivalent"))
    ids = args.ids or [i for i in waived if i in configs]
    missing = [] if args.ids else [i for i in waived if i not in configs]
    if not ids:
        print("no eqy configs")
        return 1

    work = pathlib.Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    proved = 0
    failed = 0
    for ident in ids:
        if ident not in rows:
            reason = "no such row"
        else:
            reason = prove(rows[ident], work, args.jobs, args.timeout)
        if reason:
            failed += 1
            print("EQY %s NOT PROVED (%s)" % (ident, reason), flush=True)
        else:
            proved += 1
            print("EQY %s PROVED" % ident, flush=True)
    for ident in missing:
        failed += 1
        print("EQY %s NOT PROVED (waived as equivalent but has no eqy config)" % ident)
    print("eqy: %d proved of %d" % (proved, len(ids) + len(missing)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
