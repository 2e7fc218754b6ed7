#!/usr/bin/env python3
# =============================================================================
# syn_report.py : synthesis slack and cells per kept unit
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

SLACK_RE = re.compile(r"^worst slack max (-?\d+(?:\.\d+)?)")
TNS_RE = re.compile(r"^tns max (-?\d+(?:\.\d+)?)")
SUMMARY_RE = re.compile(r"^(\S+) \(([^)]*)\)\s+(\S+) \(([^)]*)\)\s+(-?\d+(?:\.\d+)?)\s*$")
SUMMARY_SKIP_RE = re.compile(r"^(\s*|Startpoint\s+Endpoint\s+Slack\s*|-+)$")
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
    instances = [re.sub(r"\[\d+\]$", "", token) for token in tokens]
    instances = [token for token in instances if token.startswith("u_")]
    if "u_channel" in instances:
        below = instances[instances.index("u_channel") + 1:]
        return "channel/" + below[0][2:] if below else "channel"
    return instances[0][2:] if instances else "top"


def unit_of_pin(pin, kind):
    if "/" not in pin:
        return "ports"
    return unit_of(pin.rsplit("/", 1)[0])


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


def parse_summary(text, name, allow_empty=False):
    paths = []
    for number, line in enumerate(text.splitlines(), 1):
        if SUMMARY_SKIP_RE.match(line) or line.startswith("No paths found"):
            continue
        match = SUMMARY_RE.match(line)
        if not match:
            raise ReportError(f"{name} line {number} not understood: {line.strip()[:100]}")
        start, start_kind, end, end_kind, slack = match.groups()
        paths.append({
            "slack": float(slack),
            "from": unit_of_pin(start, start_kind),
            "to": unit_of_pin(end, end_kind),
            "start": start,
            "end": end,
        })
    if not paths and not allow_empty:
        raise ReportError(f"no path lines in {name}")
    return sorted(paths, key=lambda path: path["slack"])


# =============================================================================
# Cell statistics
# =============================================================================

def parse_stat(text, skip):
    units = {}
    unit = None
    for line in text.splitlines():
        if match := MODULE_RE.match(line):
            module = match.group(1).lstrip("\\")
            unit = None
            if module != "design hierarchy" and not skip(module):
                path = module.split("$", 1)[1] if "$" in module else ""
                unit = units.setdefault(unit_of(path), {
                    "modules": 0, "cells": 0, "flops": 0, "macros": 0, "area": 0.0})
                unit["modules"] += 1
            continue
        if unit is None:
            continue
        if match := CELLS_RE.match(line):
            unit["cells"] += int(match.group(1))
        elif match := AREA_RE.match(line):
            unit["area"] += float(match.group(1))
        elif match := CELL_TYPE_RE.match(line):
            count, cell = int(match.group(1)), match.group(2).lstrip("\\")
            if cell.startswith("DFF"):
                unit["flops"] += count
            elif cell.startswith("fake"):
                unit["macros"] += count
    if not units:
        raise ReportError("no module statistics found")
    return units


# =============================================================================
# Tables
# =============================================================================

def print_units(units, paths):
    worst = {}
    for path in paths:
        worst.setdefault(path["to"], path)

    print("\nCells and worst setup slack per kept unit (area in um2, slack in ps)")
    print(f"{'unit':<18} {'copies':>6} {'cells':>10} {'flops':>9} {'macros':>6} "
          f"{'area':>11} {'slack':>8}  worst path")
    total = 0
    for name, stats in sorted(units.items(), key=lambda item: -item[1]["cells"]):
        total += stats["cells"]
        path = worst.get(name)
        slack = f"{path['slack']:>8.1f}" if path else f"{'-':>8}"
        route = f"{path['start']} -> {path['end']}" if path else "no timed endpoint"
        print(f"{name:<18} {stats['modules']:>6} {stats['cells']:>10} {stats['flops']:>9} "
              f"{stats['macros']:>6} {stats['area']:>11.1f} {slack}  {route}")
    for name in sorted(set(worst) - set(units)):
        path = worst[name]
        print(f"{name:<18} {'':>6} {'':>10} {'':>9} {'':>6} {'':>11} {path['slack']:>8.1f}  "
              f"{path['start']} -> {path['end']}")
    print(f"{'total':<18} {'':>6} {total:>10}")


def print_boundary(outgoing, incoming):
    print("\nWorst setup slack between a channel and the top level (ps)")
    print(f"{'from':<18} {'to':<26} {'paths':>7} {'slack':>8}  worst path")
    # Every path in these reports crosses a channel boundary. One that starts
    # and ends in channels has left one and come back through the top level.
    pairs = {}
    for path in outgoing + incoming:
        sink = path["to"]
        if path["from"].startswith("channel") and sink.startswith("channel"):
            sink += " via top"
        key = (path["from"], sink)
        entry = pairs.setdefault(key, [0, path])
        entry[0] += 1
    if not pairs:
        raise ReportError("no path crosses a channel boundary")
    for (source, sink), (count, path) in sorted(pairs.items(), key=lambda item: item[1][1]["slack"]):
        print(f"{source:<18} {sink:<26} {count:>7} {path['slack']:>8.1f}  "
              f"{path['start']} -> {path['end']}")
    return min(path["slack"] for _, path in pairs.values())


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="Summarize synthesis timing and cells.")
    parser.add_argument("--timing", type=Path, required=True, help="folder of the timing reports")
    parser.add_argument("--stat", type=Path, required=True, help="Yosys cell statistics")
    parser.add_argument("--channel-stat", type=Path,
                        help="statistics of the channel run, for a linked netlist")
    args = parser.parse_args()
    linked = args.channel_stat is not None

    try:
        setup = read_text(args.timing / "check_setup.rpt").strip()
        unconstrained = read_text(args.timing / "unconstrained.rpt").strip()
        slack, tns = parse_worst(read_text(args.timing / "worst_slack.rpt"))
        paths = parse_summary(read_text(args.timing / "endpoints.rpt"), "endpoints.rpt")
        if linked:
            units = parse_stat(read_text(args.stat), lambda m: m.startswith("kq_channel$"))
            channel = parse_stat(read_text(args.channel_stat), lambda m: m == "kq_channel_syn")
            for name, stats in channel.items():
                units[name] = {key: value * 8 for key, value in stats.items()}
                units[name]["modules"] = stats["modules"] * 8
            outgoing = parse_summary(read_text(args.timing / "boundary_out.rpt"),
                                     "boundary_out.rpt")
            incoming = parse_summary(read_text(args.timing / "boundary_in.rpt"),
                                     "boundary_in.rpt")
            reset = parse_summary(read_text(args.timing / "reset_pin.rpt"), "reset_pin.rpt")
            reset += parse_summary(read_text(args.timing / "reset_tree.rpt"), "reset_tree.rpt")
        else:
            units = parse_stat(read_text(args.stat), lambda m: m == "kq_channel_syn")
    except ReportError as error:
        print(f"FAIL synth report: {error}")
        return 1

    violations = sum(1 for path in paths if path["slack"] < 0)
    print(f"Worst setup slack {slack:.1f} ps, TNS {tns:.1f} ps, {len(paths)} endpoints, "
          f"{violations} below zero (slow corner, no wire load)")

    print_units(units, paths)
    if linked:
        try:
            boundary = print_boundary(outgoing, incoming)
        except ReportError as error:
            print(f"FAIL synth report: {error}")
            return 1
        print(f"\nWorst boundary slack {boundary:.1f} ps")
        worst_reset = min(reset, key=lambda path: path["slack"])
        print(f"Worst slack of the reset tree, {len(reset)} endpoints from the pin and the tree's "
              f"flops: {worst_reset['slack']:.1f} ps ({worst_reset['start']} -> {worst_reset['end']})")

    if unconstrained:
        count = sum(1 for line in unconstrained.splitlines() if "/" in line)
        print(f"\n{count} endpoints have no timed input (reset only or constant), "
              f"listed in {args.timing / 'unconstrained.rpt'}")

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
