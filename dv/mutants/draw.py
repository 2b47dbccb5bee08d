#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(HERE))
from anchors import HEADER, TABLE, anchor_fields, read_table, resolve, write_table  # noqa: E402

# Fixed operator list, in the order they are tried on a drawn line.
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("ge-to-gt", r"(?<![<>=!])>=", ">"),
    ("gt-to-ge", r"(?<![-<>=])>(?![>=])", ">="),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("not-dropped", r"!(?!=)(?=[A-Za-z_(])", ""),
    ("plus-to-minus", r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("minus-to-plus", r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    ("inc-by-two", r"\+ 1'b1", "+ 2'd2"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|en|enable|busy|full|empty|start|last|first|done|stall|"
    r"req|ack|grant|release|error|refused|push|pop|count)\w*")
SKIP = re.compile(r"^\s*(//|`|import|localparam|parameter|typedef|module|endmodule|input|output|"
                  r"assert|assume|cover|property|\$)|\bassert\b")


def candidates(files):
    rows = []
    for path in files:
        in_checker = path.name.endswith("_chk.sv")
        if in_checker:
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if SKIP.search(text):
                continue
            code = text.split("//", 1)[0]
            applicable = [op for op in OPERATORS if re.search(op[1], code)]
            if not applicable:
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            rows.append((kind, path, number, code.rstrip(), applicable))
    return rows


def shuf(lines, count, seed):
    """Draw count lines with shuf, seeded by a repeated seed string."""
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            capture_output=True, check=True).stdout
    tmp = HERE / ".candidates.tmp"
    rnd = HERE / ".random.tmp"
    tmp.write_text("".join(f"{line}\n" for line in lines))
    rnd.write_bytes(source)
    try:
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={rnd}", str(tmp)],
                                capture_output=True, text=True, check=True)
    finally:
        tmp.unlink()
        rnd.unlink()
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--files", nargs="+", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--kind", choices=("control", "data"),
                        help="draw only this kind; without it half the rows are control")
    parser.add_argument("--skip", help="regular expression; lines that match it are not drawn")
    parser.add_argument("--retire", nargs="*", default=[],
                        help="stale rows of the unit that leave the table with this draw")
    parser.add_argument("--root", default=str(ROOT), help="tree to draw from, holding rtl/")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    files = [root / f for f in args.files]
    rows = candidates(files)
    if args.skip:
        rows = [r for r in rows if not re.search(args.skip, r[3])]
    if TABLE.exists():
        comments, _, existing = read_table()
    else:
        comments, existing = [], []
    every_id = [int(r["id"][1:]) for r in existing]
    every_id += [int(m) for m in re.findall(r"^# retired M(\d+)", "\n".join(comments), re.M)]
    next_id = 1 + max(every_id or [0])

    # A retired row must belong to the unit and have lost its line.
    retired = []
    for ident in args.retire:
        row = next((r for r in existing if r["id"] == ident), None)
        if row is None or row["unit"] != args.unit:
            sys.exit(f"draw: {ident} is not a row of unit {args.unit}")
        number, _ = resolve(row, root / "rtl")
        if number is not None:
            sys.exit(f"draw: {ident} still finds its line {row['file']}:{number}, so it stays")
        retired.append(row)
    existing = [r for r in existing if r["id"] not in args.retire]
    taken = set()
    for row in existing:
        number, _ = resolve(row, root / "rtl")
        taken.add((row["file"], str(number)))

    if args.kind:
        shares = ((args.kind, args.count),)
    else:
        shares = (("control", (args.count + 1) // 2), ("data", args.count // 2))
    added = []
    for kind, share in shares:
        pool = [f"{r[1].relative_to(root)}:{r[2]}" for r in rows
                if r[0] == kind and (str(r[1].relative_to(root)), str(r[2])) not in taken]
        if len(pool) < share:
            sys.exit(f"draw: only {len(pool)} {kind} lines in unit {args.unit}")
        for pick in shuf(pool, share, f"{args.seed}-{kind}"):
            rel, number = pick.rsplit(":", 1)
            row = next(r for r in rows if str(r[1].relative_to(root)) == rel and r[2] == int(number))
            name, pattern, replacement = row[4][int(number) % len(row[4])]
            old = row[3].strip()
            new = re.sub(pattern, replacement, old, count=1)
            line, occurrence = anchor_fields(row[1].read_text(), old, int(number))
            added.append(dict(zip(HEADER, [f"M{next_id:02d}", args.unit, kind, rel, line, occurrence, old, new,
                                           args.test, "not run"])))
            next_id += 1

    command = " ".join(sys.argv[1:])
    comments.append(f"# draw {command}")
    for row in retired:
        comments.append(f"# retired {row['id']} ({row['unit']} {row['kind']}, {row['file']}:{row['line']} "
                        f"`{row['old']}`): line gone, replaced by {', '.join(a['id'] for a in added)}")
    write_table(comments, HEADER, existing + added)
    sys.stdout.writelines("\t".join(a[h] for h in HEADER) + "\n" for a in added)


if __name__ == "__main__":
    main()
