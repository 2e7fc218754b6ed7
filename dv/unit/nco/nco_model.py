# =============================================================================
# nco_model.py : reference NCO, sine table and DAC mixing
# =============================================================================

import os
import subprocess
import uuid
from pathlib import Path

import numpy as np

# =============================================================================
# Constants
# =============================================================================

LANES          = 4
FRAMES         = 4
PHASE_MOD      = 1 << 32
FREQ_BITS      = 28
FREQ_SHIFT     = 4
PHASOR_LATENCY = 5
TAIL_CYCLES    = 8
RESET_CYCLES   = 4
PEAK           = 131071

STIM_FIELDS = ("count", "rst_n", "active", "start", "run_start", "frames_clear", "on",
               "frame", "amp", "freq_upd", "freq", "phase_upd", "phase_add", "phase",
               "env_restart")


def coverage_args(name):
    """Name a coverage file of its own for this run when coverage is collected."""
    directory = os.environ.get("KQ_COVERAGE_DIR")
    if not directory:
        return []
    return [f"+verilator+coverage+file+{directory}/{name}.{uuid.uuid4().hex}.dat"]


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat16(value):
    return np.clip(value, -32768, 32767)


# =============================================================================
# Sine table
# =============================================================================


def round_away(value):
    return (np.sign(value) * np.floor(np.abs(value) + 0.5)).astype(np.int64)


table_angle = (np.arange(256) + 0.5) * np.pi / 512
SIN_TABLE   = round_away(PEAK * np.sin(table_angle))
COS_TABLE   = round_away(PEAK * np.cos(table_angle))
SIN_SLOPE   = round_away(2 * np.pi * PEAK * np.sin(table_angle) / 128)
COS_SLOPE   = round_away(2 * np.pi * PEAK * np.cos(table_angle) / 128)


def sincos(phase):
    """Return (sin, cos) as int64 arrays for an array of 32-bit phases."""
    phase = np.asarray(phase, dtype=np.int64)
    quadrant = (phase >> 30) & 3
    index = (phase >> 22) & 255
    residual = ((phase >> 11) & 2047) - 1024

    s = np.clip(SIN_TABLE[index] + rnd(COS_SLOPE[index] * residual, 14), -PEAK, PEAK)
    c = np.clip(COS_TABLE[index] - rnd(SIN_SLOPE[index] * residual, 14), -PEAK, PEAK)

    sine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [s, c, -s], -c)
    cosine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c, -s, -c], s)
    return sine, cosine


def mix(magnitude, sine, cosine):
    """DAC samples of an RF pulse with scaled amplitude m."""
    return sat16(rnd(magnitude * cosine, 17)), sat16(rnd(magnitude * sine, 17))


# =============================================================================
# Frames
# =============================================================================


class Frames:
    """Accumulator, increment and offset of every frame of one channel."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.acc = [0] * FRAMES
        self.inc = [0] * FRAMES
        self.off = [0] * FRAMES

    def step(self, word):
        """Apply one cycle's control word and return its four sample phases."""
        frame = word["frame"]
        if word["frames_clear"]:
            self.clear()
        if word["freq_upd"]:
            self.inc[frame] = word["freq"] << FREQ_SHIFT
        if word["phase_upd"]:
            base = self.off[frame] if word["phase_add"] else 0
            self.off[frame] = (base + word["phase"]) % PHASE_MOD

        phases = [(self.acc[frame] + lane * self.inc[frame] + self.off[frame]) % PHASE_MOD
                  for lane in range(LANES)]

        for f in range(FRAMES):
            self.acc[f] = (self.acc[f] + LANES * self.inc[f]) % PHASE_MOD
        return phases


# =============================================================================
# Stimulus files and the simulator
# =============================================================================


def control_word(**fields):
    word = dict.fromkeys(STIM_FIELDS, 0)
    word.update(count=1, rst_n=1)
    word.update(fields)
    return word


def write_stimulus(path, words):
    with open(path, "w") as stim:
        for word in words:
            stim.write(f"{word['count']}")
            for name in STIM_FIELDS[1:]:
                value = word[name] & 0xFFFF if name == "amp" else word[name]
                stim.write(f" {value:x}")
            stim.write("\n")


def expand(words):
    """One control word per cycle, with the one-cycle flags cleared on repeats."""
    cycles = []
    for word in words:
        cycles.append(word)
        if word["count"] > 1:
            held = dict(word, start=0, run_start=0, frames_clear=0, freq_upd=0,
                        phase_upd=0, env_restart=0)
            cycles.extend([held] * (word["count"] - 1))
    return cycles


def held_frequency_program(freqs, cycles, amp=32767):
    """Reset, then one cleared run per frequency, each holding its STF."""
    words = [control_word(count=RESET_CYCLES, rst_n=0)]
    for index, freq in enumerate(freqs):
        words.append(control_word(count=cycles, active=1, start=1, run_start=1,
                                  frames_clear=1, on=1, frame=index % FRAMES, amp=amp,
                                  freq_upd=1, freq=freq, env_restart=1))
    return words


def held_frequency_phases(freq, samples):
    return (np.arange(samples, dtype=np.int64) * (freq << FREQ_SHIFT)) % PHASE_MOD


def held_frequency_capture(lanes, index, cycles):
    """Samples of run number index of a held-frequency program, in time order."""
    first = RESET_CYCLES + index * cycles + PHASOR_LATENCY
    return lanes[first:first + cycles].reshape(-1)


def simulate(bench, words, work, name, seed):
    """Play words on the bench and return its trace as (cycles, lanes) cos and sin."""
    Path(work).mkdir(parents=True, exist_ok=True)
    stim_path = Path(work) / f"{name}.stim"
    trace_path = Path(work) / f"{name}.trace"
    write_stimulus(stim_path, words)

    command = [bench, f"+stim={stim_path}", f"+trace={trace_path}",
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
               *coverage_args("kq_nco_tb")]
    result = subprocess.run(command, capture_output=True, text=True)

    # Verilator's closing report lines start with "- "
    for line in (result.stdout + result.stderr).splitlines():
        if not line.startswith("- "):
            print(line)
    if result.returncode != 0:
        raise RuntimeError(f"simulator exited with status {result.returncode}")

    trace = np.fromfile(trace_path, dtype=np.int64, sep=" ")
    cycles = sum(word["count"] for word in words) + TAIL_CYCLES
    if trace.size != cycles * 2 * LANES:
        raise RuntimeError(f"trace holds {trace.size} values, expected {cycles * 2 * LANES}")
    trace = trace.reshape(-1, LANES, 2)
    return trace[:, :, 0], trace[:, :, 1]
