#!/usr/bin/env python3
import argparse
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TABLE = HERE / "mutants.tsv"


def apply(row, copy):
    target = copy / Path(row["file"]).relative_to("rtl")
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].split("//", 1)[0].strip() != row["old"]:
        return "line gone"
    original = lines[index]
    code, sep, comment = original.partition("//")
    if row["old"] not in code:
        return "line gone"
    lines[index] = code.replace(row["old"], row["new"], 1) + sep + comment
    target.write_text("".join(lines))
    return None


def builds(row, copy, workdir):
    """Lint every top whose file list holds the mutated file; a lint error means no build."""
    name = Path(row["file"]).name
    for top in ("hsr_enc", "hsr_dec"):
        listed = (copy / f"{top}.f").read_text().split()
        if name not in listed:
            continue
        result = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                                 "--Mdir", str(workdir / "lint"), "-F", str(copy / "macro_models.f"),
                                 "-F", str(copy / f"{top}.f"), "--top-module", top],
                                capture_output=True, text=True)
        if result.returncode != 0:
            return False
    return True


def run_one(row, build, timeout, base):
    copy = build / row["id"] / "rtl"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(base, copy)
    gone = apply(row, copy)
    if gone:
        return gone
    if not builds(row, copy, build / row["id"]):
        return "no build"
    command = row["test"].replace("{rtl}", str(copy)).replace("{build}", str(build / row["id"]))
    try:
        result = subprocess.run(command, shell=True, cwd=ROOT, capture_output=True, text=True,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        # A wall-clock time-out or a build error is never a kill; the cycle watchdog is.
        return "time-out (no kill)"
    log = build / row["id"] / "log.txt"
    log.write_text(result.stdout + result.stderr)
    if "MUTANT-BUILD-ERROR" in result.stdout + result.stderr:
        return "no build"
    return "killed" if result.returncode != 0 else "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", help="only rows of these units")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--base", default=str(ROOT / "rtl"), help="rtl/ tree the mutants apply to")
    parser.add_argument("--ids", nargs="*", help="only these rows")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()

    lines = TABLE.read_text().splitlines()
    comments = [line for line in lines if line.startswith("#")]
    text = [line for line in lines if not line.startswith("#")]
    header = text[0].split("\t")
    rows = [dict(zip(header, line.split("\t"))) for line in text[1:]]
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)

    chosen = [r for r in rows if (not args.units or r["unit"] in args.units)
              and (not args.ids or r["id"] in args.ids)
              and not r["result"].startswith(("waived", "equivalent"))]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, r, build, args.timeout, Path(args.base)): r for r in chosen}
        for future in as_completed(futures):
            row = futures[future]
            row["result"] = future.result()
            print(f"{row['id']}  {row['unit']:<10} {row['result']:<20} {row['file']}:{row['line']}",
                  flush=True)
    failures = sum(r["result"] != "killed" for r in chosen)

    TABLE.write_text("".join(c + "\n" for c in comments) + "\t".join(header) + "\n" +
                     "".join("\t".join(r[h] for h in header) + "\n" for r in rows))
    killed = sum(r["result"] == "killed" for r in chosen)
    print(f"{killed} passed, {len(chosen) - killed} failed")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
