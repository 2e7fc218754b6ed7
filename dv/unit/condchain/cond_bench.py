# =============================================================================
# cond_bench.py : stimulus writer, bench runner and trace reader
# =============================================================================

import os
import subprocess
import uuid
from pathlib import Path

import numpy as np

LANES      = 4
SAMPLE_MIN = -32768
SAMPLE_MAX = 32767

# Cycles from a word at the input to the DAC ports (skew 0) and to its clip count
DAC_DELAY  = 10
CLIP_DELAY = 8

# Longest path a masked gap must cover: the DAC delay plus a full skew ring
DRAIN_CYCLES = DAC_DELAY + 64 + 6
RESET_CYCLES = 4


# =============================================================================
# Coefficients
# =============================================================================

# name, width, reset value. The IIR decays are unsigned, every other value signed.
COEFFICIENTS = (
    [
        ("m11", 16, 0x4000),
        ("m12", 16, 0),
        ("m21", 16, 0),
        ("m22", 16, 0x4000),
        ("offset_i", 16, 0),
        ("offset_q", 16, 0),
    ]
    + [(f"fir_i{tap}", 16, 0x4000 if tap == 0 else 0) for tap in range(16)]
    + [(f"fir_q{tap}", 16, 0x4000 if tap == 0 else 0) for tap in range(16)]
    + [(f"iir_d1_{p}", 22, 0) for p in range(4)]
    + [(f"iir_b1_{m}", 30, 0) for m in range(4)]
    + [(f"iir_d2_{p}", 22, 0) for p in range(4)]
    + [(f"iir_b2_{m}", 30, 0) for m in range(4)]
)
UNSIGNED = {name for name, _, _ in COEFFICIENTS if name.startswith("iir_d")}

COEF_INDEX = {name: index for index, (name, _, _) in enumerate(COEFFICIENTS)}
COEF_WIDTH = np.array([width for _, width, _ in COEFFICIENTS], dtype=np.int64)
COEF_RESET = np.array([value for _, _, value in COEFFICIENTS], dtype=np.int64)
COEF_COUNT = len(COEFFICIENTS)


def coverage_args(name):
    """Name a coverage file of its own for this run when coverage is collected."""
    directory = os.environ.get("KQ_COVERAGE_DIR")
    if not directory:
        return []
    return [f"+verilator+coverage+file+{directory}/{name}.{uuid.uuid4().hex}.dat"]


def coef_range(name):
    width = int(COEF_WIDTH[COEF_INDEX[name]])
    if name in UNSIGNED:
        return 0, (1 << width) - 1
    return -(1 << (width - 1)), (1 << (width - 1)) - 1


def fir_names(lane):
    return [f"fir_{lane}{tap}" for tap in range(16)]


def iir_names(section):
    return [f"iir_d{section}_{p}" for p in range(4)], [f"iir_b{section}_{m}" for m in range(4)]


# =============================================================================
# Stimulus
# =============================================================================


class Stimulus:
    """Inputs of the bench, one row per cycle, with coefficients held per cycle."""

    def __init__(self):
        self.rows = []
        self.coef = COEF_RESET.copy()
        self.coef_rows = []
        self.dc_mode = 0
        self.skew = 0
        self.cycle(np.zeros(LANES), np.zeros(LANES), zero=1, reset=1, repeat=RESET_CYCLES)

    @property
    def size(self):
        return len(self.rows)

    def set(self, name, value):
        low, high = coef_range(name)
        value = int(value)
        if not low <= value <= high:
            raise ValueError(f"{name} = {value} out of range")
        self.coef[COEF_INDEX[name]] = value

    def set_many(self, values):
        for name, value in values.items():
            self.set(name, value)

    def cycle(self, i, q, zero=0, reset=0, repeat=1):
        i = [int(v) for v in i]
        q = [int(v) for v in q]
        for value in i + q:
            if not SAMPLE_MIN <= value <= SAMPLE_MAX:
                raise ValueError(f"sample {value} out of range")
        for _ in range(repeat):
            self.rows.append([int(reset), int(zero), self.dc_mode, self.skew] + i + q)
            self.coef_rows.append(self.coef.copy())

    def words(self, i_words, q_words, zero=None):
        zero = np.zeros(len(i_words), dtype=np.int64) if zero is None else zero
        for index in range(len(i_words)):
            self.cycle(i_words[index], q_words[index], zero=zero[index])

    def gap(self, cycles=DRAIN_CYCLES):
        self.cycle(np.zeros(LANES), np.zeros(LANES), zero=1, repeat=cycles)

    def reset(self, cycles):
        self.cycle(np.zeros(LANES), np.zeros(LANES), zero=1, reset=1, repeat=cycles)

    def arrays(self):
        rows = np.array(self.rows, dtype=np.int64)
        return {
            "reset": rows[:, 0].astype(bool),
            "zero": rows[:, 1].astype(bool),
            "dc_mode": rows[:, 2].astype(bool),
            "skew": rows[:, 3],
            "i": rows[:, 4 : 4 + LANES],
            "q": rows[:, 4 + LANES : 4 + 2 * LANES],
            "coef": np.array(self.coef_rows, dtype=np.int64),
        }

    def save(self, path):
        lines = []
        previous = COEF_RESET.copy()
        for index, row in enumerate(self.rows):
            coef = self.coef_rows[index]
            for changed in np.flatnonzero(coef != previous).tolist():
                mask = (1 << int(COEF_WIDTH[changed])) - 1
                lines.append(f"c {changed} {int(coef[changed]) & mask:x}")
            previous = coef
            fields = [f"{value & 0xFFFF:x}" for value in row[4:]]
            lines.append(f"s {row[0]} {row[1]} {row[2]} {row[3]:x} " + " ".join(fields))
        Path(path).write_text("\n".join(lines) + "\n")


# =============================================================================
# Bench
# =============================================================================


def signed16(values):
    values = np.asarray(values, dtype=np.int64)
    return np.where(values >= 0x8000, values - 0x10000, values)


def run_bench(bench, stim, work, name, seed):
    """Play the stimulus and return (dac_i, dac_q, clip_i, clip_q, log) per cycle."""
    work = Path(work)
    work.mkdir(parents=True, exist_ok=True)
    stim_path = work / f"{name}.stim"
    trace_path = work / f"{name}.trace"
    stim.save(stim_path)
    if trace_path.exists():
        trace_path.unlink()
    command = [
        str(bench),
        f"+stim={stim_path}",
        f"+trace={trace_path}",
        "+verilator+rand+reset+2",
        f"+verilator+seed+{seed}",
        *coverage_args("kq_condchain_tb"),
    ]
    done = subprocess.run(command, capture_output=True, text=True)
    log = done.stdout + done.stderr
    if done.returncode != 0 or not trace_path.exists():
        raise RuntimeError(f"bench exit status {done.returncode}\n{log}")
    if "Assertion failed" in log or "%Error" in log:
        raise RuntimeError(f"assertion in the bench\n{log}")
    table = np.loadtxt(trace_path, dtype=str, ndmin=2)
    if table.shape != (stim.size, 2 * LANES + 2):
        raise RuntimeError(f"trace holds {table.shape}, expected {stim.size} rows")
    values = np.vectorize(lambda text: int(text, 16))(table).astype(np.int64)
    dac_i = signed16(values[:, :LANES])
    dac_q = signed16(values[:, LANES : 2 * LANES])
    return dac_i, dac_q, values[:, 2 * LANES], values[:, 2 * LANES + 1], log
