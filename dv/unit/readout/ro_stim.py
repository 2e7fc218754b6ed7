# =============================================================================
# ro_stim.py : shot sequencer and synthetic ADC traces
# =============================================================================

import math

import numpy as np

import ro_model as model
from ro_bench import INPUT_INDEX, REG_SPACING, Stimulus

ADC_LIMIT = 32000
TWO_PI = 2 * math.pi


def rotation_word(angle):
    c = int(round(32767 * math.cos(angle)))
    s = int(round(32767 * math.sin(angle)))
    return (c & 0xFFFF) | ((s & 0xFFFF) << 16)


def shift_word(input_shift, output_shift):
    return input_shift | (output_shift << 8)


def charge_word(length_log2, polarity, dwell):
    return length_log2 | (polarity << 8) | (dwell << 16)


class Shot:
    def __init__(self, start, first, last, set_index, length):
        self.start = start
        self.first = first
        self.last = last
        self.set_index = set_index
        self.length = length

    @property
    def cycles(self):
        return np.arange(self.first, self.last + 1)


class Sequencer:
    """Places legal register, memory and window traffic, keeping its own copy
    of the settings, the weights and the readout NCO phase for the traces."""

    def __init__(self, rng, noise=300, input_index=INPUT_INDEX):
        self.rng = rng
        self.sc = Stimulus(rng, noise, input_index)
        self.mode = 0
        self.ro_delay = model.MIN_RO_DELAY
        self.rinc = 0
        self.clear_cycle = None
        self.sets = [model.SetConfig() for _ in range(model.NUM_SETS)]
        self.weights = np.zeros(model.WEIGHT_DEPTH, dtype=np.int64)
        self.busy_until = -1
        self.quiet_from = 0
        self.tag = 0

    def wait(self, cycles):
        self.sc.wait(cycles)

    def idle(self):
        """Move the cursor to the first cycle with no window."""
        if self.sc.now <= self.busy_until:
            self.sc.wait(self.busy_until + 1 - self.sc.now)

    # -------------------------------------------------------------------------
    # Settings
    # -------------------------------------------------------------------------

    def set_reg(self, offset, value):
        self.idle()
        self.sc.write(offset, value)
        self.quiet_from = max(self.quiet_from, self.sc.now)
        if offset == model.MODE:
            self.mode = value & 1
        elif offset == model.RO_DELAY:
            self.ro_delay = value & 0xFFFF
        elif offset == model.NCO_FREQ:
            self.rinc = value & model.MASK32
        elif offset >= model.SET_BASE:
            set_index = (offset - model.SET_BASE) // model.SET_SPAN
            field = (offset - model.SET_BASE) % model.SET_SPAN
            self.sets[set_index].words[field] = value & model.SET_MASKS[field]

    def set_field(self, set_index, field, value):
        self.set_reg(model.set_offset(set_index, field), value)

    def set_mode(self, mode, update=0):
        self.set_reg(model.MODE, mode | (update << 1))

    def clear_nco(self):
        self.idle()
        self.clear_cycle = self.sc.pulse_clear()
        self.sc.wait(1)

    def set_frequency(self, rinc):
        self.set_reg(model.NCO_FREQ, rinc)
        self.clear_nco()

    def load_weights(self, table):
        """Write the whole table in host-update mode, one line per cycle."""
        self.set_mode(self.mode, update=1)
        for line in range(model.WEIGHT_LINES):
            self.write_line(line, table[line * 16 : (line + 1) * 16])
        self.weights[:] = table
        self.sc.wait(2)

    def write_line(self, line, words):
        self.sc.mem(1, line, pack_line(words))

    # -------------------------------------------------------------------------
    # Windows
    # -------------------------------------------------------------------------

    def phases(self, cycles):
        if self.clear_cycle is None:
            raise model.StimulusError("tone before the first readout NCO clear")
        racc = (2 * self.rinc * (cycles - self.clear_cycle - 1)) & model.MASK32
        return np.stack((racc, (racc + self.rinc) & model.MASK32), axis=1)

    def plan(self, set_index, length, lead=0):
        """Reserve a window after lead cycles of setup and return its shot."""
        self.idle()
        start = max(self.sc.now + lead * REG_SPACING, self.quiet_from)
        first = start + self.ro_delay
        last = first + length - 1
        self.sc.extend(last + 3)
        return Shot(start, first, last, set_index, length)

    def fire(self, shot, result_bit=None, tag=None):
        """Start the planned window; the cursor moves to the cycle after."""
        if self.sc.now > shot.start:
            raise model.StimulusError("setup overran the planned start")
        bit = int(self.rng.integers(0, 32)) if result_bit is None else result_bit
        self.tag = (self.tag + 1) % 16 if tag is None else tag
        self.sc.start(bit, shot.set_index, shot.length, self.tag, at=shot.start)
        self.sc.now = shot.start + 1
        self.sc.extend(self.sc.now + 1)
        self.busy_until = shot.last
        return shot

    def samples(self, shot):
        return self.sc.adc[shot.first : shot.last + 1].reshape(-1)

    def rotated_sum(self, shot):
        """Rotated sum u of a reflectometry shot as painted."""
        config = self.sets[shot.set_index]
        count = 2 * shot.length
        weights = model.window_weights(self.weights, config.weight_base, count)
        phases = self.phases(shot.cycles).reshape(-1)
        sum_i, sum_q, _ = model.reflect_sums(self.samples(shot), weights, phases, config.input_shift)
        c = model.signed(config.rotation, 16)
        s = model.signed(config.rotation >> 16, 16)
        return sum_i * c - sum_q * s

    # -------------------------------------------------------------------------
    # Traces
    # -------------------------------------------------------------------------

    def paint_tone(self, shot, amplitude, angle, noise):
        cycles = shot.cycles
        phase = self.phases(cycles) * (TWO_PI / 2**32)
        tone = amplitude * np.cos(phase + angle)
        tone += self.rng.normal(0, noise, tone.shape)
        self.sc.adc[cycles] = np.clip(np.rint(tone), -ADC_LIMIT, ADC_LIMIT).astype(np.int64)

    def paint_charge(self, shot, baseline, blips, noise):
        """Baseline with blips given as (first sample, samples, level)."""
        count = 2 * shot.length
        trace = np.full(count, float(baseline))
        for first, samples, level in blips:
            trace[max(first, 0) : max(first + samples, 0)] = level
        trace += self.rng.normal(0, noise, count)
        values = np.clip(np.rint(trace), -ADC_LIMIT, ADC_LIMIT).astype(np.int64)
        self.sc.adc[shot.first : shot.last + 1] = values.reshape(-1, 2)


def pack_line(words):
    data = 0
    for lane, word in enumerate(words):
        data |= (int(word) & 0xFFFF) << (16 * lane)
    return data
