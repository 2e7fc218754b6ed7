# =============================================================================
# ro_bench.py : stimulus builder, bench runner and trace compare
# =============================================================================

import os
import subprocess
import uuid
from pathlib import Path

import numpy as np

import ro_model as model

INPUT_INDEX = 1
RST_N_CYCLES = 6
REG_SPACING = 3
NOISE_LIMIT = 32000


# =============================================================================
# Stimulus
# =============================================================================


class Stimulus:
    """Inputs of the bench, one entry per cycle, built with a cursor."""

    def __init__(self, rng, noise=300, input_index=INPUT_INDEX):
        self.rng = rng
        self.noise = noise
        self.input_index = input_index
        self.size = 0
        self._rst_n = np.zeros(0, dtype=np.int64)
        self._adc = np.zeros((0, 2), dtype=np.int64)
        self._oor = np.zeros(0, dtype=np.int64)
        self._clear = np.zeros(0, dtype=np.int64)
        self.starts = {}
        self.regs = {}
        self.mems = {}
        self.base = model.register_base(input_index)
        self.extend(RST_N_CYCLES)
        self.rst_n[:] = 0
        self.now = RST_N_CYCLES

    @property
    def rst_n(self):
        return self._rst_n[: self.size]

    @property
    def adc(self):
        return self._adc[: self.size]

    @property
    def oor(self):
        return self._oor[: self.size]

    @property
    def clear(self):
        return self._clear[: self.size]

    def extend(self, cycles):
        """Make sure cycles [0, cycles) exist, new ones holding noise."""
        if cycles <= self.size:
            return
        if cycles > len(self._rst_n):
            capacity = max(cycles, 2 * len(self._rst_n), 1024)
            grow = capacity - len(self._rst_n)
            noise = np.rint(self.rng.normal(0, self.noise, (grow, 2))).astype(np.int64)
            self._rst_n = np.concatenate((self._rst_n, np.ones(grow, dtype=np.int64)))
            self._adc = np.concatenate((self._adc, np.clip(noise, -NOISE_LIMIT, NOISE_LIMIT)))
            self._oor = np.concatenate((self._oor, np.zeros(grow, dtype=np.int64)))
            self._clear = np.concatenate((self._clear, np.zeros(grow, dtype=np.int64)))
        self.size = cycles

    def wait(self, cycles):
        self.now += cycles
        self.extend(self.now + 1)

    # -------------------------------------------------------------------------
    # Events at the cursor
    # -------------------------------------------------------------------------

    def reg(self, write, offset, wdata=0, at=None):
        cycle = self.now if at is None else at
        if cycle in self.regs:
            raise model.StimulusError(f"two register requests at {cycle}")
        self.extend(cycle + 2)
        self.regs[cycle] = (int(write), self.base + offset, wdata & 0xFFFFFFFF)
        if at is None:
            self.wait(REG_SPACING)
        return cycle

    def write(self, offset, wdata, at=None):
        return self.reg(1, offset, wdata, at)

    def read(self, offset, at=None):
        return self.reg(0, offset, 0, at)

    def mem(self, write, line, wdata=0, rmw=0, at=None):
        cycle = self.now if at is None else at
        if cycle in self.mems:
            raise model.StimulusError(f"two memory requests at {cycle}")
        self.extend(cycle + 3)
        self.mems[cycle] = (int(write), int(rmw), line, wdata)
        if at is None:
            self.wait(1)
        return cycle

    def pulse_clear(self, at=None):
        cycle = self.now if at is None else at
        self.extend(cycle + 2)
        self.clear[cycle] = 1
        if at is None:
            self.wait(1)
        return cycle

    def start(self, result_bit, set_index, window, tag, at=None):
        cycle = self.now if at is None else at
        self.extend(cycle + 1)
        self.starts[cycle] = (result_bit, set_index, window, tag)
        return cycle

    # -------------------------------------------------------------------------
    # File
    # -------------------------------------------------------------------------

    def event_lines(self, cycle):
        lines = []
        if cycle in self.starts:
            bit, set_index, window, tag = self.starts[cycle]
            lines.append(f"s {bit:x} {set_index:x} {window:x} {tag:x}")
        if cycle in self.regs:
            write, addr, wdata = self.regs[cycle]
            lines.append(f"r {write:x} {addr:x} {wdata:x}")
        if cycle in self.mems:
            write, rmw, line, wdata = self.mems[cycle]
            lines.append(f"m {write:x} {rmw:x} {line:x} {wdata:x}")
        return lines

    def save(self, path):
        adc = (self.adc & 0xFFFF).tolist()
        rst_n = self.rst_n.tolist()
        oor = self.oor.tolist()
        clear = self.clear.tolist()
        events = set(self.starts) | set(self.regs) | set(self.mems)
        lines = []
        for cycle in range(self.size):
            if cycle in events:
                lines.extend(self.event_lines(cycle))
            lines.append(
                f"c {rst_n[cycle]:x} {adc[cycle][0]:x} {adc[cycle][1]:x} "
                f"{oor[cycle]:x} {clear[cycle]:x}"
            )
        Path(path).write_text("\n".join(lines) + "\n")


# =============================================================================
# Bench
# =============================================================================


class Trace:
    def __init__(self):
        self.status = {}
        self.results = {}
        self.acks = {}
        self.responses = {}
        self.errors = {}
        self.cycles = None


def coverage_args(name):
    """Name a coverage file of its own for this run when coverage is collected."""
    directory = os.environ.get("KQ_COVERAGE_DIR")
    if not directory:
        return []
    return [f"+verilator+coverage+file+{directory}/{name}.{uuid.uuid4().hex}.dat"]


def run_bench(bench, stim_path, trace_path, seed):
    command = [
        str(bench),
        f"+stim={stim_path}",
        f"+trace={trace_path}",
        "+verilator+rand+reset+2",
        f"+verilator+seed+{seed}",
        *coverage_args("kq_ro_demod_tb"),
    ]
    done = subprocess.run(command, capture_output=True, text=True)
    log = done.stdout + done.stderr
    return done.returncode, log


def read_trace(path):
    trace = Trace()
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        kind, cycle = fields[0], int(fields[1])
        if kind == "s":
            trace.status[cycle] = int(fields[2], 16)
        elif kind == "r":
            bit, value, invalid, tag, sum_i, sum_q = (int(f) for f in fields[2:8])
            trace.results[cycle] = (bit, value, invalid, tag, sum_i, sum_q)
        elif kind == "k":
            trace.acks[cycle] = (int(fields[2]), int(fields[3]), int(fields[4], 16))
        elif kind == "m":
            trace.responses[cycle] = (int(fields[2]), int(fields[3]), int(fields[4], 16))
        elif kind == "e":
            trace.errors[cycle] = (int(fields[2]), int(fields[3]))
        elif kind == "x":
            trace.cycles = cycle
    return trace


# =============================================================================
# Compare
# =============================================================================


def status_per_cycle(trace):
    values = np.zeros(trace.cycles, dtype=np.int64)
    changes = sorted(trace.status.items())
    for index, (cycle, value) in enumerate(changes):
        stop = changes[index + 1][0] if index + 1 < len(changes) else trace.cycles
        values[cycle:stop] = value
    return values


STATUS_NAMES = ("busy_next", "update_mode", "window in_reset", "window_open", "in_reset")


def compare(reference, trace, limit=12):
    """Return a list of short mismatch descriptions."""
    problems = []
    first = reference.first

    def note(text):
        if len(problems) < limit:
            problems.append(text)

    if trace.cycles is None:
        return ["trace ends early"]

    # Results
    for cycle in sorted(set(reference.results) | set(trace.results)):
        expected = reference.results.get(cycle)
        seen = trace.results.get(cycle)
        if expected is None:
            note(f"cycle {cycle}: unexpected result {seen}")
            continue
        if seen is None:
            note(f"cycle {cycle}: missing result, expected {expected}")
            continue
        bit, value, invalid, tag, sum_i, sum_q = expected
        check = [bit, value, invalid, tag]
        got = list(seen[:4])
        if sum_i is not None:
            check += [sum_i, sum_q]
            got += list(seen[4:])
        if check != got:
            note(
                f"cycle {cycle}: result (bit, value, invalid, tag[, sum_i, sum_q]) "
                f"expected {tuple(check)}, seen {tuple(got)}"
            )

    # Register answers
    for cycle in sorted(set(reference.acks) | set(trace.acks)):
        expected = reference.acks.get(cycle)
        seen = trace.acks.get(cycle)
        if expected is None or seen is None:
            note(f"cycle {cycle}: register ack expected {expected}, seen {seen}")
            continue
        error, code, rdata = expected
        if seen[0] != error or (error and seen[1] != code):
            note(f"cycle {cycle}: register ack (error, code) expected {(error, code)}, seen {seen[:2]}")
        elif rdata is not None and seen[2] != rdata:
            note(f"cycle {cycle}: register read expected {rdata:#x}, seen {seen[2]:#x}")

    # Weight memory answers
    for cycle in sorted(set(reference.responses) | set(trace.responses)):
        expected = reference.responses.get(cycle)
        seen = trace.responses.get(cycle)
        if expected is None or seen is None:
            note(f"cycle {cycle}: weight response expected {expected}, seen {seen}")
            continue
        if seen[:2] != expected[:2]:
            note(f"cycle {cycle}: weight response (error, reset) expected {expected[:2]}, seen {seen[:2]}")
        elif expected[2] is not None and seen[2] != expected[2]:
            note(f"cycle {cycle}: weight read data mismatch")

    # Error events
    for cycle in sorted(set(reference.errors) | set(trace.errors)):
        if reference.errors.get(cycle) != trace.errors.get(cycle):
            note(
                f"cycle {cycle}: error event expected {reference.errors.get(cycle)}, "
                f"seen {trace.errors.get(cycle)}"
            )

    # Status
    mask = reference.status_mask(trace.cycles)
    seen = status_per_cycle(trace) & mask
    expected = reference.status(trace.cycles) & mask
    wrong = np.flatnonzero(seen[first:] != expected[first:])
    for offset in wrong[:4].tolist():
        cycle = first + offset
        diff = int(seen[cycle] ^ expected[cycle])
        names = ", ".join(STATUS_NAMES[b] for b in range(5) if diff >> b & 1)
        note(f"cycle {cycle}: status {names} expected {expected[cycle]:05b}, seen {seen[cycle]:05b}")
    return problems
