#!/usr/bin/env python3
"""Sequential equivalence of a mutant and the original unit, proved with SymbiYosys.

The mutated file is copied, its module renamed with a _mutant suffix, and the row's miter in
dv/mutants/equiv/<id>.sv instantiates both on the same inputs. The run passes only when sby
reports PASS for the miter's assertions.
"""
import argparse
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(HERE))
from run import TABLE  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants" / "equiv"))
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    header = lines[0].split("\t")
    rows = {r["id"]: r for r in (dict(zip(header, line.split("\t"))) for line in lines[1:])}
    failed = 0
    for ident in args.ids:
        row = rows[ident]
        spec = (HERE / "equiv" / f"{ident}.sby").read_text()
        work = Path(args.build) / ident
        work.mkdir(parents=True, exist_ok=True)
        source = ROOT / row["file"]
        mutated = source.read_text().splitlines(keepends=True)
        index = int(row["line"]) - 1
        if mutated[index].split("//", 1)[0].strip() != row["old"]:
            print(f"FAIL  {ident}: line gone")
            failed += 1
            continue
        code, sep, comment = mutated[index].partition("//")
        mutated[index] = code.replace(row["old"], row["new"], 1) + sep + comment
        text = "".join(mutated)
        module = re.search(r"^module\s+(\w+)", text, re.M).group(1)
        text = re.sub(rf"^module\s+{module}\b", f"module {module}_mutant", text, count=1, flags=re.M)
        (work / "mutant.sv").write_text(text)
        (work / "miter.sby").write_text(spec.replace("{mutant}", str(work / "mutant.sv"))
                                        .replace("{root}", str(ROOT)))
        try:
            result = subprocess.run(["sby", "-f", "--prefix", str(work / "sby"), str(work / "miter.sby")],
                                    capture_output=True, text=True, timeout=args.timeout)
            log = result.stdout + result.stderr
            tasks = re.findall(r"DONE \((\w+)", log)
        except subprocess.TimeoutExpired:
            log, tasks = "time-out", []
        (work / "log.txt").write_text(log)
        if tasks and all(status == "PASS" for status in tasks) and result.returncode == 0:
            print(f"PASS  {ident}: mutant proved equivalent")
        else:
            print(f"FAIL  {ident}: not proved ({log.strip().splitlines()[-1] if log.strip() else 'no output'})")
            failed += 1
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
