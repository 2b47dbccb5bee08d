#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from coverage_report import (BLOCKS, block_of, excluded_by, kind_of, load_exclusions,  # noqa: E402
                             parse, source_key)

# The longest runs start first, one for each of CI's eight cores, so that none of them is left to
# run alone at the end of the lane.
FIRST = 8


def read_test(folder, exclusions, excluded_cache):
    points, failures = parse(folder / "coverage.dat")
    if failures:
        sys.exit(f"coverage_select: {failures[0]}")
    counted = set()
    covered = set()
    for point in points:
        kind, block = kind_of(point), block_of(point)
        if kind is None or block is None:
            continue
        if kind == "cover":
            key = (block, kind, point.get("o", "?"))
        else:
            key = (block, kind) + source_key(point)
            if key not in excluded_cache:
                excluded_cache[key] = any(excluded_by(row, key) for row in exclusions)
            if excluded_cache[key]:
                continue
        counted.add(key)
        if point["count"] > 0:
            covered.add(key)
    return counted, covered


def read_seconds(folder):
    # Seconds are whole wall seconds, so a test that ran in under one still costs something.
    try:
        return max(float((folder / "seconds").read_text()), 0.5)
    except (OSError, ValueError):
        sys.exit(f"coverage_select: {folder} has no seconds file")


# GREEDY COVER
def choose(covered, seconds):
    target = set().union(*covered.values())
    chosen = []
    reached = set()
    while reached != target:
        best = max(sorted(covered), key=lambda name: len(covered[name] - reached) / seconds[name])
        chosen.append(best)
        reached |= covered[best]

    # Drop tests that the rest already cover, most expensive first.
    holders = {}
    for name in chosen:
        for key in covered[name]:
            holders[key] = holders.get(key, 0) + 1
    for name in sorted(chosen, key=lambda name: (-seconds[name], name)):
        if all(holders[key] > 1 for key in covered[name]):
            chosen.remove(name)
            for key in covered[name]:
                holders[key] -= 1
    return sorted(chosen), target


def assignment(name, words):
    lines = [f"{name} ?="]
    for word in words:
        if len(lines[-1]) + len(word) + 1 > 100:
            lines[-1] += " \\"
            lines.append(" ")
        lines[-1] += " " + word
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("results", type=Path, help="results/test folder of a coverage run")
    parser.add_argument("--exclusions", type=Path,
                        default=Path(__file__).resolve().parent / "coverage_exclusions.tsv")
    args = parser.parse_args()

    exclusions = load_exclusions(args.exclusions)
    runs = {}
    for text in (args.results / "list").read_text().splitlines():
        config, name = text.split()[:2]
        runs.setdefault(config, []).append(name)

    assignments = []
    durations = []
    ceilings = []
    for config in sorted(runs, key=lambda c: (c != "small", c)):
        covered = {}
        seconds = {}
        universe = None
        excluded_cache = {}
        for name in runs[config]:
            folder = args.results / config / name
            counted, covered[name] = read_test(folder, exclusions, excluded_cache)
            seconds[name] = read_seconds(folder)
            # Every test of a build writes every point, hit or not.
            if universe is None:
                universe = counted
            elif counted != universe:
                sys.exit(f"coverage_select: {config}/{name} has other points than the build's "
                         f"first test")

        chosen, target = choose(covered, seconds)
        reached = set().union(*(covered[name] for name in chosen))
        if reached != target:
            sys.exit(f"coverage_select: {config} selection misses {len(target - reached)} points")

        # SUMMARY
        total = sum(seconds.values())
        kept = sum(seconds[name] for name in chosen)
        print(f"# {config}: {len(chosen)} of {len(runs[config])} tests, {kept:.0f} of {total:.0f} "
              f"test seconds, {len(target)} of {len(universe)} points covered", file=sys.stderr)
        for block in BLOCKS:
            for kind in ("line", "branch", "cover"):
                hit = sum(1 for key in target if key[:2] == (block, kind))
                count = sum(1 for key in universe if key[:2] == (block, kind))
                print(f"#   {block} {kind} {hit} of {count}", file=sys.stderr)
                if kind != "cover":
                    ceilings.append(f"{config}:{block}:{kind}:{count - hit}")

        assignments.append(assignment(f"COVERAGE_{config.upper()}_TESTS", chosen))
        durations += [(-seconds[name], name) for name in chosen]

    first = []
    for _, name in sorted(durations):
        if name not in first and len(first) < FIRST:
            first.append(name)
    assignments.append(assignment("COVERAGE_LONG_TESTS", first))
    assignments.append(assignment("COVERAGE_MISSED", ceilings))
    print("\n".join(assignments))


if __name__ == "__main__":
    main()
