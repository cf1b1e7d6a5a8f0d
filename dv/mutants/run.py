#!/usr/bin/env python3
"""Apply each mutant of the listed units to a copy of the tree and run its test."""
import concurrent.futures
import contextlib
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

import rows as table

sys.path.insert(0, str(pathlib.Path(__file__).with_name("eqy")))
import prove  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).parent
WORK = pathlib.Path(os.environ.get("MUTANT_WORK", ROOT / "build" / "mutants")).resolve()
EQY_WORK = WORK.parent / "mutants-eqy"
TIMEOUT = 1200

# every copy compiles through the object cache of the tree, also when this runs outside make
os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
SLOW_TESTS = ["test-engine", "test-dma", "test-enc", "test-host", "test-srch", "test-crc"]
WAIVED_MAX = 2

# arguments are unit names or row ids; without any, the units of units.txt
picks = set(sys.argv[1:])
units = {p for p in picks if not re.fullmatch(r"M\d+", p)}
idents = picks - units
if not picks:
    for line in (HERE / "units.txt").read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            units.add(line)

rows = table.load()


# a row waived as equivalent needs its eqy config or Yosys equivalence script beside the table,
# and its proof runs with the rows. other waivers are counted against the limit.
def proved_equivalent(row):
    return row[9].startswith("equivalent") and any(
        (HERE / "eqy" / (row[0] + suffix)).exists() for suffix in (".eqy", ".ys"))


unproved = [r[0] for r in rows if r[9] and not proved_equivalent(r)]
rows = [r for r in rows if r[1] in units or r[0] in idents]
if not rows:
    print("no mutant rows for the listed units")
    sys.exit(1)

result_re = re.compile(r"^TEST\s+\S+\s+(PASS|FAIL)\b")
# the unit targets run their testbench under timeout, which exits with 124
timeout_re = re.compile(r"\(exit 124\b")

# the test stage leaves one coverage file per run. these patterns name the runs of each test
# target and the make variables that repeat one of them alone
RUNS = {
    "test-dma": (r"dma\.(\w+)\.(\d+)", lambda test, seed: {"DMA_TESTS": test, "DMA_SEEDS": seed}),
    "test-sort": (r"sort\.(\w+)\.(\d+)",
                  lambda test, seed: {"SORT_TESTS": test, "SORT_SEEDS": seed}),
    "test-crc": (r"crc\.(\w+)\.(\d+)", lambda test, seed: {"CRC_TESTS": test, "CRC_SEEDS": seed}),
    "test-engine": (r"engine\.(\w+)\.(\d+)",
                    lambda test, seed: {"ENGINE_TESTS": test, "ENGINE_SEEDS": seed}),
    "test-enc": (r"enc(_cons)?\.(\d+)",
                 lambda cons, seed: {"ENC_SEEDS": "" if cons else seed,
                                     "ENC_CONS_SEEDS": seed if cons else ""}),
    "test-srch": (r"srch\.(\d+)", lambda seed: {"SRCH_SEEDS": seed}),
    "test-rrec": (r"rrec\.(\d+)", lambda seed: {"RREC_SEEDS": seed}),
    "test-cons": (r"cons\.(\d+)", lambda seed: {"CONS_SEEDS": seed}),
    "test-host": (r"host\.(\d+)", lambda seed: {"HOST_SEED": seed}),
}
COV_DATA = pathlib.Path(os.environ.get("MUTANT_COV_DATA", ROOT / "build" / "cov" / "data"))
point_re = re.compile(r"^C '(.*)' (\d+)$")


def span(text):
    lines = set()
    for part in text.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


# the runs whose coverage shows the row's line executed, most executions first. None when the
# line has no coverage point, no run executed it or the test stage left no data, and then the
# whole test runs. a line that no run executes can still count, for example in a function that
# Verilator evaluates for a constant table
def covering_runs(row):
    if row[8] not in RUNS:
        return None
    pattern, variables = RUNS[row[8]]
    lines = (ROOT / row[2]).read_text().splitlines()
    index = table.locate(row, lines)
    if index is None:
        return None
    number = index + 1
    found = False
    runs = []
    for data in sorted(COV_DATA.glob("*.dat")):
        match = re.fullmatch(pattern, data.stem)
        if not match:
            continue
        count = 0
        for text in data.read_text(errors="replace").splitlines():
            if row[2] not in text:
                continue
            point = point_re.match(text)
            if not point:
                continue
            fields = dict(item.split("\x02", 1) for item in point.group(1).split("\x01") if item)
            if fields.get("t") not in ("line", "branch") or \
                    not fields.get("f", "").endswith(row[2]):
                continue
            if number in span(fields.get("S", fields["l"])):
                found = True
                count += int(point.group(2))
        if count:
            runs.append((count, data.stem, variables(*match.groups())))
    if not found or not runs:
        return None
    return [(stem, settings) for _, stem, settings in sorted(runs, key=lambda r: (-r[0], r[1]))]


def stop(run):
    try:
        os.killpg(run.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def expire(run, expired):
    expired.set()
    stop(run)


# the first failing test line kills the row, so the rest of its test is not run. a run that
# runs out of time, by the row's bound here or the target's own, has no result
def run_test(copy, test, settings, deadline):
    command = ["make", "--no-print-directory", f"JOBS={COPY_JOBS}", test]
    command += [f"{name}={value}" for name, value in settings.items()]
    run = subprocess.Popen(command, cwd=copy, text=True, stdout=subprocess.PIPE,
                           stderr=subprocess.STDOUT, start_new_session=True)
    expired = threading.Event()
    timer = threading.Timer(max(deadline - time.monotonic(), 1), expire, [run, expired])
    timer.start()
    verdicts = []
    for line in run.stdout:
        match = result_re.match(line.strip())
        if match:
            if match.group(1) == "FAIL" and timeout_re.search(line):
                verdicts.append("TIMEOUT")
                stop(run)
                break
            verdicts.append(match.group(1))
            if match.group(1) == "FAIL":
                stop(run)
                break
    timer.cancel()
    run.stdout.close()
    _, _, usage = os.wait4(run.pid, 0)
    stop(run)
    cpu = usage.ru_utime + usage.ru_stime
    if expired.is_set() and "FAIL" not in verdicts:
        verdicts.append("TIMEOUT")
    return verdicts, cpu


def test_row(row):
    ident, test, waiver = row[0], row[8], row[9]
    start = time.monotonic()
    runs = covering_runs(row)
    copy = WORK / ident
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in ("rtl", "dv", "syn", "Makefile"):
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("build"))
        else:
            shutil.copy2(source, copy / item)

    if not table.apply(row, copy):
        shutil.rmtree(copy, ignore_errors=True)
        return row, "ERROR line no longer matches the table", (0, 0), ""

    # the runs that execute the line, one after another, until one fails
    deadline = start + TIMEOUT
    verdicts = []
    cpu = 0
    ran = []
    for stem, settings in runs if runs is not None else [(test, {})]:
        result, seconds = run_test(copy, test, settings, deadline)
        verdicts += result
        cpu += seconds
        ran.append(stem)
        if "FAIL" in result or "TIMEOUT" in result or not result:
            break
    shutil.rmtree(copy, ignore_errors=True)
    seconds = (time.monotonic() - start, cpu)
    scope = f"{len(ran)} of {len(runs)} runs" if runs is not None else "whole test"
    if "FAIL" in verdicts:
        return row, "killed", seconds, f"{scope}, failed in {ran[-1]}"
    if "TIMEOUT" in verdicts:
        return row, "ERROR time-out, no verdict", seconds, f"{scope}, in {ran[-1]}"
    if verdicts and len(ran) == len(runs if runs is not None else [test]):
        if proved_equivalent(row):
            return row, "survived, waived as equivalent", seconds, scope
        return row, "waived survivor" if waiver else "SURVIVED", seconds, scope
    return row, "ERROR no test result (build failure, crash or time-out)", seconds, scope


# with MUTANT_EQY=read the verdicts of make mutants-eqy are read, not proved again. that run
# may go on beside this one, in which case MUTANT_EQY_DONE names a file that appears when it ends
READ_PROOFS = os.environ.get("MUTANT_EQY") == "read"
PROOFS_DONE = os.environ.get("MUTANT_EQY_DONE")


def prove_row(row):
    start = time.monotonic()
    if READ_PROOFS:
        reason = prove.verdict(row[0], EQY_WORK)
    else:
        with slot():
            reason = prove.prove(row, EQY_WORK, jobs=1)
    return row[0], reason, time.monotonic() - start


# with MUTANT_AFTER_TEST the rows of a test target start once make test has run that target, whose
# coverage data picks their runs. the named file appears when the whole test stage has ended
AFTER_TEST = os.environ.get("MUTANT_AFTER_TEST")


def tested(target):
    return not AFTER_TEST or os.path.exists(AFTER_TEST) or \
        (ROOT / "build" / "test" / (target + ".seconds")).exists()


def wait_for_proofs():
    if PROOFS_DONE:
        while not os.path.exists(PROOFS_DONE):
            time.sleep(5)


# proofs and the rows of the longest builds start first
def cost(row):
    return SLOW_TESTS.index(row[8]) if row[8] in SLOW_TESTS else len(SLOW_TESTS)


# a copy is built with coverage, as make test builds the tree, so it takes the objects of that
# build from ccache. without them, rows that start together find nothing of one another, so the
# first row of each test (one the table does not waive, so that it is likely killed early) runs
# alone and fills the cache, and the other rows of that test recompile only what their line touches
def lead(group):
    first = run_row(group[0])
    return first, [pool.submit(run_row, row) for row in group[1:]]


bad = 0
killed = 0
equivalent = 0
jobs = int(os.environ.get("MUTANT_JOBS") or len(os.sched_getaffinity(0)))

# MUTANT_JOBS rows run side by side while the test stage runs, and MUTANT_JOBS_AFTER_TEST once it
# has ended, so that the last rows do not leave the cores of the finished test stage idle
jobs_after_test = max(jobs, int(os.environ.get("MUTANT_JOBS_AFTER_TEST") or jobs))
slots = threading.Condition()
busy = 0


def width():
    return jobs_after_test if not AFTER_TEST or os.path.exists(AFTER_TEST) else jobs


@contextlib.contextmanager
def slot():
    global busy
    with slots:
        while busy >= width():
            slots.wait(5)
        busy += 1
    try:
        yield
    finally:
        with slots:
            busy -= 1
            slots.notify_all()


def run_row(row):
    with slot():
        return test_row(row)


# rows run side by side, so each copy builds with at most two jobs
COPY_JOBS = min(2, jobs)
with concurrent.futures.ThreadPoolExecutor(max_workers=jobs_after_test) as pool:
    proving = [row for row in rows if proved_equivalent(row)]
    proofs = [] if READ_PROOFS else [pool.submit(prove_row, row) for row in proving]
    groups = {}
    for row in sorted(rows, key=cost):
        groups.setdefault(row[8], []).append(row)
    leaders = []
    while groups:
        for target in [t for t in groups if tested(t)]:
            group = groups.pop(target)
            leaders.append(pool.submit(lead, sorted(group, key=lambda row: bool(row[9]))))
        if groups:
            time.sleep(5)
    done = {}
    followers = []
    for future in leaders:
        (row, outcome, seconds, scope), rest = future.result()
        done[row[0]] = (row, outcome, seconds, scope)
        followers += rest
    for future in followers:
        row, outcome, seconds, scope = future.result()
        done[row[0]] = (row, outcome, seconds, scope)
    if READ_PROOFS:
        wait_for_proofs()
        proofs = [pool.submit(prove_row, row) for row in proving]
    proved = {}
    for future in proofs:
        ident, reason, seconds = future.result()
        proved[ident] = reason
        print(f"EQY {ident} " + (f"NOT PROVED ({reason})" if reason else "PROVED")
              + f" ({seconds:.0f} s)", flush=True)
    for row in rows:
        row, outcome, seconds, scope = done[row[0]]
        ident, unit, path, number, kind, operator = row[:6]
        if outcome == "survived, waived as equivalent":
            if proved[ident]:
                outcome = "ERROR survived, and its equivalence proof did not pass"
            else:
                outcome = "survived, proved equivalent"
        if outcome == "killed":
            killed += 1
        elif outcome == "survived, proved equivalent":
            equivalent += 1
        elif outcome != "waived survivor":
            bad += 1
        print(f"{ident} {unit} {kind} {path}:{number} {operator} -> {outcome} "
              f"({scope}, {seconds[0]:.0f} s, {seconds[1]:.0f} s processor)", flush=True)
    bad += sum(1 for reason in proved.values() if reason)

print(f"mutants: {killed} killed of {len(rows)}, {equivalent} survivors proved equivalent")
if len(unproved) > WAIVED_MAX:
    print(f"ERROR {len(unproved)} rows waived without an equivalence proof "
          f"({' '.join(unproved)}), at most {WAIVED_MAX} allowed")
    bad += 1
sys.exit(1 if bad else 0)
