#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(HERE))
from anchors import anchor_fields, read_table, resolve, write_table  # noqa: E402

# Verilator's own compile failure, and a C++ error in the generated model
BUILD_ERROR = re.compile(r"^%Error: Exiting due to|^\S+\.(cpp|h):\d+:\d+: error:|MUTANT-BUILD-ERROR", re.M)


def apply(row, copy, number):
    target = copy / Path(row["file"]).relative_to("rtl")
    lines = target.read_text().splitlines(keepends=True)
    code, sep, comment = lines[number - 1].partition("//")
    lines[number - 1] = code.replace(row["old"], row["new"], 1) + sep + comment
    target.write_text("".join(lines))


def run_test(command, copy, workdir, timeout, env):
    """Run a row's test on a tree; returns (outcome, detail)."""
    command = command.replace("{rtl}", str(copy)).replace("{build}", str(workdir))
    log = workdir / "log.txt"
    try:
        result = subprocess.run(command, shell=True, cwd=ROOT, capture_output=True, text=True,
                                timeout=timeout, env=env)
    except subprocess.TimeoutExpired as expired:
        # A wall-clock time-out is never a kill; only the benches' cycle watchdogs are.
        out = (expired.stdout or b"").decode(errors="replace") + (expired.stderr or b"").decode(errors="replace")
        log.write_text(out)
        return "time-out", f"no result after {timeout} s"
    text = result.stdout + result.stderr
    log.write_text(text)
    if BUILD_ERROR.search(text):
        return "no build", BUILD_ERROR.search(text).group(0)
    if result.returncode == 0:
        return "pass", ""
    return "fail", first_failure(text, result.returncode)


def first_failure(text, code):
    for pattern in (r"^killed by .*", r"^RESULT FAIL.*", r"^%Error.*", r"^FAIL.*", r"^ERROR.*",
                    r"^.*[Mm]ismatch.*", r"^.*timeout.*"):
        match = re.search(pattern, text, re.M)
        if match:
            return match.group(0).strip()[:200]
    return f"exit status {code}"


def fresh_copy(base, workdir):
    copy = workdir / "rtl"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(base, copy)
    return copy


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", help="only rows of these units")
    parser.add_argument("--ids", nargs="*", help="only these rows")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one test, seconds")
    parser.add_argument("--base", default=str(ROOT / "rtl"), help="rtl/ tree the mutants apply to")
    parser.add_argument("--jobs", type=int, default=1, help="mutants at a time, two compile jobs each")
    parser.add_argument("--record", action="store_true", help="write the outcomes into the table")
    parser.add_argument("--reanchor", action="store_true", help="record the line numbers of moved rows")
    args = parser.parse_args()

    comments, header, rows = read_table()
    base = Path(args.base).resolve()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    chosen = [r for r in rows if (not args.units or r["unit"] in args.units)
              and (not args.ids or r["id"] in args.ids)]
    if not chosen:
        sys.exit("mutants: no row selected")

    # ANCHORS
    # Every selected row is checked, waived and proved rows too, so that a merge that rewrites
    # a drawn line fails here instead of leaving a row that tests nothing.
    stale = 0
    lines = {}
    for row in chosen:
        number, how = resolve(row, base)
        if number is None:
            stale += 1
            print(f"STALE      {row['id']}  {row['file']} occurrence {row['occurrence']} of `{row['old']}` is gone "
                  f"({how}); the row must be redrawn with draw.py --retire {row['id']}", flush=True)
        lines[row["id"]] = number
        if number is not None and args.reanchor:
            text = (base / Path(row["file"]).relative_to("rtl")).read_text()
            row["line"], row["occurrence"] = anchor_fields(text, row["old"], number)

    running = [r for r in chosen if lines[r["id"]] is not None
               and not r["result"].startswith(("waived", "equivalent"))]
    for row in chosen:
        if row["result"].startswith(("waived", "equivalent")):
            print(f"{row['result'].split(':')[0].upper():<11}{row['id']}  not run here: "
                  f"{row['result'].split(':', 1)[-1].strip()[:120]}", flush=True)

    # SHARED OBJECTS
    # The top bench's C++ objects do not depend on the RTL, so they are built once and copied.
    env = dict(os.environ)
    if any("toplevel.sh" in r["test"] for r in running):
        common = build / "common"
        objects = ["hsr_model.o", "hsr_model_errors.o", "images.o", "cases.o", "stream_errors.o", "rate_cases.o",
                   "crc_cases.o", "hole_cases.o"]
        result = subprocess.run(["make", "-C", str(ROOT / "dv"), f"BUILD={common}", "-j2"] +
                                [str(common / "common" / o) for o in objects], capture_output=True, text=True)
        if result.returncode != 0:
            print(result.stdout + result.stderr)
            sys.exit("mutants: the bench's shared objects do not build")
        env["HSR_MUTANT_COMMON"] = str(common / "common")

    # BASELINE
    # Each test must pass on the unmutated tree first, or its kills would mean nothing.
    def baseline(command, index):
        workdir = build / "baseline" / str(index)
        workdir.mkdir(parents=True, exist_ok=True)
        return run_test(command, fresh_copy(base, workdir), workdir, args.timeout, env)

    # MUTANTS
    def mutate(row):
        workdir = build / row["id"]
        if workdir.exists():
            shutil.rmtree(workdir)
        workdir.mkdir(parents=True)
        copy = fresh_copy(base, workdir)
        apply(row, copy, lines[row["id"]])
        return run_test(row["test"], copy, workdir, args.timeout, env)

    # The baselines share the pool with the mutants; a mutant's outcome counts only once its
    # test has passed on the unmutated tree.
    commands = sorted({r["test"] for r in running})
    broken = set()
    outcomes = {}
    start = time.time()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(baseline, c, i): ("baseline", c) for i, c in enumerate(commands)}
        # top-level rows first, as they build the largest models and run the longest tests
        ordered = sorted(running, key=lambda r: "toplevel.sh" not in r["test"])
        futures.update({pool.submit(mutate, r): ("mutant", r) for r in ordered})
        for future in as_completed(futures):
            what, item = futures[future]
            outcome, detail = future.result()
            if what == "baseline":
                if outcome != "pass":
                    broken.add(item)
                print(f"BASELINE   {'pass' if outcome == 'pass' else 'FAIL'} {item}"
                      f"{'' if outcome == 'pass' else ': ' + outcome + ' ' + detail}", flush=True)
                continue
            outcomes[item["id"]] = (outcome, detail)
            word = {"fail": "killed", "pass": "survived"}.get(outcome, outcome)
            print(f"{word.upper():<11}{item['id']}  {item['unit']:<10} {item['file']}:{lines[item['id']]}  {detail}",
                  flush=True)
    for row in running:
        if row["test"] in broken:
            outcomes.pop(row["id"], None)
            print(f"UNTESTED   {row['id']}: its test fails on the unmutated tree", flush=True)

    killed = sum(o == "fail" for o, _ in outcomes.values())
    failed = len(running) - killed + stale
    print(f"mutants: {killed} killed, {len(outcomes) - killed} not killed, {stale} stale, "
          f"{len(chosen) - len(running) - stale} waived or proved elsewhere, {time.time() - start:.0f} s")

    if args.record or args.reanchor:
        for row in running:
            if row["id"] not in outcomes:
                continue
            outcome, detail = outcomes[row["id"]]
            detail = " ".join(detail.split())
            # the mutant's own copy of rtl/ is named as rtl/, so that no build folder enters the table
            detail = re.sub(r"\S*/" + re.escape(row["id"]) + r"/rtl/", "rtl/", detail)
            if args.record:
                row["result"] = {"fail": f"killed ({detail})", "pass": "survived"}.get(outcome,
                                                                                     f"{outcome} ({detail})")
        write_table(comments, header, rows)
    print(f"{killed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
