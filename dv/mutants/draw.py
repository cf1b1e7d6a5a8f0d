#!/usr/bin/env python3
"""Draw mutant lines once with shuf and append them to mutants.tsv.

Rows are only ever added. A row leaves the table only when it does not
build or its line is gone. With --since, only lines added or changed since
that commit are drawn.
"""
import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]

# fixed operator list, tried in this order on the drawn line
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<\-])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>\-])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?!\^)", ""),
]

CONTROL = re.compile(r"valid|ready|state|last|count|ptr|pointer|busy|abort|done|err|full|empty|head|tail|enable|_en\b|start|stop|grant|req\b")
SKIP = re.compile(r"^\s*(//|module|endmodule|import|input|output|logic|localparam|parameter|typedef|function|endfunction|end\b|else\s*$|begin|case|endcase|default|assert|for\b|`)")


def inside_select(code, position):
    # arithmetic in a width or part-select only resizes a value
    return code[:position].count("[") > code[:position].count("]") or "'(" in code[max(0, position - 12):position]


def mutate(text):
    code = text.split("//", 1)[0]
    for name, pattern, replacement in OPERATORS:
        match = next((m for m in re.finditer(pattern, code) if not inside_select(code, m.start())), None)
        if match:
            return name, text[: match.start()] + replacement + text[match.end():]
    return None


HUNK = re.compile(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@")


def changed_lines(unit, commit):
    diff = subprocess.run(
        ["git", "diff", "--no-color", "--no-ext-diff", "-U0", commit, "--", f"rtl/{unit}"],
        cwd=ROOT, capture_output=True, text=True, check=True
    ).stdout
    changed = set()
    path = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
            continue
        match = HUNK.match(line)
        if match and path:
            first, length = int(match.group(1)), int(match.group(2) or 1)
            changed.update((path, number) for number in range(first, first + length))
    return changed


def candidates(unit, only=None):
    rows = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        relative = str(path.relative_to(ROOT))
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if only is not None and (relative, number) not in only:
                continue
            stripped = text.strip()
            if not stripped or SKIP.match(stripped) or "<=" not in stripped and "=" not in stripped and "if" not in stripped:
                continue
            if mutate(text) is None:
                continue
            kind = "control" if CONTROL.search(stripped) else "data"
            rows.append((relative, number, kind, text))
    return rows


def shuf(items, count, seed):
    if not items or count <= 0:
        return []
    lines = "\n".join(str(i) for i in range(len(items))) + "\n"
    source = pathlib.Path("/tmp/gal_mutant_seed_" + str(seed))
    source.write_bytes((str(seed) * 4096).encode())
    picked = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input=lines, capture_output=True, text=True, check=True
    ).stdout.split()
    return [items[int(i)] for i in picked]


# the engine testbench is the test of every unit it holds
UNIT_TESTS = {"tree": "test-engine", "node": "test-engine"}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--control", type=int, default=0)
    parser.add_argument("--data", type=int, default=0)
    parser.add_argument("--count", type=int, default=0, help="rows of either kind")
    parser.add_argument("--since", help="draw only lines changed since this commit")
    parser.add_argument("--test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    args = parser.parse_args()
    if args.control + args.data + args.count <= 0:
        parser.error("nothing to draw: give --count, --control or --data")
    test = args.test or UNIT_TESTS.get(args.unit, "test-" + args.unit)
    table_path = args.table

    existing = []
    if table_path.exists():
        existing = [l.split("\t") for l in table_path.read_text().splitlines()[1:] if l.strip()]
    taken = {(r[2], r[3]) for r in existing}
    next_id = 1 + max((int(r[0][1:]) for r in existing), default=0)

    only = changed_lines(args.unit, args.since) if args.since else None
    pool = [c for c in candidates(args.unit, only) if (c[0], str(c[1])) not in taken]
    picked = shuf([c for c in pool if c[2] == "control"], args.control, args.seed)
    picked += shuf([c for c in pool if c[2] == "data"], args.data, args.seed + 1)
    chosen = {(c[0], c[1]) for c in picked}
    rest = [c for c in pool if (c[0], c[1]) not in chosen]
    picked += shuf(rest, args.count, args.seed + 2)
    wanted = args.control + args.data + args.count
    if len(picked) < wanted:
        print(f"only {len(picked)} of {wanted} rows could be drawn from {len(pool)} candidate lines",
              file=sys.stderr)

    rows = []
    for path, number, kind, text in picked:
        operator, new = mutate(text)
        rows.append([f"M{next_id:02d}", args.unit, path, str(number), kind, operator,
                     text.strip(), new.strip(), test, ""])
        next_id += 1

    with table_path.open("a") as table:
        if not existing and table_path.stat().st_size == 0:
            table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(row) + "\n")
            print("\t".join(row))


if __name__ == "__main__":
    main()
