#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout results per unit
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CLOCK_PERIOD = 3125.0
CELL_LIMIT = 40000
GROUP_RE = re.compile(r"^(\S+)\s+(-?\d+(?:\.\d+)?)\s*$")
HEADER_RE = re.compile(r"^(Group\s+Slack|-+|\s*)$")
UNROUTED_RE = re.compile(r"^unrouted nets (\d+)$")
CHECK_RES = {
    "clock": re.compile(r"^clock (\S+) period (\d+\.\d+) source (\S+) propagated ([01])$"),
    "registers": re.compile(r"^registers (\d+)$"),
    "inputs": re.compile(r"^inputs (\d+) without minimum (\d+) without maximum (\d+)$"),
    "outputs": re.compile(r"^outputs (\d+) without minimum (\d+) without maximum (\d+)$"),
    "exceptions": re.compile(r"^timing exceptions (\d+)$"),
    "unannotated": re.compile(r"^unannotated nets (\d+)$"),
    "complete": re.compile(r"^checks complete$"),
}
WALL_RE = re.compile(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)")
PEAK_RE = re.compile(r"Maximum resident set size \(kbytes\): (\d+)")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def metric(path, key):
    try:
        value = json.loads(read_text(path))[key]
    except (KeyError, json.JSONDecodeError) as error:
        raise ReportError(f"{key} not found in {path}: {error}")
    if not isinstance(value, (int, float)):
        raise ReportError(f"{key} in {path} is not a number: {value}")
    return value


def slack(path):
    groups = []
    for line in read_text(path).splitlines():
        if HEADER_RE.match(line):
            continue
        match = GROUP_RE.match(line)
        if not match:
            raise ReportError(f"{path}: line not understood: {line.strip()[:80]}")
        groups.append(float(match.group(2)))
    if not groups:
        raise ReportError(f"no path group in {path}")
    return min(groups)


def unrouted(path):
    lines = read_text(path).splitlines()
    match = UNROUTED_RE.match(lines[0]) if len(lines) == 1 else None
    if not match:
        raise ReportError(f"{path}: expected the one line of the unrouted count")
    return int(match.group(1))


def run_cost(path):
    text = read_text(path)
    wall = WALL_RE.search(text)
    peak = PEAK_RE.search(text)
    if not wall or not peak:
        raise ReportError(f"no wall time or peak memory in {path}")
    seconds = 0.0
    for field in wall.group(1).split(":"):
        seconds = seconds * 60 + float(field)
    return seconds, int(peak.group(1)) / 1024 / 1024


def coverage(reports):
    path = reports / "kq_checks.rpt"
    found = {key: [] for key in CHECK_RES}
    for line in read_text(path).splitlines():
        for key, pattern in CHECK_RES.items():
            match = pattern.match(line)
            if match:
                found[key].append(match.groups())
                break
        else:
            raise ReportError(f"{path}: line not understood: {line.strip()[:80]}")
    if not found["complete"]:
        raise ReportError(f"{path}: no closing line, the corner run stopped early")
    for key, values in found.items():
        if key != "clock" and len(values) != 1:
            raise ReportError(f"{path}: {len(values)} lines of {key}, expected one")

    problems = []
    clocks = found["clock"]
    registers = int(found["registers"][0][0])
    if len(clocks) != 1 or clocks[0][0] != "clk":
        problems.append(f"clocks {[clock[0] for clock in clocks]}, expected clk alone")
    else:
        _, period, source, propagated = clocks[0]
        if abs(float(period) - CLOCK_PERIOD) > 0.001:
            problems.append(f"clock period {period} ps, expected {CLOCK_PERIOD:.0f}")
        # a unit without registers may be timed on a virtual clock
        if registers > 0 and source != "clk":
            problems.append(f"clock source {source} with {registers} registers, expected port clk")
        if registers > 0 and propagated != "1":
            problems.append("clock timed ideal")
    for direction in ("inputs", "outputs"):
        _, no_min, no_max = (int(value) for value in found[direction][0])
        if no_min or no_max:
            problems.append(f"{direction} without minimum delay {no_min}, without maximum {no_max}")
    exceptions = int(found["exceptions"][0][0])
    if exceptions:
        problems.append(f"{exceptions} timing exceptions or constants in the constraints")
    unannotated = int(found["unannotated"][0][0])
    if unannotated:
        problems.append(f"{unannotated} nets without parasitics")

    setup_path = reports / "kq_check_setup.rpt"
    lines = [line.strip() for line in read_text(setup_path).splitlines() if line.strip()]
    if lines:
        problems.append(f"check_setup: {lines[0][:100]}")
    return problems


# =============================================================================
# One unit
# =============================================================================

def read_unit(work):
    unit = work.name
    logs = work / "logs" / "asap7" / unit / "base"
    reports = work / "reports" / "asap7" / unit / "base"
    row = {
        "unit": unit,
        "cells": int(metric(logs / "6_report.json", "finish__design__instance__count__stdcell")),
        "macros": int(metric(logs / "6_report.json", "finish__design__instance__count__macros")),
        "area": float(metric(logs / "6_report.json", "finish__design__instance__area")),
        "drc": int(metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")),
    }
    for corner in CORNERS:
        row[f"setup {corner}"] = slack(reports / f"kq_setup_{corner}.rpt")
        row[f"hold {corner}"] = slack(reports / f"kq_hold_{corner}.rpt")
    row["unrouted"] = unrouted(reports / "kq_unrouted.rpt")
    row["problems"] = coverage(reports)
    if row["cells"] >= CELL_LIMIT:
        row["problems"].append(f"{row['cells']} cells, must stay under {CELL_LIMIT}")

    # flow and the corner run, timed apart
    flow_time, flow_peak = run_cost(work / "time.txt")
    corner_time, corner_peak = run_cost(work / "corners_time.txt")
    row["minutes"] = (flow_time + corner_time) / 60
    row["peak"] = max(flow_peak, corner_peak)
    return row


def passed(row):
    slacks = [row[f"{check} {corner}"] for check in ("setup", "hold") for corner in CORNERS]
    return (min(slacks) >= 0 and row["unrouted"] == 0 and row["drc"] == 0
            and not row["problems"])


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="Summarize layout runs.")
    parser.add_argument("units", type=Path, nargs="+", help="work folder of each unit")
    args = parser.parse_args()

    rows = []
    failed = False
    for work in args.units:
        try:
            rows.append(read_unit(work))
        except ReportError as error:
            print(f"FAIL pnr report {work.name}: {error}")
            failed = True

    if rows:
        print("Layout per unit (area in um2, slack in ps on routed parasitics, "
              "time in minutes, peak memory in GB)")
        print(f"{'unit':<18} {'cells':>8} {'macros':>6} {'area':>10} {'setup WC':>9} "
              f"{'hold WC':>8} {'setup BC':>9} {'hold BC':>8} {'unrouted':>8} {'DRC':>5} "
              f"{'time':>6} {'peak':>5}  result")
        for row in rows:
            verdict = "PASS" if passed(row) else "FAIL"
            failed = failed or verdict == "FAIL"
            print(f"{row['unit']:<18} {row['cells']:>8} {row['macros']:>6} {row['area']:>10.1f} "
                  f"{row['setup WC']:>9.1f} {row['hold WC']:>8.1f} {row['setup BC']:>9.1f} "
                  f"{row['hold BC']:>8.1f} {row['unrouted']:>8} {row['drc']:>5} "
                  f"{row['minutes']:>6.1f} {row['peak']:>5.1f}  {verdict}")
        for row in rows:
            for problem in row["problems"]:
                print(f"FAIL pnr {row['unit']}: {problem}")

    print(f"{'FAIL' if failed else 'PASS'} pnr: {len(rows)} of {len(args.units)} units reported")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
