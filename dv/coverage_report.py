#!/usr/bin/env python3
"""Per-block line and branch coverage and named cover points from a merged coverage.dat.

Fails when a block is below the line or branch limit, when a cover point of the plan was never
hit, when an exclusion names a point that no longer exists, or when the data has no points.
"""
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

BLOCKS = ("hsr_enc", "hsr_dec")


def parse(path):
    points = []
    for number, text in enumerate(Path(path).read_text(errors="replace").splitlines(), start=1):
        if not text.startswith("C '"):
            continue
        match = re.match(r"C '(.*)' (\d+)$", text)
        if not match:
            sys.exit(f"coverage: unparsed line {number} of {path}")
        fields = {}
        for pair in match.group(1).split("\x01")[1:]:
            key, _, value = pair.partition("\x02")
            fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def block_of(point):
    hier = point.get("h", "")
    for block in BLOCKS:
        if re.match(rf"(TOP\.)?{block}(\.|$)", hier):
            return block
    return None


def kind_of(point):
    page = point.get("page", "")
    if page.startswith("v_user"):
        return "cover"
    if page.startswith("v_branch"):
        return "branch"
    if page.startswith("v_line"):
        return "line"
    return None


def source_key(point):
    return (point.get("f", ""), point.get("l", ""), point.get("n", ""), point.get("o", ""))


def load_exclusions(path):
    rows = []
    for number, text in enumerate(Path(path).read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 5 or fields[0] == "block":
            if fields[0] == "block":
                continue
            sys.exit(f"coverage: exclusion line {number} needs block, kind, file, line and reason")
        block, kind, file, line, reason = fields
        if not reason.strip():
            sys.exit(f"coverage: exclusion line {number} gives no reason")
        rows.append((block, kind, file, line, reason))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--limit", type=float, default=90.0)
    args = parser.parse_args()

    points = parse(args.data)
    if not points:
        sys.exit("coverage: no points in the data")
    exclusions = load_exclusions(args.exclusions)
    failures = []

    # LINES AND BRANCHES
    merged = defaultdict(int)
    for point in points:
        kind, block = kind_of(point), block_of(point)
        if kind in ("line", "branch") and block:
            key = (block, kind) + source_key(point)
            merged[key] = max(merged[key], point["count"])
    used = set()
    for block in BLOCKS:
        for kind in ("line", "branch"):
            keys = [k for k in merged if k[0] == block and k[1] == kind]
            if not keys:
                failures.append(f"{block} has no {kind} points")
                continue
            excluded = set()
            for index, (ex_block, ex_kind, ex_file, ex_line, _) in enumerate(exclusions):
                if ex_block == block and ex_kind == kind:
                    hits = {k for k in keys if Path(k[2]).name == ex_file and k[3] == ex_line}
                    if hits:
                        used.add(index)
                    excluded |= hits
            counted = [k for k in keys if k not in excluded]
            covered = sum(merged[k] > 0 for k in counted)
            percent = 100.0 * covered / len(counted)
            state = "PASS" if percent >= args.limit else "FAIL"
            print(f"{state}  {block} {kind} {percent:.1f}% ({covered} of {len(counted)} points, "
                  f"{len(excluded)} excluded)")
            if state == "FAIL":
                failures.append(f"{block} {kind} below {args.limit}%")
            for key in sorted(k for k in counted if merged[k] == 0):
                print(f"      missed {block} {kind} {Path(key[2]).name}:{key[3]} {key[5]}")
    for index, row in enumerate(exclusions):
        if index not in used:
            failures.append(f"exclusion {row[2]}:{row[3]} ({row[0]} {row[1]}) matches no point")

    # COVER POINTS
    covers = defaultdict(int)
    for point in points:
        if kind_of(point) == "cover":
            # Instances of one property are merged in the data, so the label names the point.
            name = (block_of(point) or "?") + " " + point.get("o", "?")
            covers[name] = max(covers[name], point["count"])
    if not covers:
        failures.append("no cover points in the data")
    for name in sorted(covers):
        if covers[name] > 0:
            print(f"HIT   cover {name} ({covers[name]})")
        else:
            print(f"UNHIT cover {name}")
            failures.append(f"cover {name} not hit")

    for failure in failures:
        print(f"FAIL  {failure}")
    print(f"coverage: {len(failures)} failures")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
