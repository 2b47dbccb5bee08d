#!/usr/bin/env python3
"""Per-engine layout figures from the reports of the layout flow.

Arguments are UNIT=REPORT_DIR or UNIT*COUNT=REPORT_DIR, where COUNT is the number of copies of the
unit in one engine. A missing report, a missing section or key, or a line that is not understood
stops the script with exit status 1. Negative slack, a DRC violation, an unrouted net or a port
budget that fails the crossing check in any unit gives exit status 3 after the tables.

With --ports, each argument is UNIT=PORT_REPORT, the port figures of a unit before layout, and
only the crossing check runs.
"""

import re
import sys
from pathlib import Path

SECTIONS = {
    "design": ["name", "cells", "macros", "physical_cells"],
    "area": ["core_um2", "cell_um2", "utilization_percent"],
    "timing": None,  # setup_slack_CORNER and hold_slack_CORNER for every corner
    "ports": None,  # clock_period, then DIRECTION_SIDE_PORT for every port
    "routing": ["unrouted_nets"],
}
PORT_KEY = re.compile(r"(input_max|input_min|output_max|output_min|output_registered)_(\w+)")

# Every boundary between laid-out units that logic on the driving side leaves open to a path
# through both units: driving unit and port, receiving unit and port. They are the rows of the
# crossings table in the layout constraints, read from there so that the check and the budgets
# never list different boundaries.
CONSTRAINTS = Path(__file__).resolve().parent / "constraint.sdc"


def read_crossings(path):
    text = path.read_text()
    table = re.search(r"^set crossings \{\n(.*?)^\}", text, re.M | re.S)
    if not table:
        raise SystemExit(f"{path}: no crossings table")
    rows = []
    for number, line in enumerate(table.group(1).splitlines(), 1):
        fields = line.split()
        if len(fields) != 5 or not fields[4].isdigit():
            raise SystemExit(f"{path}: unparsed crossing row {number}: {line}")
        rows.append(fields[:4])
    return rows


CROSSINGS = read_crossings(CONSTRAINTS)

# Outputs through logic that go to logic outside the units (the top's input splitter, skid buffer,
# register block and raster output, and the users of the clock-crossing wrappers), which no unit budget
# covers.
TOP_LOGIC_OUTPUTS = {
    ("hsr_cdc_fifo", "wr_ready"),
    ("hsr_cdc_fifo", "wr_peer_in_reset"),
    ("hsr_cdc_fifo", "rd_valid"),
    ("hsr_cdc_fifo", "rd_peer_in_reset"),
    ("hsr_cdc_handshake", "src_ready"),
    ("hsr_cdc_handshake", "src_busy"),
    ("hsr_cdc_handshake", "src_done"),
    ("hsr_cdc_handshake", "src_peer_in_reset"),
    ("hsr_cdc_handshake", "dst_valid"),
    ("hsr_cdc_handshake", "dst_peer_in_reset"),
    ("hsr_enc_infifo", "beat_full"),
    ("hsr_chunk_demux", "s_axis_tready"),
    ("hsr_chunk_demux", "sof_req"),
    ("hsr_dec_outbuf", "line_frame_first"),
    ("hsr_dec_outbuf", "line_parity"),
    ("hsr_dec_outbuf", "line_valid"),
    ("hsr_dec_outbuf", "rd_avail"),
    ("hsr_dec_outbuf", "rd_data"),
}
CORNERS = ["WC", "BC"]
ENGINES = {"hsr_enc_": "encoder", "hsr_dec_": "decoder"}


class ReportError(Exception):
    pass


def read_signoff(path, port_report=False):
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
    expected["ports"] = ["clock_period"] + [key for key in sections.get("ports", {}) if PORT_KEY.fullmatch(key)]
    if port_report:
        expected = {"design": ["name"], "ports": expected["ports"]}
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
    ports = {}
    for section, values in sections.items():
        for key, value in values.items():
            if section == "ports" and key != "clock_period":
                direction_side, port = PORT_KEY.fullmatch(key).groups()
                try:
                    ports.setdefault(port, {})[direction_side] = float(value)
                except ValueError:
                    raise ReportError(f"{path}: ports.{key} is not a number: {value}") from None
                continue
            if key == "name":
                figures[key] = value
                continue
            try:
                figures[key] = float(value)
            except ValueError:
                raise ReportError(f"{path}: {section}.{key} is not a number: {value}") from None
    for port, values in ports.items():
        kinds = {kind.split("_")[1] for kind in values}
        direction = {kind.split("_")[0] for kind in values}
        wanted = {"max", "min", "registered"} if direction == {"output"} else {"max", "min"}
        if len(direction) != 1 or kinds != wanted:
            raise ReportError(f"{path}: port {port} has {' '.join(sorted(values))}")
    figures["ports"] = ports
    return figures


def check_crossings(units):
    """The crossing check: lines of a table and the failures.

    Every crossing whose units are both given has its output and input budgets add up to at
    least one period, so the driver's and receiver's shares fit in one, and the receiver's
    minimum input delay is no later than the hold time that the driver keeps. Every minimum
    output delay is a hold requirement (negative). An output that leaves through logic has to
    be a crossing, or go to logic outside the units.
    """
    by_name = {unit["name"]: unit for unit in units}
    failures = []
    rows = [["driver", "receiver", "out_max", "in_max", "shares", "period", "out_min", "in_min", "result"]]
    for driver, driver_port, receiver, receiver_port in CROSSINGS:
        if driver not in by_name and receiver not in by_name:
            continue
        row = [f"{driver}.{driver_port}", f"{receiver}.{receiver_port}"]
        if driver not in by_name or receiver not in by_name:
            missing = receiver if driver in by_name else driver
            rows.append(row + ["-"] * 6 + [f"open, {missing} not given"])
            continue
        try:
            output = by_name[driver]["ports"][driver_port]
            receiving = by_name[receiver]["ports"][receiver_port]
            out_max, out_min = output["output_max"], output["output_min"]
            in_max, in_min = receiving["input_max"], receiving["input_min"]
        except KeyError:
            rows.append(row + ["-"] * 6 + ["FAIL, port missing"])
            failures.append(f"{driver}.{driver_port} to {receiver}.{receiver_port}: port missing")
            continue
        period = min(by_name[driver]["clock_period"], by_name[receiver]["clock_period"])
        shares = 2 * period - out_max - in_max
        problems = []
        if shares > period:
            problems.append(f"shares {shares:.1f} ps exceed the period")
        if in_min > -out_min:
            problems.append(f"input minimum {in_min:.1f} ps is later than the hold kept ({-out_min:.1f} ps)")
        rows.append(row + [f"{out_max:.1f}", f"{in_max:.1f}", f"{shares:.1f}", f"{period:.1f}",
                           f"{out_min:.1f}", f"{in_min:.1f}", "FAIL" if problems else "ok"])
        failures += [f"{driver}.{driver_port} to {receiver}.{receiver_port}: {problem}" for problem in problems]

    driven = {(driver, port) for driver, port, _, _ in CROSSINGS} | TOP_LOGIC_OUTPUTS
    for unit in units:
        for port, values in sorted(unit["ports"].items()):
            if "output_min" in values and values["output_min"] >= 0:
                failures.append(f"{unit['name']}.{port}: minimum output delay {values['output_min']:.1f} ps "
                                f"is not a hold requirement")
            if values.get("output_registered") == 0 and (unit["name"], port) not in driven:
                failures.append(f"{unit['name']}.{port}: leaves through logic and is no crossing")
    return rows, failures


def print_table(rows):
    widths = [max(len(row[i]) for row in rows) for i in range(len(rows[0]))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())


def main_ports(arguments):
    units = []
    try:
        for argument in arguments:
            match = re.fullmatch(r"(\w+)=(.+)", argument)
            if not match:
                raise ReportError(f"argument not understood: {argument}")
            figures = read_signoff(Path(match.group(2)), port_report=True)
            if figures["name"] != match.group(1):
                raise ReportError(f"{match.group(2)}: report is of {figures['name']}, not {match.group(1)}")
            units.append(figures)
    except ReportError as error:
        print(f"FAIL  {error}", file=sys.stderr)
        return 1
    rows, failures = check_crossings(units)
    print_table(rows)
    for failure in failures:
        print(f"FAIL  {failure}")
    return 3 if failures else 0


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
    if not arguments or arguments == ["--ports"]:
        print("usage: summary.py UNIT[*COUNT]=REPORT_DIR ... | --ports UNIT=PORT_REPORT ...", file=sys.stderr)
        return 1
    if arguments[0] == "--ports":
        return main_ports(arguments[1:])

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

    print_table([header] + rows)

    crossing_rows, crossing_failures = check_crossings(units)
    print()
    print_table(crossing_rows)

    status = 0
    failing = [row[0] for row in rows if not row[0].endswith("engine")
               and (any(float(value) < 0 for value in row[5:9]) or row[9] != "0" or row[10] != "0")]
    if failing:
        print(f"FAIL  negative slack, DRC violations or unrouted nets in: {' '.join(failing)}")
        status = 3
    for failure in crossing_failures:
        print(f"FAIL  {failure}")
        status = 3
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
