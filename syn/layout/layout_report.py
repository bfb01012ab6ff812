#!/usr/bin/env python3
# =============================================================================
# layout_report.py : figures of each finished layout
# =============================================================================
"""Print the layout figures of each top and fail on a missing or unread report.

Usage: layout_report.py TOP=WORK_FOLDER [TOP=WORK_FOLDER ...]
"""

import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")
SIDES = ("setup", "hold")
RESET_SIDES = ("recovery", "removal")

# Outputs with a reset term, timed from rst_n at every corner
RESET_OUTPUTS = ("s_info_tready",)


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Readers
# -----------------------------------------------------------------------------
def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text(errors="replace")


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path} does not parse: {error}") from error


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path} has no {key}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise ReportError(f"{path} gives {key} as {value!r}")
    return value


def worst_paths(path):
    """Worst slack and the start and end points of each path in a report."""
    text = read_text(path)
    paths = []
    start = end = None
    for line in text.splitlines():
        words = line.split()
        if line.startswith("Startpoint:"):
            start = words[1]
        elif line.startswith("Endpoint:"):
            end = words[1]
        elif "slack (" in line:
            match = re.fullmatch(r"\s*(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)\s*", line)
            if not match or start is None or end is None:
                raise ReportError(f"{path}: cannot read '{line.strip()}'")
            paths.append((float(match.group(1)), start, end))
            start = end = None
    if not paths:
        raise ReportError(f"{path} holds no path")
    return min(paths)


def end_slacks(path):
    """End point and slack of each row of a report of ends."""
    row = re.compile(r"(\S+) \(\S+\)\s+-?\d+\.\d+\s+-?\d+\.\d+\s+(-?\d+\.\d+) \((MET|VIOLATED)\)")
    skipped = re.compile(r"|-+|No paths found\.|(max|min)_delay/(setup|hold) group \S+|Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack")
    ends = []
    for line in read_text(path).splitlines():
        text = line.strip()
        if skipped.fullmatch(text):
            continue
        match = row.fullmatch(text)
        if not match:
            raise ReportError(f"{path}: cannot read '{text}'")
        ends.append((match.group(1), float(match.group(2))))
    return ends


def total_negative(path):
    """Sum of the failing slacks listed in a report of ends."""
    return sum(slack for _, slack in end_slacks(path) if slack < 0)


def reset_outputs(path, ports):
    """Worst slack of each named output in a report of paths from rst_n."""
    slacks = {}
    for end, slack in end_slacks(path):
        slacks[end] = min(slack, slacks.get(end, slack))
    missing = [port for port in ports if port not in slacks]
    if missing:
        raise ReportError(f"{path} has no path from rst_n to {', '.join(missing)}")
    return {port: slacks[port] for port in ports}


def output_ports(path):
    """Names of the output ports declared in a netlist, in either port style."""
    ports = set()
    text = read_text(path)
    for declaration in re.findall(r"\boutput\b([^;)]*)", text):
        declaration = re.sub(r"\[[^]]*\]|\b(wire|reg|logic|output)\b", "", declaration)
        names = re.findall(r"[A-Za-z_][A-Za-z0-9_$]*", re.split(r"\b(?:input|inout)\b", declaration)[0])
        ports.update(names)
    if not ports:
        raise ReportError(f"{path} declares no output")
    return ports


def route_violations(path):
    text = read_text(path)
    count = sum(1 for line in text.splitlines() if line.startswith("violation type:"))
    if text.strip() and count == 0:
        raise ReportError(f"{path} lists no violation in a form that this script reads")
    return count


def open_nets(path):
    text = read_text(path)
    match = re.search(r"^nets without wires (\d+)$", text, re.MULTILINE)
    signal = re.search(r"^signal nets (\d+)$", text, re.MULTILINE)
    if not match or not signal:
        raise ReportError(f"{path} has no count of nets")
    if int(signal.group(1)) == 0:
        raise ReportError(f"{path} counts no signal net")
    return int(match.group(1))


def ir_drop(path):
    """Worst static IR drop of the supply and of the ground net."""
    drops = re.findall(r"^Worstcase IR drop: *(\S+) V$", read_text(path), re.MULTILINE)
    if len(drops) != 2:
        raise ReportError(f"{path} gives {len(drops)} IR drop figures, not one for VDD and one for VSS")
    try:
        return [float(drop) for drop in drops]
    except ValueError as error:
        raise ReportError(f"{path}: cannot read the IR drop {drops}") from error


def run_time(path):
    match = re.fullmatch(r"wall (\d+)\s*", read_text(path))
    if not match:
        raise ReportError(f"{path} does not parse")
    return int(match.group(1))


# -----------------------------------------------------------------------------
# One top
# -----------------------------------------------------------------------------
def figures(top, work):
    logs = work / "logs" / PLATFORM / top / "base"
    reports = work / "reports" / PLATFORM / top / "base"
    results = work / "results" / PLATFORM / top / "base"

    for name in ("6_final.gds", "6_final.v", "6_final.def"):
        if not (results / name).is_file():
            raise ReportError(f"{results / name} is missing")

    final_path = logs / "6_report.json"
    final = read_metrics(final_path)
    route_path = logs / "5_2_route.json"
    route = read_metrics(route_path)

    row = {
        "cells": metric(final, "finish__design__instance__count__stdcell", final_path),
        "area": metric(final, "finish__design__instance__area__stdcell", final_path),
        "utilization": metric(final, "finish__design__instance__utilization__stdcell", final_path),
        "wire length": metric(route, "detailedroute__route__wirelength", route_path),
    }
    for corner in CORNERS:
        for side in SIDES:
            slack, start, end = worst_paths(reports / f"dmg_{corner}_{side}_paths.rpt")
            row[f"{corner} {side}"] = (slack, start, end)
            row[f"{corner} {side} total"] = total_negative(reports / f"dmg_{corner}_{side}_failing.rpt")

    ports = sorted(port for port in RESET_OUTPUTS if port in output_ports(results / "6_final.v"))
    row["reset outputs"] = ports
    for corner in CORNERS:
        for side in RESET_SIDES:
            row[f"{corner} {side}"] = worst_paths(reports / f"dmg_{corner}_{side}_paths.rpt")
        for side in SIDES:
            row[f"{corner} reset output {side}"] = reset_outputs(
                reports / f"dmg_{corner}_reset_output_{side}.rpt", ports)

    row["violations"] = route_violations(reports / "5_route_drc.rpt")
    row["router violations"] = metric(route, "detailedroute__route__drc_errors", route_path)
    row["open nets"] = open_nets(reports / "dmg_nets.rpt")
    row["ir drop"] = ir_drop(logs / "6_report.log")
    row["run time"] = run_time(work / "run_time.txt")
    return row


def verdict(row):
    failures = []
    for corner in CORNERS:
        for side in SIDES + RESET_SIDES:
            slack, start, end = row[f"{corner} {side}"]
            if slack < 0:
                failures.append(f"{side} at {corner} {slack:+.3f} ns from {start} to {end}")
        for side in SIDES:
            for port, slack in row[f"{corner} reset output {side}"].items():
                if slack < 0:
                    failures.append(f"{side} at {corner} {slack:+.3f} ns from rst_n to {port}")
    if row["violations"] or row["router violations"]:
        failures.append(f"{max(row['violations'], row['router violations'])} router DRC violations")
    if row["open nets"]:
        failures.append(f"{row['open nets']} nets without wires")
    return failures


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main(arguments):
    if not arguments or any("=" not in word for word in arguments):
        print(__doc__.strip(), file=sys.stderr)
        return 2

    failed = False
    for word in arguments:
        top, folder = word.split("=", 1)
        print(f"layout of {top}")
        try:
            row = figures(top, Path(folder))
        except ReportError as error:
            print(f"  FAIL {error}")
            failed = True
            continue

        print(f"  {'cells':<28} {row['cells']:,}")
        print(f"  {'cell area':<28} {row['area'] / 1e6:.3f} mm2")
        print(f"  {'utilization':<28} {100 * row['utilization']:.1f} %")
        for corner in CORNERS:
            setup, start, end = row[f"{corner} setup"]
            print(f"  {corner + ' setup, worst and total':<28} {setup:+.3f} ns  {row[corner + ' setup total']:+.3f} ns")
            print(f"  {'':<28} {start} to {end}")
            hold, start, end = row[f"{corner} hold"]
            print(f"  {corner + ' hold, worst':<28} {hold:+.3f} ns")
            print(f"  {'':<28} {start} to {end}")
            for side in RESET_SIDES:
                slack, start, end = row[f"{corner} {side}"]
                print(f"  {corner + ' ' + side + ', worst':<28} {slack:+.3f} ns")
                print(f"  {'':<28} {start} to {end}")
            for port in row["reset outputs"]:
                setup = row[f"{corner} reset output setup"][port]
                hold = row[f"{corner} reset output hold"][port]
                print(f"  {corner + ' rst_n to ' + port:<28} {setup:+.3f} ns setup  {hold:+.3f} ns hold")
        print(f"  {'router DRC violations':<28} {row['violations']} (report), {row['router violations']} (router)")
        print(f"  {'nets without wires':<28} {row['open nets']}")
        print(f"  {'wire length':<28} {row['wire length'] / 1e6:.2f} m")
        print(f"  {'worst IR drop, VDD and VSS':<28} {1e3 * row['ir drop'][0]:.1f} mV  {1e3 * row['ir drop'][1]:.1f} mV")
        print(f"  {'run time':<28} {row['run time']} s")

        failures = verdict(row)
        for failure in failures:
            print(f"  FAIL {failure}")
        if failures:
            failed = True
        else:
            print("  PASS")

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
