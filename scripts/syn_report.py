#!/usr/bin/env python3
# =============================================================================
# syn_report.py : worst slack, worst path and cells per unit
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

CHANNEL_UNITS = {
    "u_prog_fetch": "fetch",
    "u_decode": "decode",
    "u_issue": "issue",
    "u_nco": "nco",
    "u_env": "env",
    "u_cond": "cond",
    "u_ch_regs": "ch_regs",
}

TOP_UNITS = {
    "u_host_regs": "host",
    "u_reg_xbar": "host",
    "u_mem_port": "host",
    "u_timebase": "periph",
    "u_trigger": "periph",
    "u_errlog": "periph",
    "u_barrier": "barrier",
    "u_env_mem": "env_mem",
    "u_ro_demod": "readout",
    "u_meas": "meas",
}

SLACK_RE = re.compile(r"^worst slack max (-?\d+(?:\.\d+)?)")
TNS_RE = re.compile(r"^tns max (-?\d+(?:\.\d+)?)")
SUMMARY_RE = re.compile(r"^(\S+) \(([^)]*)\)\s+(\S+) \(([^)]*)\)\s+(-?\d+(?:\.\d+)?)\s*$")
MODULE_RE = re.compile(r"^=== (.+) ===$")
CELLS_RE = re.compile(r"^\s+(\d+)\s+\S+\s+cells$")
AREA_RE = re.compile(r"^\s+Chip area for (?:top )?module '.*': (\d+(?:\.\d+)?)$")
CELL_TYPE_RE = re.compile(r"^\s+(\d+)\s+\S+\s+(\S+)$")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


# =============================================================================
# Unit of an instance path
# =============================================================================

def unit_of(path):
    tokens = [token for token in re.split(r"[./]", path.replace("\\", "")) if token]
    instances = [token for token in tokens if token.startswith("u_")]
    if "u_channel" in instances:
        below = instances[instances.index("u_channel") + 1:]
        if not below:
            return "channel"
        return "channel/" + CHANNEL_UNITS.get(below[0], below[0])
    if instances:
        return TOP_UNITS.get(instances[0], instances[0])
    return "top"


# =============================================================================
# Timing reports
# =============================================================================

def parse_worst(text):
    slack = None
    tns = None
    for line in text.splitlines():
        if match := SLACK_RE.match(line.strip()):
            slack = float(match.group(1))
        if match := TNS_RE.match(line.strip()):
            tns = float(match.group(1))
    if slack is None or tns is None:
        raise ReportError("worst slack or TNS not found")
    return slack, tns


def parse_endpoints(text):
    paths = []
    for line in text.splitlines():
        match = SUMMARY_RE.match(line)
        if not match:
            continue
        start, start_kind, end, end_kind, slack = match.groups()
        if end_kind == "output":
            unit = "ports"
        else:
            unit = unit_of(end.rsplit("/", 1)[0])
        paths.append((float(slack), unit, f"{start} ({start_kind})", f"{end} ({end_kind})"))
    if not paths:
        raise ReportError("no endpoint lines found")
    return sorted(paths)


# =============================================================================
# Cell statistics
# =============================================================================

def parse_stat(text):
    units = {}
    module = None
    for line in text.splitlines():
        if match := MODULE_RE.match(line):
            module = None if match.group(1) == "design hierarchy" else match.group(1)
            if module is not None:
                path = module.split("$", 1)[1] if "$" in module else ""
                unit = units.setdefault(unit_of(path), {
                    "instances": 0, "cells": 0, "flops": 0, "macros": 0, "area": 0.0})
                unit["instances"] += 1
            continue
        if module is None:
            continue
        if match := CELLS_RE.match(line):
            unit["cells"] += int(match.group(1))
        elif match := AREA_RE.match(line):
            unit["area"] += float(match.group(1))
        elif match := CELL_TYPE_RE.match(line):
            count, cell = int(match.group(1)), match.group(2)
            if cell.startswith("DFF"):
                unit["flops"] += count
            elif cell.startswith("fake"):
                unit["macros"] += count
    if not units:
        raise ReportError("no module statistics found")
    return units


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="Summarize synthesis timing and cells.")
    parser.add_argument("--timing", type=Path, required=True, help="folder of the timing reports")
    parser.add_argument("--stat", type=Path, required=True, help="Yosys cell statistics")
    args = parser.parse_args()

    try:
        setup = read_text(args.timing / "check_setup.rpt").strip()
        unconstrained = read_text(args.timing / "unconstrained.rpt").strip()
        slack, tns = parse_worst(read_text(args.timing / "worst_slack.rpt"))
        paths = parse_endpoints(read_text(args.timing / "endpoints.rpt"))
        units = parse_stat(read_text(args.stat))
    except ReportError as error:
        print(f"FAIL synth report: {error}")
        return 1

    violations = sum(1 for path in paths if path[0] < 0)
    print(f"Worst slack {slack:.1f} ps, TNS {tns:.1f} ps, {len(paths)} endpoints, "
          f"{violations} with negative slack")

    print("\nWorst path per unit (ps)")
    print(f"{'unit':<16} {'slack':>8}  startpoint -> endpoint")
    worst = {}
    for path in paths:
        worst.setdefault(path[1], path)
    for unit, (unit_slack, _, start, end) in sorted(worst.items(), key=lambda item: item[1][0]):
        print(f"{unit:<16} {unit_slack:>8.1f}  {start} -> {end}")

    print("\nCells per unit (macros included, area in um2)")
    print(f"{'unit':<16} {'modules':>7} {'cells':>9} {'flops':>8} {'macros':>6} {'area':>10}")
    for unit, stats in sorted(units.items(), key=lambda item: -item[1]["cells"]):
        print(f"{unit:<16} {stats['instances']:>7} {stats['cells']:>9} {stats['flops']:>8} "
              f"{stats['macros']:>6} {stats['area']:>10.1f}")
    total = sum(stats["cells"] for stats in units.values())
    print(f"{'total':<16} {'':>7} {total:>9}")

    if unconstrained:
        print(f"\nEndpoints with no timed input (reset only or constant):\n{unconstrained}")

    failed = False
    if setup:
        print(f"\nTiming set-up problems:\n{setup}")
        failed = True
    if slack < 0:
        failed = True
    print(f"\n{'FAIL' if failed else 'PASS'} synth timing: worst slack {slack:.1f} ps, "
          f"{violations} endpoints below zero")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
