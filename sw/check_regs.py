#!/usr/bin/env python3
# =============================================================================
# check_regs.py : build and run the register header check
# =============================================================================

import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PACKAGE = ROOT / "rtl/common/kq_pkg.sv"
HEADER = ROOT / "sw/kq_regs.h"
SOURCE = ROOT / "sw/check_regs.c"
BUILD = ROOT / "build/sw"

CFLAGS = ["-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic"]

LOCALPARAM = re.compile(r"localparam\s+\w+(?:\s*\[[^\]]*\])?\s+(\w+)\s*=\s*([^;]+);")
ENUM = re.compile(r"typedef\s+enum[^{]*\{([^}]*)\}")
MEMBER = re.compile(r"(\w+)\s*=\s*([^,]+)")
LITERAL = re.compile(r"\d*'([hdb])([0-9a-fA-F_]+)")
FIELD = re.compile(r"^#define\s+(KQ_\w+)_SHIFT\s", re.MULTILINE)


# =============================================================================
# Package values
# =============================================================================


def to_python(expression):
    bases = {"h": 16, "d": 10, "b": 2}

    def number(match):
        return str(int(match.group(2).replace("_", ""), bases[match.group(1)]))

    expression = LITERAL.sub(number, expression.strip())
    return expression.replace("$clog2", "clog2").replace("/", "//")


def package_values(text):
    """Return {name: value} for every localparam and enum member that evaluates."""
    values = {}
    scope = {"__builtins__": {}, "clog2": lambda v: (v - 1).bit_length()}
    pairs = LOCALPARAM.findall(text)
    for body in ENUM.findall(text):
        pairs += MEMBER.findall(body)
    for name, expression in pairs:
        try:
            value = eval(to_python(expression), scope, values)
        except (NameError, SyntaxError, TypeError):
            continue
        if isinstance(value, int):
            values[name] = value
    return values


# =============================================================================
# Main
# =============================================================================


def main():
    BUILD.mkdir(parents=True, exist_ok=True)

    # Names that did not evaluate are left out, so a check that needs one
    # fails to compile rather than passing.
    values = package_values(PACKAGE.read_text())
    lines = [f"#define KQ_PKG_{name} UINT64_C({value})" for name, value in values.items()]
    (BUILD / "kq_pkg_values.h").write_text("\n".join(lines) + "\n")

    fields = FIELD.findall(HEADER.read_text())
    (BUILD / "kq_fields.inc").write_text("".join(f"MASK_OF({name}),\n" for name in fields))

    binary = BUILD / "check_regs"
    command = ["gcc", *CFLAGS, f"-I{HEADER.parent}", f"-I{BUILD}", str(SOURCE), "-o", str(binary)]
    try:
        build = subprocess.run(command, capture_output=True, text=True)
    except FileNotFoundError:
        print("FAIL sw_header: gcc is not on PATH")
        return 3
    if build.returncode != 0:
        print(build.stdout + build.stderr)
        print("FAIL sw_header: build")
        return 3

    print(f"{len(values)} package values, {len(fields)} header fields")
    return subprocess.run([str(binary)]).returncode


if __name__ == "__main__":
    sys.exit(main())
