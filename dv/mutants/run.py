#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(HERE))
from anchors import anchor_fields, read_table, resolve, write_table  # noqa: E402

TOPLEVEL = "dv/mutants/toplevel.sh"

# Verilator's own compile failure, and a C++ error in the generated model
BUILD_ERROR = re.compile(r"^%Error: Exiting due to|^\S+\.(cpp|h):\d+:\d+: error:|MUTANT-BUILD-ERROR", re.M)


def apply(row, copy, number):
    target = copy / Path(row["file"]).relative_to("rtl")
    lines = target.read_text().splitlines(keepends=True)
    code, sep, comment = lines[number - 1].partition("//")
    lines[number - 1] = code.replace(row["old"], row["new"], 1) + sep + comment
    target.write_text("".join(lines))


def top_level(command):
    """The blocks in RTL and the tests of a top-level command, or None for a unit bench."""
    words = command.split()
    if TOPLEVEL not in words:
        return None
    at = words.index(TOPLEVEL)
    return words[at + 3], words[at + 4:]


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
    if any(top_level(r["test"]) for r in running):
        common = build / "common"
        result = subprocess.run(["make", "-C", str(ROOT / "dv"), f"BUILD={common}", "-j2", "common"],
                                capture_output=True, text=True)
        if result.returncode != 0:
            print(result.stdout + result.stderr)
            sys.exit("mutants: the bench's shared objects do not build")
        env["HSR_MUTANT_COMMON"] = str(common / "common")

    # BASELINES
    # Each test must pass on the unmutated tree first, or its kills would mean nothing. The
    # top-level commands differ only in their tests, so each pairing of blocks (enc, dec or both)
    # builds its bench once and runs the union of its commands' tests, and a command passes when
    # all of its own tests do. A unit bench's command runs as it stands.
    commands = sorted({r["test"] for r in running})
    pairings = {}
    for command in commands:
        if top_level(command):
            blocks, tests = top_level(command)
            union = pairings.setdefault(blocks, [])
            union += [test for test in tests if test not in union]
    units = [c for c in commands if not top_level(c)]
    broken = {}

    def baseline_dir(key):
        return build / "baseline" / (key if key in pairings else str(units.index(key)))

    def pairing_command(blocks, tests):
        return " ".join(["bash", TOPLEVEL, "--all", "{rtl}", "{build}", blocks] + tests)

    def build_bench(blocks):
        workdir = baseline_dir(blocks)
        workdir.mkdir(parents=True, exist_ok=True)
        (workdir / "build.log").unlink(missing_ok=True)
        return run_test(pairing_command(blocks, []), fresh_copy(base, workdir), workdir, args.timeout, env)

    def baseline(key):
        workdir = baseline_dir(key)
        if key in pairings:
            return run_test(pairing_command(key, pairings[key]), workdir / "rtl", workdir, args.timeout, env)
        workdir.mkdir(parents=True, exist_ok=True)
        return run_test(key, fresh_copy(base, workdir), workdir, args.timeout, env)

    def report(command, outcome, detail):
        if outcome != "pass":
            broken[command] = f"{outcome} {detail}".strip()
        print(f"BASELINE   {'pass' if outcome == 'pass' else 'FAIL'} {command}"
              f"{'' if outcome == 'pass' else ': ' + broken[command]}", flush=True)

    # MUTANTS
    # A top-level row starts from a copy of its pairing's baseline, rtl/ and build folder with their
    # file times, so that the mutated file is the only source newer than the build. Make then
    # verilates and compiles again only the blocks whose lists name it and relinks the bench.
    def mutate(row):
        workdir = build / row["id"]
        if workdir.exists():
            shutil.rmtree(workdir)
        workdir.mkdir(parents=True)
        if top_level(row["test"]):
            origin = baseline_dir(top_level(row["test"])[0])
            for part in ("rtl", "tb"):
                shutil.copytree(origin / part, workdir / part, symlinks=True)
            copy = workdir / "rtl"
        else:
            copy = fresh_copy(base, workdir)
        apply(row, copy, lines[row["id"]])
        return run_test(row["test"], copy, workdir, args.timeout, env)

    # ORDER
    # A pairing's baseline and rows start once its bench is built, and a unit-bench row once the
    # baseline of its command has passed, so that it finds the unmutated C++ in the compiler cache.
    # The bench with both blocks waits for the other two to end, for the same reason. A row whose
    # bench or baseline failed is not run, as it could not count. Ready jobs start longest first:
    # the benches, then top-level work by its number of tests, then the unit benches.
    jobs = [("build", blocks) for blocks in pairings] + [("baseline", key) for key in list(pairings) + units] + \
           [("mutant", row) for row in running]

    def name(job):
        return job[0], job[1]["id"] if job[0] == "mutant" else job[1]

    def needs(job):
        kind, item = job
        if kind == "build":
            return [("build", blocks) for blocks in ("enc", "dec") if item == "both" and blocks in pairings]
        if kind == "baseline":
            return [("build", item)] if item in pairings else []
        pairing = top_level(item["test"])
        return [("build", pairing[0])] if pairing else [("baseline", item["test"])]

    def priority(job):
        kind, item = job
        if kind == "build":
            return (3, ["both", "dec", "enc"].index(item))
        if kind == "baseline" and item in pairings:
            return (2, len(pairings[item]))
        if kind == "mutant" and top_level(item["test"]):
            return (2, len(top_level(item["test"])[1]))
        return (1 if kind == "baseline" else 0, 0)

    def record(job, outcome, detail):
        kind, item = job
        if kind == "build":
            if outcome != "pass":
                for command in commands:
                    if top_level(command) and top_level(command)[0] == item:
                        report(command, "bench " + outcome, detail)
            return outcome == "pass"
        if kind == "baseline" and item in pairings:
            log = (baseline_dir(item) / "log.txt").read_text()
            failures = dict(re.findall(r"^failed (\S+): (.*)$", log, re.M))
            for command in commands:
                if top_level(command) and top_level(command)[0] == item:
                    failing = [test for test in top_level(command)[1] if test in failures]
                    if outcome in ("no build", "time-out") or (outcome != "pass" and not failures):
                        report(command, outcome, detail)
                    elif failing:
                        report(command, "fail", f"{failing[0]}: {failures[failing[0]]}")
                    else:
                        report(command, "pass", "")
            return True
        if kind == "baseline":
            report(item, outcome, detail)
            return outcome == "pass"
        outcomes[item["id"]] = (outcome, detail)
        word = {"fail": "killed", "pass": "survived"}.get(outcome, outcome)
        print(f"{word.upper():<11}{item['id']}  {item['unit']:<10} {item['file']}:{lines[item['id']]}  "
              f"{detail}", flush=True)
        return True

    outcomes = {}
    finished = {}
    waiting = list(jobs)
    start = time.time()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        active = {}
        while waiting or active:
            for job in sorted(waiting, key=priority, reverse=True):
                wanted = needs(job)
                if any(n not in finished for n in wanted):
                    continue
                if job[0] == "build" or all(finished[n] for n in wanted):
                    if len(active) >= max(1, args.jobs):
                        continue
                    kind, item = job
                    work = build_bench if kind == "build" else baseline if kind == "baseline" else mutate
                    active[pool.submit(work, item)] = job
                else:
                    finished[name(job)] = False
                waiting.remove(job)
            if not active:
                continue
            done, _ = wait(active, return_when=FIRST_COMPLETED)
            for future in done:
                job = active.pop(future)
                finished[name(job)] = record(job, *future.result())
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
