#!/usr/bin/env python3
"""Sequential equivalence of a mutant and the original unit.

A row's proof is dv/mutants/equiv/<id>.eqy or <id>.sby. An .eqy file names the original as gold
and the mutated file ({mutant}) as gate; {box:NAME} stands for a black box of rtl/NAME.sv, which
keeps unmutated submodules out of the proof. An .sby file proves a miter of equiv/<id>.sv, which
instantiates the original and the mutated module (renamed with a _mutant suffix) on the same
inputs. A row passes only when the tool reports PASS for every task.
"""
import argparse
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(HERE))
from anchors import read_table, resolve  # noqa: E402
from run import apply  # noqa: E402


def black_box(name, work):
    """The module's header alone, marked as a black box."""
    text = (ROOT / "rtl" / f"{name}.sv").read_text()
    header = re.search(rf"^module\s+{name}\b.*?^\);", text, re.M | re.S)
    if not header:
        sys.exit(f"equiv: no port list found in rtl/{name}.sv")
    path = work / f"{name}_box.sv"
    path.write_text(f"(* blackbox *)\n{header.group(0)}\nendmodule\n")
    return str(path)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants" / "equiv"))
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    rows = {r["id"]: r for r in read_table()[2]}
    failed = 0
    for ident in args.ids:
        row = rows[ident]
        work = Path(args.build).resolve() / ident
        work.mkdir(parents=True, exist_ok=True)
        number, how = resolve(row, ROOT / "rtl")
        if number is None:
            print(f"FAIL  {ident}: stale, {row['file']} occurrence {row['occurrence']} {how}")
            failed += 1
            continue
        copy = work / "rtl"
        copy.mkdir(exist_ok=True)
        mutated = copy / Path(row["file"]).name
        mutated.write_text((ROOT / row["file"]).read_text())
        apply(dict(row, file=f"rtl/{mutated.name}"), copy, number)

        eqy = HERE / "equiv" / f"{ident}.eqy"
        if eqy.exists():
            spec = eqy.read_text().replace("{root}", str(ROOT)).replace("{mutant}", str(mutated))
            spec = re.sub(r"\{box:(\w+)\}", lambda m: black_box(m.group(1), work), spec)
            (work / "miter.eqy").write_text(spec)
            command = ["eqy", "-f", "-j", str(args.jobs), "-d", str(work / "eqy"), str(work / "miter.eqy")]
        else:
            text = mutated.read_text()
            module = re.search(r"^module\s+(\w+)", text, re.M).group(1)
            text = re.sub(rf"^module\s+{module}\b", f"module {module}_mutant", text, count=1, flags=re.M)
            mutated = work / "mutant.sv"
            mutated.write_text(text)
            spec = (HERE / "equiv" / f"{ident}.sby").read_text()
            (work / "miter.sby").write_text(spec.replace("{mutant}", str(mutated)).replace("{root}", str(ROOT)))
            command = ["sby", "-f", "--prefix", str(work / "sby"), str(work / "miter.sby")]
        try:
            result = subprocess.run(command, capture_output=True, text=True, timeout=args.timeout,
                                    env={**__import__("os").environ, "TMPDIR": "/tmp"})
            log = result.stdout + result.stderr
            tasks = re.findall(r"DONE \((\w+)", log)
            code = result.returncode
        except subprocess.TimeoutExpired:
            log, tasks, code = "time-out", [], None
        (work / "log.txt").write_text(log)
        if tasks and all(status == "PASS" for status in tasks) and code == 0:
            print(f"PASS  {ident}: mutant proved equivalent ({command[0]}, log in {work / 'log.txt'})")
        else:
            print(f"FAIL  {ident}: not proved ({log.strip().splitlines()[-1] if log.strip() else 'no output'})")
            failed += 1
    print(f"{len(args.ids) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
