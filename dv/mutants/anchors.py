#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TABLE = HERE / "mutants.tsv"
HEADER = ["id", "unit", "kind", "file", "line", "occurrence", "old", "new", "test", "result"]


def read_table(path=TABLE):
    lines = path.read_text().splitlines()
    comments = [line for line in lines if line.startswith("#")]
    text = [line for line in lines if not line.startswith("#")]
    header = text[0].split("\t")
    rows = [dict(zip(header, line.split("\t"))) for line in text[1:]]
    return comments, header, rows


def write_table(comments, header, rows, path=TABLE):
    path.write_text("".join(c + "\n" for c in comments) + "\t".join(header) + "\n" +
                    "".join("\t".join(r[h] for h in header) + "\n" for r in rows))


def code_of(line):
    return line.split("//", 1)[0].strip()


def matches(text, old):
    """Numbers of the lines whose code reads old."""
    return [n for n, line in enumerate(text.splitlines(), start=1) if code_of(line) == old]


def occurrence_of(text, old, number):
    """Occurrence of old that stands at line number, or None."""
    found = matches(text, old)
    return found.index(number) + 1 if number in found else None


# A row stands on the k-th line of its file whose code, without comment and outer spaces, reads
# its old text. The occurrence column reads k/n, n being the number of such lines when the row was
# drawn or last re-anchored, and the line column the number it resolved to then. Both are kept for
# the check below.
def occurrence(row):
    wanted, copies = row["occurrence"].split("/")
    return int(wanted), int(copies)


def anchor_fields(text, old, number):
    """The line and occurrence columns of a row on line number."""
    return str(number), f"{occurrence_of(text, old, number)}/{len(matches(text, old))}"


def resolve(row, base):
    """Line number of the row's occurrence in the tree base (holding rtl/), and how it was found."""
    path = base / Path(row["file"]).relative_to("rtl")
    if not path.exists():
        return None, "file gone"
    found = matches(path.read_text(), row["old"])
    wanted, _ = occurrence(row)
    if wanted <= len(found):
        number = found[wanted - 1]
        return number, "in place" if str(number) == row["line"] else "moved"
    if found:
        return None, f"occurrence {wanted} wanted, the text stands on {len(found)} lines ({', '.join(map(str, found))})"
    return None, "line rewritten, text found nowhere in the file"


def check(rows, base, strict=False):
    """Prints one line per row that needs a look and returns the number of failed rows.

    A row fails when it resolves to no line, or when it moved and the file holds another number
    of lines with its text than it did, because a copy added or removed above the row would move
    it to another copy. With strict, any line other than the recorded one fails.
    """
    failed = 0
    for row in rows:
        number, how = resolve(row, base)
        if number is None:
            failed += 1
            print(f"FAIL  {row['id']}  {row['file']} `{row['old']}` resolves to no line: {how}")
            continue
        if how == "in place":
            continue
        path = base / Path(row["file"]).relative_to("rtl")
        copies = len(matches(path.read_text(), row["old"]))
        if strict or copies != occurrence(row)[1]:
            failed += 1
            print(f"FAIL  {row['id']}  {row['file']} occurrence {row['occurrence']} is line {number}, not its "
                  f"recorded line {row['line']}, and {copies} lines read its text; once the line is right, "
                  f"run.py --reanchor records it")
        else:
            print(f"MOVED {row['id']}  {row['file']} line {row['line']} is now line {number}")
    return failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--base", default=str(ROOT / "rtl"), help="rtl/ tree the rows resolve in")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--strict", action="store_true", help="every row must resolve to its recorded line")
    args = parser.parse_args()
    _, _, rows = read_table(Path(args.table))
    failed = check(rows, Path(args.base).resolve(), args.strict)
    print(f"anchors: {len(rows) - failed} of {len(rows)} rows resolve, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
