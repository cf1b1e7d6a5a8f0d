"""The mutant table and how one row is applied to a copy of the tree."""
import pathlib

TABLE = pathlib.Path(__file__).with_name("mutants.tsv")


def load():
    lines = TABLE.read_text().splitlines()[1:]
    return [line.split("\t") for line in lines if line.strip()]


def locate(row, lines):
    """Index of the row's line in lines, None when it is gone."""
    number, old = row[3], row[6]
    index = int(number) - 1
    if index < len(lines) and lines[index].strip() == old:
        return index
    # edits above the line move it; a single exact match elsewhere is the same line
    matches = [i for i, line in enumerate(lines) if line.strip() == old]
    return matches[0] if len(matches) == 1 else None


def apply(row, tree):
    """Apply the row to its file under tree; False when its line is gone."""
    path, old, new = row[2], row[6], row[7]
    target = pathlib.Path(tree) / path
    lines = target.read_text().splitlines(keepends=True)
    index = locate(row, lines)
    if index is None:
        return False
    lines[index] = lines[index].replace(old, new, 1)
    target.write_text("".join(lines))
    return True
