#!/usr/bin/env python3
# =============================================================================
# reset_tb.py : reset testbench for a gate-level netlist
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

REGS = Path(__file__).resolve().parents[2] / "sw" / "kq_regs.h"
MODULE_RE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(", re.M)
PORT_RE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?(\\\S+|\w+)\s*;", re.M)


def signal(name):
    return re.sub(r"\W", "_", name.lstrip("\\"))


def pin(name):
    return name + " " if name.startswith("\\") else name


def reset_latency():
    match = re.search(r"^#define\s+KQ_L_RESET\s+(\d+)u?\b", REGS.read_text(), re.M)
    if match is None:
        raise SystemExit(f"FAIL gate: KQ_L_RESET not found in {REGS}")
    return int(match.group(1))


def ports_of(netlist, top):
    text = netlist.read_text()
    for match in MODULE_RE.finditer(text):
        if match.group(1).lstrip("\\") != top.lstrip("\\"):
            continue
        end = text.find("\nendmodule", match.start())
        body = text[match.start():end]
        ports = []
        for port in PORT_RE.finditer(body):
            direction, msb, lsb, name = port.groups()
            width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
            ports.append((direction, name, width))
        return ports
    raise SystemExit(f"FAIL gate: module {top} not found in {netlist}")


# =============================================================================
# Testbench text
# =============================================================================

def testbench(top, ports, reset_cycles, check_cycles):
    inputs = [(name, width) for direction, name, width in ports if direction == "input"]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    names = {name for _, name, _ in ports}
    top = top if top.startswith("\\") or re.fullmatch(r"\w+", top) else "\\" + top
    if not outputs:
        raise SystemExit(f"FAIL gate: {top} has no outputs")

    lines = [
        "`timescale 1ps / 1ps",
        "",
        "module kq_gate_reset_tb;",
        "",
        f"  localparam int ResetCycles = {reset_cycles};",
        f"  localparam int CheckCycles = {check_cycles};",
        "",
    ]
    # A unit without a clock or reset still gets both, unconnected.
    for name in ("clk", "rst_n"):
        if name not in names:
            lines.append(f"  logic [0:0] in_{name};")
    for name, width in inputs:
        lines.append(f"  logic [{width - 1}:0] in_{signal(name)};")
    for index, (name, width) in enumerate(outputs):
        lines.append(f"  wire  [{width - 1}:0] out_{index};")
        lines.append(f"  logic [{width - 1}:0] unknown_bits_{index} = '0;")
    lines += ["", "  int unknown_cycles[" + str(len(outputs)) + "];", "  int failures;", ""]

    lines.append(f"  {pin(top)} dut (")
    connections = [f"      .{pin(name)}(in_{signal(name)})" for name, _ in inputs]
    connections += [f"      .{pin(name)}(out_{index})" for index, (name, _) in enumerate(outputs)]
    lines.append(",\n".join(connections))
    lines += ["  );", ""]

    # clock and stimulus
    lines += [
        "  initial begin",
        "    in_clk = 1'b0;",
        "    forever #1562 in_clk = ~in_clk;",
        "  end",
        "",
        "  initial begin",
    ]
    if "rst_n" not in names:
        lines.append("    in_rst_n = '0;")
    for name, _ in inputs:
        if name != "clk":
            lines.append(f"    in_{signal(name)} = '0;")
    lines += [
        "    repeat (ResetCycles) @(posedge in_clk);",
        "    #100 in_rst_n = 1'b1;",
        "    failures = 0;",
        "    for (int cycle = 1; cycle <= CheckCycles; cycle++) begin",
        "      @(posedge in_clk);",
        "      #1000;",
    ]
    for index, (name, width) in enumerate(outputs):
        lines += [
            f"      if ($isunknown(out_{index})) begin",
            f"        unknown_cycles[{index}]++;",
            f"        for (int bit_index = 0; bit_index < {width}; bit_index++)",
            f"          if ($isunknown(out_{index}[bit_index])) unknown_bits_{index}[bit_index] = 1'b1;",
            "      end",
        ]
    lines += ["    end"]

    # One line per unknown port, with the mask of its unknown bits
    for index, (name, width) in enumerate(outputs):
        bare = name.lstrip(chr(92))
        lines += [
            f"    if (unknown_cycles[{index}] != 0) begin",
            f"      $display(\"unknown %s[{width - 1}:0] in %0d of %0d cycles, bits 'h%h\", "
            f"\"{bare}\", unknown_cycles[{index}], CheckCycles, unknown_bits_{index});",
            "      failures++;",
            "    end",
        ]
    lines += [
        f"    $display(\"%0d of {len(outputs)} outputs unknown after reset\", failures);",
        "    if (failures == 0) $display(\"PASS gate reset\");",
        "    else $display(\"FAIL gate reset\");",
        "    $finish;",
        "  end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="Write a reset testbench for a netlist.")
    parser.add_argument("netlist", type=Path)
    parser.add_argument("top")
    parser.add_argument("target", type=Path)
    parser.add_argument("--reset-cycles", type=int, default=8)
    parser.add_argument("--check-cycles", type=int, default=32)
    args = parser.parse_args()
    # The units see rst_n L_RESET cycles late, so a shorter reset leaves
    # them unknown in the first checked cycles.
    if args.reset_cycles < reset_latency():
        raise SystemExit(f"FAIL gate: --reset-cycles {args.reset_cycles} is shorter than "
                         f"L_RESET of {reset_latency()} cycles")
    ports = ports_of(args.netlist, args.top)
    args.target.write_text(testbench(args.top, ports, args.reset_cycles, args.check_cycles))
    print(f"reset testbench for {args.top}: {len(ports)} ports")
    return 0


if __name__ == "__main__":
    sys.exit(main())
