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
DEFINE = re.compile(r"^#define\s+(\w+)(\(([^)]*)\))?[ \t]*(.*)$")
SECTION = re.compile(r"^\s*// (\w[\w ]*?)(?: \(.*\))?\s*$")
INTEGER = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]*\b")

# Sections of the package whose every constant must appear in the header
CHECKED_SECTIONS = ("Register map", "Memory map")

# Macros that are not constants
HELPERS = {
    "KQ_REGS_H": "include guard",
    "KQ_FIELD_GET": "field accessor",
    "KQ_FIELD_PREP": "field accessor",
}

# Header names whose package constant does not follow from the name. A field
# maps to (msb or None, lsb, width or None), anything else to an expression.
RENAMED_PREFIXES = (("KQ_RULE_", "KQ_CH_RULE_"), ("KQ_IIR_", "KQ_CH_IIR_"),
                    ("KQ_COEF_", "KQ_CH_COEF_"), ("KQ_START_CHANNELS", "KQ_START_CHAN_MASK"))
FIELDS = {
    "KQ_START_CHAN_MASK": (None, "StartChanMaskLsb", "NumChannels"),
    "KQ_START_ABSOLUTE": (None, "StartAbsoluteBit", "1"),
    "KQ_START_CLEAR": (None, "StartClearBit", "1"),
    "KQ_START_RO_CLEAR": (None, "StartRoClearLsb", "NumInputs"),
    "KQ_INSTR_OPCODE": ("OpcodeMsb", "OpcodeLsb", None),
    "KQ_INSTR_SILENT": ("SilentBit", "SilentBit", None),
    "KQ_INSTR_FRAME": ("FrameMsb", "FrameLsb", None),
    "KQ_INSTR_COND": ("CondModeMsb", "CondModeLsb", None),
    "KQ_INSTR_BIT": ("CondBitMsb", "CondBitLsb", None),
    "KQ_INSTR_ENV": ("EnvIdMsb", "EnvIdLsb", None),
    "KQ_INSTR_DURATION": ("DurMsb", "DurLsb", None),
    "KQ_END_DURATION": ("DurMsb", "DurLsb", None),
    "KQ_STA_AMP": ("AmpMsb", "AmpLsb", None),
    "KQ_STF_FREQ": ("FreqMsb", "FreqLsb", None),
    "KQ_STP_ADD": ("StpModeBit", "StpModeBit", None),
    "KQ_STP_PHASE": ("StpPhaseMsb", "StpPhaseLsb", None),
    "KQ_STAP_AMP": ("StapAmpMsb", "StapAmpLsb", None),
    "KQ_STAP_PHASE": ("StapPhaseMsb", "StapPhaseLsb", None),
    "KQ_RDO_INPUT": ("RdoInputBit", "RdoInputBit", None),
    "KQ_RDO_SET": ("RdoDiscMsb", "RdoDiscLsb", None),
    "KQ_RDO_RESERVED": ("RdoResvMsb", "RdoResvLsb", None),
    "KQ_RDO_WINDOW": ("RdoWindowMsb", "RdoWindowLsb", None),
    "KQ_WAIT_DURATION": ("WaitMsb", "WaitLsb", None),
    "KQ_SYNC_TRIGGER": ("SyncTrigMsb", "SyncTrigLsb", None),
    "KQ_SYNC_TIMEOUT": ("TimeoutMsb", "TimeoutLsb", None),
    "KQ_BAR_MASK": ("BarMaskMsb", "BarMaskLsb", None),
    "KQ_BAR_TIMEOUT": ("TimeoutMsb", "TimeoutLsb", None),
}
EXPRESSIONS = {
    "KQ_TIME_BITS": "TimeWidth",
    "KQ_TIME_MASK": "(1 << TimeWidth) - 1",
    "KQ_LOG_DEPTH": "LogRecordDepth",
    "KQ_TRIG_BASE": "RegTriggerBase",
    "KQ_LOG_BASE": "RegErrlogBase",
    "KQ_CH_BASE0": "RegChannelBase",
    "KQ_CH_SPAN": "RegChannelSpan",
    "KQ_RO_BASE0": "RegReadoutBase",
    "KQ_CAP_BASE": "RegCaptureBase",
    "KQ_CH_BASE": "RegChannelBase + RegChannelSpan * c",
    "KQ_RO_BASE": "RegReadoutBase + RegRoSpan * i",
    "KQ_GLOBAL_ID": "RegId",
    "KQ_GLOBAL_VERSION": "RegVersion",
    "KQ_GLOBAL_SCRATCH": "RegScratch",
    "KQ_GLOBAL_ID_RESET": "BlockId",
    "KQ_GLOBAL_VERSION_RESET": "BlockVersion",
    "KQ_START": "RegStartCmd",
    "KQ_SUMMARY": "RegChanSummary",
    "KQ_TRIG_WIDTH": "RegTrigWidth + RegWordStride * n",
    "KQ_TRIG_GLITCH": "RegTrigGlitch + RegWordStride * n",
    "KQ_CH_RULE": "RegChRule + RegWordStride * f",
    "KQ_CH_IIR_D1": "RegChIirD1 + RegWordStride * p",
    "KQ_CH_IIR_B1": "RegChIirB1 + RegWordStride * m",
    "KQ_CH_IIR_D2": "RegChIirD2 + RegWordStride * p",
    "KQ_CH_IIR_B2": "RegChIirB2 + RegWordStride * m",
    "KQ_CH_FIR_I": "RegChFirI + RegWordStride * j",
    "KQ_CH_FIR_Q": "RegChFirQ + RegWordStride * j",
    "KQ_CH_TIMEOUT_RESET": "DefaultTimeout",
    "KQ_RO_ROTATION": "RegRoSetBase + RegRoSetSpan * s + RegRoRotation",
    "KQ_RO_THRESHOLD": "RegRoSetBase + RegRoSetSpan * s + RegRoThreshold",
    "KQ_RO_SHIFT": "RegRoSetBase + RegRoSetSpan * s + RegRoShift",
    "KQ_RO_WEIGHT": "RegRoSetBase + RegRoSetSpan * s + RegRoWeight",
    "KQ_RO_CHARGE": "RegRoSetBase + RegRoSetSpan * s + RegRoCharge",
    "KQ_STATS_PAIR": "RegStatsPair + RegWordStride * c",
    "KQ_STATS_JOINT": "RegStatsJoint + RegStatsJointSpan * c + 2 * RegWordStride * a"
                      " + RegWordStride * b",
    "KQ_MEM_PROG_CH_SPAN": "MemProgChanSpan",
    "KQ_MEM_PROG": "MemProgBase + MemProgChanSpan * c + MemProgBankSpan * b",
    "KQ_MEM_INSTR": "MemProgBase + MemProgChanSpan * c + MemProgBankSpan * b"
                    " + InstrWidth // 8 * a",
    "KQ_MEM_ENV_SAMPLE": "MemEnvBase + EnvSampleWidth // 8 * x",
    "KQ_MEM_DESC": "MemDescBase + MemDescSpan // NumEnvIds * i",
    "KQ_MEM_WEIGHTS": "MemWeightBase + MemWeightSpan * i",
    "KQ_MEM_WEIGHT": "MemWeightBase + MemWeightSpan * i + SampleWidth // 8 * x",
    "KQ_DESC_LENGTH_MAX": "EnvDepth",
    "KQ_DESC_STRETCH_MAX": "MaxStretch",
    "KQ_CAP_REC_SAMPLE": "CapRecSampleByte + SampleWidth // 8 * k",
    "KQ_DURATION_MAX": "(1 << PulseDurWidth) - 1",
    "KQ_WAIT_DURATION_MAX": "(1 << WaitWidth) - 1",
    "KQ_SRC_CH": "SRC_CH0 + c",
    "KQ_SRC_REG_PORT": "SRC_HOST_REG",
    "KQ_SRC_MEM_PORT": "SRC_HOST_MEM",
    "KQ_SRC_RO": "SRC_RO0 + i",
    "KQ_STATE_IDLE": "CH_IDLE",
    "KQ_STATE_PRIMED": "CH_PRIMED",
    "KQ_STATE_RUNNING": "CH_RUNNING",
    "KQ_STATE_DRAINING": "CH_DRAINING",
    "KQ_STATE_DONE": "CH_DONE",
    "KQ_STATE_HALTED": "CH_HALTED",
    "KQ_STATE_STOPPED": "CH_STOPPED",
    "KQ_LINK_STATE_DOWN": "LINK_DOWN",
    "KQ_LINK_STATE_MEASURING": "LINK_MEASURING",
    "KQ_LINK_STATE_ALIGNING": "LINK_ALIGNING",
    "KQ_LINK_STATE_LOCKED": "LINK_LOCKED",
}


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


def checked_names(text):
    """Return the constants declared in the checked sections of the package."""
    names = []
    section = None
    lines = text.splitlines()
    for index, line in enumerate(lines):
        if re.match(r"^\s*// =+$", line) and index + 1 < len(lines):
            title = SECTION.match(lines[index + 1])
            if title:
                section = title.group(1)
        match = LOCALPARAM.search(line)
        if match and section in CHECKED_SECTIONS:
            names.append(match.group(1))
    return names


# =============================================================================
# Header values
# =============================================================================


def header_defines(text):
    """Return [(name, parameters or None, body)] for every #define."""
    defines = []
    logical = text.replace("\\\n", " ")
    for line in logical.splitlines():
        match = DEFINE.match(line)
        if match:
            parameters = None
            if match.group(2):
                parameters = [word.strip() for word in match.group(3).split(",")]
            body = match.group(4).split("//")[0].strip()
            defines.append((match.group(1), parameters, body))
    return defines


def header_values(defines, problems):
    """Evaluate every constant define, as a number or as a function of its arguments."""
    scope = {"__builtins__": {}}
    for name, parameters, body in defines:
        if name in HELPERS:
            continue
        expression = body.replace("UINT64_C", "")
        expression = INTEGER.sub(lambda match: str(int(match.group(1), 0)), expression)
        expression = expression.replace("/", "//")
        if not expression or re.search(r"[^\w\s(),+*<>|&~-]|/", expression.replace("//", "")):
            problems.append(f"{name}: cannot parse '{body}'")
            continue
        try:
            if parameters is None:
                value = eval(expression, scope)
            else:
                value = eval(f"lambda {', '.join(parameters)}: {expression}", scope)
                value(*([0] * len(parameters)))
        except Exception:  # noqa: BLE001, any failure means the define did not parse
            problems.append(f"{name}: cannot parse '{body}'")
            continue
        scope[name] = value
    return scope


# =============================================================================
# Header against package
# =============================================================================


def camel(name):
    return "".join(word.capitalize() for word in name.split("_"))


def package_expression(name, values):
    """Return the package expression for a header define, or None."""
    key = name
    for old, new in RENAMED_PREFIXES:
        if key.startswith(old):
            key = new + key[len(old):]
    if name in EXPRESSIONS:
        return EXPRESSIONS[name]
    for suffix in ("_SHIFT", "_MASK"):
        if key.endswith(suffix):
            field = key[: -len(suffix)]
            msb, lsb, width = FIELDS.get(field, (None, camel(field[3:]) + "Lsb",
                                                 camel(field[3:]) + "Width"))
            if suffix == "_SHIFT":
                return lsb
            if msb is not None:
                return f"((1 << ({msb} + 1)) - (1 << {lsb}))"
            return f"(((1 << ({width})) - 1) << {lsb})"
    for candidate in (camel(key[3:]), "Reg" + camel(key[3:]), key[3:]):
        if candidate in values:
            return candidate
    return None


def compare(defines, header, values, problems):
    """Compare every define with the package and return the package names used."""
    used = set()
    scope = {"__builtins__": {}, **values}
    for name, parameters, _ in defines:
        if name in HELPERS or name not in header:
            continue
        expression = package_expression(name, values)
        if expression is None:
            problems.append(f"{name}: no package constant")
            continue
        used.update(re.findall(r"\b[A-Za-z_]\w*\b", expression))
        arguments = [()]
        if parameters is not None:
            count = len(parameters)
            arguments = [tuple([0] * count), tuple([3] * count)]
            arguments += [tuple(int(k == j) for k in range(count)) for j in range(count)]
        for argument in arguments:
            try:
                local = dict(zip(parameters or [], argument))
                expected = eval(expression, scope, local)
                seen = header[name](*argument) if parameters is not None else header[name]
            except Exception:  # noqa: BLE001, a missing name or bad expression fails
                problems.append(f"{name}: package expression '{expression}' does not evaluate")
                break
            if seen != expected:
                problems.append(f"{name}{list(argument) if argument else ''} = {seen:#x},"
                                f" package {expression} = {expected:#x}")
                break
    return used


# =============================================================================
# Main
# =============================================================================


def main():
    BUILD.mkdir(parents=True, exist_ok=True)

    # Names that did not evaluate are left out, so a check that needs one
    # fails to compile rather than passing.
    package_text = PACKAGE.read_text()
    values = package_values(package_text)

    # every define against the package, and every checked package constant
    # against the header
    problems = []
    defines = header_defines(HEADER.read_text())
    header = header_values(defines, problems)
    used = compare(defines, header, values, problems)
    for name in checked_names(package_text):
        if name not in values:
            problems.append(f"package constant {name} does not evaluate")
        elif name not in used:
            problems.append(f"package constant {name} has no define in the header")
    for problem in problems:
        print(f"FAIL {problem}")
    print(f"{len(defines)} defines, {len(HELPERS)} of them helpers, {len(problems)} mismatches")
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
    status = subprocess.run([str(binary)]).returncode
    if problems:
        print(f"FAIL sw_header: {len(problems)} defines differ from the package")
        return 1
    return status


if __name__ == "__main__":
    sys.exit(main())
