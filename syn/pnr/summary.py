#!/usr/bin/env python3
"""Per-engine layout figures from the reports of the layout flow.

Arguments are UNIT=REPORT_DIR or UNIT*COUNT=REPORT_DIR, where COUNT is the number of copies of the
unit in one engine. A missing report, a missing section or key, or a line that is not understood
stops the script with exit status 1. Negative slack, a DRC violation or an unrouted net in any unit
gives exit status 3 after the table.
"""

import re
import sys
from pathlib import Path

SECTIONS = {
    "design": ["name", "cells", "macros", "physical_cells"],
    "area": ["core_um2", "cell_um2", "utilization_percent"],
    "timing": None,  # setup_slack_CORNER and hold_slack_CORNER for every corner
    "routing": ["unrouted_nets"],
}
CORNERS = ["WC", "BC"]
ENGINES = {"hsr_enc_": "encoder", "hsr_dec_": "decoder"}


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    sections = {}
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        heading = re.fullmatch(r"== (\w+)", line)
        if heading:
            current = heading.group(1)
            if current not in SECTIONS:
                raise ReportError(f"{path}:{number}: unknown section {current}")
            sections[current] = {}
            continue
        figure = re.fullmatch(r"(\w+) (\S+)", line)
        if current is None or not figure:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        sections[current][figure.group(1)] = figure.group(2)

    expected = dict(SECTIONS)
    expected["timing"] = [f"{side}_slack_{corner}" for corner in CORNERS for side in ("setup", "hold")]
    for section, keys in expected.items():
        if section not in sections:
            raise ReportError(f"{path}: section {section} missing")
        for key in keys:
            if key not in sections[section]:
                raise ReportError(f"{path}: {section}.{key} missing")
        for key in sections[section]:
            if key not in keys:
                raise ReportError(f"{path}: {section}.{key} not expected")

    figures = {}
    for section, values in sections.items():
        for key, value in values.items():
            if key == "name":
                figures[key] = value
                continue
            try:
                figures[key] = float(value)
            except ValueError:
                raise ReportError(f"{path}: {section}.{key} is not a number: {value}") from None
    return figures


def read_drc(report_dir):
    """Count the violations that detailed routing left, from its DRC report.

    The router writes one block a violation, each starting with 'violation type:'. An empty
    report means a clean route, but the file itself has to be there.
    """
    path = report_dir / "5_route_drc.rpt"
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        stripped = line.strip()
        if not stripped:
            continue
        if stripped.startswith("violation type:"):
            count += 1
        elif not re.match(r"(srcs:|bbox = |comment:|dest:)", stripped):
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    return count


def read_route_log(report_dir):
    """The violation count of the router's last iteration, from the log beside the reports."""
    parts = list(report_dir.parts)
    if "reports" not in parts:
        raise ReportError(f"{report_dir}: not a report folder of the flow")
    parts[len(parts) - 1 - parts[::-1].index("reports")] = "logs"
    path = Path(*parts) / "5_2_route.log"
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    text = path.read_text()
    if "Complete detail routing." not in text:
        raise ReportError(f"{path}: detailed routing did not complete")
    counts = re.findall(r"Number of violations = (\d+)\.", text)
    if not counts:
        raise ReportError(f"{path}: no violation count")
    return int(counts[-1])


def main(arguments):
    if not arguments:
        print("usage: summary.py UNIT[*COUNT]=REPORT_DIR ...", file=sys.stderr)
        return 1

    units = []
    try:
        for argument in arguments:
            match = re.fullmatch(r"(\w+)(?:\*(\d+))?=(.+)", argument)
            if not match:
                raise ReportError(f"argument not understood: {argument}")
            name, count, folder = match.group(1), int(match.group(2) or 1), Path(match.group(3))
            figures = read_signoff(folder / "signoff.rpt")
            if figures["name"] != name:
                raise ReportError(f"{folder}: report is of {figures['name']}, not {name}")
            figures["drc"] = read_drc(folder)
            logged = read_route_log(folder)
            if logged != figures["drc"]:
                raise ReportError(f"{folder}: the router logged {logged} violations, its report holds "
                                  f"{figures['drc']}")
            figures["count"] = count
            units.append(figures)
    except ReportError as error:
        print(f"FAIL  {error}", file=sys.stderr)
        return 1

    slack_keys = [f"{side}_slack_{corner}" for corner in CORNERS for side in ("setup", "hold")]
    header = ["unit", "copies", "cells", "area_um2", "util_%"] + [k.replace("_slack", "") + "_ps" for k in slack_keys] + ["drc", "unrouted"]
    rows = []
    engines = {}
    for unit in units:
        rows.append([unit["name"], str(unit["count"]), f"{unit['cells']:.0f}", f"{unit['cell_um2']:.1f}",
                     f"{unit['utilization_percent']:.1f}"]
                    + [f"{unit[key]:.1f}" for key in slack_keys]
                    + [f"{unit['drc']:.0f}", f"{unit['unrouted_nets']:.0f}"])
        # The chunk packer and demux sit once in their block, outside every engine.
        engine = next((label for prefix, label in ENGINES.items() if unit["name"].startswith(prefix)), None)
        if engine is None:
            continue
        total = engines.setdefault(engine, {"cells": 0.0, "cell_um2": 0.0, "core_um2": 0.0, "drc": 0.0,
                                            "unrouted_nets": 0.0, **{key: None for key in slack_keys}})
        for key in ("cells", "cell_um2", "core_um2", "drc", "unrouted_nets"):
            total[key] += unit[key] * unit["count"]
        for key in slack_keys:
            total[key] = unit[key] if total[key] is None else min(total[key], unit[key])

    for engine, total in engines.items():
        rows.append([f"{engine} engine", "-", f"{total['cells']:.0f}", f"{total['cell_um2']:.1f}",
                     f"{100.0 * total['cell_um2'] / total['core_um2']:.1f}"]
                    + [f"{total[key]:.1f}" for key in slack_keys]
                    + [f"{total['drc']:.0f}", f"{total['unrouted_nets']:.0f}"])

    widths = [max(len(row[i]) for row in [header] + rows) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)))

    failing = [row[0] for row in rows if not row[0].endswith("engine")
               and (any(float(value) < 0 for value in row[5:9]) or row[9] != "0" or row[10] != "0")]
    if failing:
        print(f"FAIL  negative slack, DRC violations or unrouted nets in: {' '.join(failing)}")
        return 3
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
