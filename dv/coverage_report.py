#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

BLOCKS = ("hsr_enc", "hsr_dec")
HEADER = "# SystemC::Coverage-3"
KINDS = {"v_line": "line", "v_branch": "branch", "v_user": "cover"}


def parse(path):
    points = []
    failures = []
    if not Path(path).is_file():
        return points, [f"{path} is missing"]
    lines = Path(path).read_text(errors="replace").splitlines()
    if not lines or lines[0] != HEADER:
        failures.append(f"{path} does not begin with {HEADER!r}")
    for number, text in enumerate(lines[1:], start=2):
        match = re.fullmatch(r"C '(\x01.*)' (\d+)", text)
        if not match:
            failures.append(f"unparsed line {number} of {path}: {text[:80]!r}")
            continue
        fields = {}
        for pair in match.group(1).split("\x01")[1:]:
            key, separator, value = pair.partition("\x02")
            if not separator:
                failures.append(f"unparsed field {pair[:40]!r} on line {number} of {path}")
            fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points, failures


def block_of(point):
    # The bench names its models enc and dec, and each block's instances lie below its top.
    hier = point.get("h", "")
    for block in BLOCKS:
        if re.match(rf"(\w+\.)?{block}(\.|$)", hier):
            return block
    return None


def kind_of(point):
    return KINDS.get(point.get("page", "").split("/")[0])


def source_key(point):
    return (point.get("f", ""), point.get("l", ""), point.get("n", ""), point.get("o", ""))


def load_exclusions(path):
    rows = []
    for number, text in enumerate(Path(path).read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields[0] == "block":
            continue
        if len(fields) != 5:
            sys.exit(f"coverage: exclusion line {number} needs block, kind, file, line and reason")
        block, kind, file, line, reason = fields
        if block not in BLOCKS + ("*",) or kind not in ("line", "branch", "*"):
            sys.exit(f"coverage: exclusion line {number} names an unknown block or kind")
        if not reason.strip():
            sys.exit(f"coverage: exclusion line {number} gives no reason")
        rows.append((block, kind, file, line, reason))
    return rows


def excluded_by(row, key):
    block, kind, file, line, _ = row
    return (block in ("*", key[0]) and kind in ("*", key[1]) and Path(key[2]).name == file
            and line in ("*", key[3]))


def load_missed_limits(entries, build):
    # The coverage lists are fitted to the RTL of one full run, and a point that they lose after
    # an RTL change would only lower the figures a little. Hold the missed points of each block
    # and kind to that run's count instead.
    if not entries:
        return None
    limits = {}
    for entry in entries:
        fields = entry.split(":")
        if len(fields) != 4 or fields[1] not in BLOCKS or fields[2] not in ("line", "branch") \
                or not fields[3].isdigit():
            sys.exit(f"coverage: missed limit {entry!r} is not build:block:kind:count")
        if fields[0] == build:
            limits[(fields[1], fields[2])] = int(fields[3])
    return limits


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--build")
    parser.add_argument("--missed-limit", nargs="*", default=[], metavar="BUILD:BLOCK:KIND:COUNT")
    args = parser.parse_args()

    points, failures = parse(args.data)
    if not points:
        failures.append("no points in the data")
    exclusions = load_exclusions(args.exclusions)
    missed_limits = load_missed_limits(args.missed_limit, args.build)

    # POINT CHECKS
    strays = defaultdict(int)
    for point in points:
        if kind_of(point) is None:
            strays[f"point of unknown kind {point.get('page', '?')}"] += 1
        elif block_of(point) is None:
            strays[f"point outside both blocks at {point.get('h', '?')}"] += 1
    for text, count in sorted(strays.items()):
        failures.append(f"{count} {text}")

    # LINES AND BRANCHES
    # Instances of a module are merged, so a point counts once it is hit in any of them.
    merged = defaultdict(int)
    for point in points:
        kind, block = kind_of(point), block_of(point)
        if kind in ("line", "branch") and block:
            key = (block, kind) + source_key(point)
            merged[key] += point["count"]
    used = set()
    for block in BLOCKS:
        for kind in ("line", "branch"):
            keys = [k for k in merged if k[0] == block and k[1] == kind]
            if not keys:
                failures.append(f"{block} has no {kind} points")
                continue
            excluded = set()
            for index, row in enumerate(exclusions):
                hits = {k for k in keys if excluded_by(row, k)}
                if hits:
                    used.add(index)
                excluded |= hits
            counted = [k for k in keys if k not in excluded]
            covered = sum(merged[k] > 0 for k in counted)
            percent = 100.0 * covered / len(counted) if counted else 0.0
            state = "PASS" if percent >= args.limit else "FAIL"
            print(f"{state}  {block} {kind} {percent:.1f}% ({covered} of {len(counted)} points, "
                  f"{len(excluded)} excluded)")
            if state == "FAIL":
                failures.append(f"{block} {kind} below {args.limit}%")
            for key in sorted(k for k in counted if merged[k] == 0):
                print(f"      missed {block} {kind} {Path(key[2]).name}:{key[3]} {key[5]}")
            if missed_limits is not None:
                missed = len(counted) - covered
                most = missed_limits.get((block, kind))
                if most is None:
                    failures.append(f"no missed limit for {block} {kind} of build {args.build}")
                elif missed > most:
                    print(f"FAIL  {block} {kind} {missed} points missed, at most {most}")
                    failures.append(f"{block} {kind} misses more points than its limit")
                else:
                    print(f"PASS  {block} {kind} {missed} points missed, at most {most}")
    for index, row in enumerate(exclusions):
        if index not in used:
            failures.append(f"exclusion {row[2]}:{row[3]} ({row[0]} {row[1]}) matches no point")

    # COVER POINTS
    covers = defaultdict(int)
    for point in points:
        block = block_of(point)
        if kind_of(point) == "cover" and block:
            covers[f"{block} {point.get('o', '?')}"] += point["count"]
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
