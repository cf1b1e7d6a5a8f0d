#!/usr/bin/env python3
"""Apply each mutant of the listed units to a copy of the tree and run its test."""
import concurrent.futures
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


def stop(run):
    try:
        os.killpg(run.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def expire(run, expired):
    expired.set()
    stop(run)


# the first failing test line kills the row, so the rest of its test is not run.
# a row that runs out of time has no result, whatever it printed
def run_test(copy, test):
    run = subprocess.Popen(["make", "--no-print-directory", f"JOBS={COPY_JOBS}", test], cwd=copy,
                           text=True, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                           start_new_session=True)
    expired = threading.Event()
    timer = threading.Timer(TIMEOUT, expire, [run, expired])
    timer.start()
    verdicts = []
    for line in run.stdout:
        match = result_re.match(line.strip())
        if match:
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
        return [], cpu
    return verdicts, cpu


def run_row(row):
    ident, test, waiver = row[0], row[8], row[9]
    start = time.monotonic()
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
        return row, "ERROR line no longer matches the table", (0, 0)

    verdicts, cpu = run_test(copy, test)
    shutil.rmtree(copy, ignore_errors=True)
    seconds = (time.monotonic() - start, cpu)
    if "FAIL" in verdicts:
        return row, "killed", seconds
    if verdicts:
        if proved_equivalent(row):
            return row, "survived, waived as equivalent", seconds
        return row, "waived survivor" if waiver else "SURVIVED", seconds
    return row, "ERROR no test result (build failure, crash or time-out)", seconds


# with MUTANT_EQY=read the verdicts of make mutants-eqy are read, not proved again. that run
# may go on beside this one, in which case MUTANT_EQY_DONE names a file that appears when it ends
READ_PROOFS = os.environ.get("MUTANT_EQY") == "read"
PROOFS_DONE = os.environ.get("MUTANT_EQY_DONE")


def prove_row(row):
    start = time.monotonic()
    if READ_PROOFS:
        reason = prove.verdict(row[0], EQY_WORK)
    else:
        reason = prove.prove(row, EQY_WORK, jobs=1)
    return row[0], reason, time.monotonic() - start


def wait_for_proofs():
    if PROOFS_DONE:
        while not os.path.exists(PROOFS_DONE):
            time.sleep(5)


# proofs and the rows of the longest builds start first
def cost(row):
    return SLOW_TESTS.index(row[8]) if row[8] in SLOW_TESTS else len(SLOW_TESTS)


# rows that start together find nothing of one another in ccache. the first row of each test
# (one the table does not waive, so that it is likely killed early) runs alone and fills it,
# and the other rows of that test then recompile only what their changed line touches
def lead(group):
    first = run_row(group[0])
    return first, [pool.submit(run_row, row) for row in group[1:]]


bad = 0
killed = 0
equivalent = 0
jobs = int(os.environ.get("MUTANT_JOBS") or len(os.sched_getaffinity(0)))

# rows run side by side, so each copy builds with at most two jobs
COPY_JOBS = min(2, jobs)
with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
    proving = [row for row in rows if proved_equivalent(row)]
    proofs = [] if READ_PROOFS else [pool.submit(prove_row, row) for row in proving]
    groups = {}
    for row in sorted(rows, key=cost):
        groups.setdefault(row[8], []).append(row)
    leaders = [pool.submit(lead, sorted(group, key=lambda row: bool(row[9])))
               for group in groups.values()]
    done = {}
    followers = []
    for future in leaders:
        (row, outcome, seconds), rest = future.result()
        done[row[0]] = (row, outcome, seconds)
        followers += rest
    for future in followers:
        row, outcome, seconds = future.result()
        done[row[0]] = (row, outcome, seconds)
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
        row, outcome, seconds = done[row[0]]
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
              f"({seconds[0]:.0f} s, {seconds[1]:.0f} s processor)", flush=True)
    bad += sum(1 for reason in proved.values() if reason)

print(f"mutants: {killed} killed of {len(rows)}, {equivalent} survivors proved equivalent")
if len(unproved) > WAIVED_MAX:
    print(f"ERROR {len(unproved)} rows waived without an equivalence proof "
          f"({' '.join(unproved)}), at most {WAIVED_MAX} allowed")
    bad += 1
sys.exit(1 if bad else 0)
