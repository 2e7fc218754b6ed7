# =============================================================================
# ro_model.py : bit-exact reference of one readout input
# =============================================================================

import math

import numpy as np

# =============================================================================
# Constants
# =============================================================================

SINCOS_FULL = 131071
SUM_MAX = (1 << 47) - 1
SUM_MIN = -(1 << 47)
DISC_MAX = (1 << 31) - 1
DISC_MIN = -(1 << 31)
SAMPLE_MAX = 32767
SAMPLE_MIN = -32768
WEIGHT_DEPTH = 4096
WEIGHTS_PER_LINE = 16
WEIGHT_LINES = WEIGHT_DEPTH // WEIGHTS_PER_LINE
MASK32 = (1 << 32) - 1

NUM_SETS = 4
MIN_RO_DELAY = 4
RESULT_DELAY = 8
RESET_CYCLES = 16
SETTING_EFFECT = 1
COMMAND_EFFECT = 2
RSP_LATENCY = 2

ERR_RDO_CLEAR = 0x16
ERR_RDO_CUT = 0x17
ERR_REG_LOCKED = 0x28
ERR_REG_VALUE = 0x29

# register offsets
MODE = 0x00
RO_DELAY = 0x04
NCO_FREQ = 0x08
STATUS = 0x0C
CMD = 0x10
SET_BASE = 0x40
SET_SPAN = 0x20
ROTATION = 0x00
THRESHOLD = 0x04
SHIFT = 0x08
WEIGHT = 0x0C
CHARGE = 0x10

SET_FIELDS = (ROTATION, THRESHOLD, SHIFT, WEIGHT, CHARGE)
SET_MASKS = {
    ROTATION: 0xFFFFFFFF,
    THRESHOLD: 0xFFFFFFFF,
    SHIFT: 0x1F1F,
    WEIGHT: 0xFFF,
    CHARGE: 0xFFFF010F,
}
SET_RESET = {ROTATION: 0x7FFF, THRESHOLD: 0, SHIFT: 0, WEIGHT: 0, CHARGE: 0}


def register_base(input_index):
    return 0x2000 + 0x100 * input_index


def set_offset(set_index, field):
    return SET_BASE + SET_SPAN * set_index + field


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# =============================================================================
# Sine and cosine
# =============================================================================


def _round_away(value):
    return int(math.copysign(math.floor(abs(value) + 0.5), value))


def _sincos_table():
    sine = np.zeros(256, dtype=np.int64)
    cosine = np.zeros(256, dtype=np.int64)
    sine_slope = np.zeros(256, dtype=np.int64)
    cosine_slope = np.zeros(256, dtype=np.int64)
    for index in range(256):
        theta = (index + 0.5) * math.pi / 512
        sine[index] = _round_away(SINCOS_FULL * math.sin(theta))
        cosine[index] = _round_away(SINCOS_FULL * math.cos(theta))
        sine_slope[index] = _round_away(2 * math.pi * SINCOS_FULL * math.sin(theta) / 128)
        cosine_slope[index] = _round_away(2 * math.pi * SINCOS_FULL * math.cos(theta) / 128)
    return sine, cosine, sine_slope, cosine_slope


TABLE_S, TABLE_C, TABLE_SD, TABLE_CD = _sincos_table()


def rnd(value, shift):
    """rnd(x, n) on int64 arrays or Python ints, rnd(x, 0) = x."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sincos(phase):
    """Return (sin, cos) of 32-bit phases as int64 arrays."""
    p = np.asarray(phase, dtype=np.int64) & MASK32
    quadrant = p >> 30
    index = (p >> 22) & 255
    residual = ((p >> 11) & 2047) - 1024
    s = np.clip(TABLE_S[index] + rnd(TABLE_CD[index] * residual, 14), -SINCOS_FULL, SINCOS_FULL)
    c = np.clip(TABLE_C[index] - rnd(TABLE_SD[index] * residual, 14), -SINCOS_FULL, SINCOS_FULL)
    sine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [s, c, -s], -c)
    cosine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c, -s, -c], s)
    return sine, cosine


# =============================================================================
# Reflectometry
# =============================================================================


def saturating_sum(values):
    """Return (sum, saturated) with a clamp to signed 48 bits after every add."""
    total = np.cumsum(values)
    if len(total) == 0:
        return 0, False
    if total.max() <= SUM_MAX and total.min() >= SUM_MIN:
        return int(total[-1]), False
    acc = 0
    saturated = False
    for value in values.tolist():
        acc += value
        if acc > SUM_MAX or acc < SUM_MIN:
            acc = min(max(acc, SUM_MIN), SUM_MAX)
            saturated = True
    return acc, saturated


def reflect_sums(samples, weights, phases, input_shift):
    """Return (SI, SQ, saturated) for the samples of one window."""
    x = np.asarray(samples, dtype=np.int64)
    w = np.asarray(weights, dtype=np.int64)
    sine, cosine = sincos(phases)
    ci = rnd(w * cosine, 16)
    cq = rnd(w * -sine, 16)
    wi = rnd(x * ci, input_shift)
    wq = rnd(x * cq, input_shift)
    sum_i, sat_i = saturating_sum(wi)
    sum_q, sat_q = saturating_sum(wq)
    return sum_i, sum_q, sat_i or sat_q


def scaled(rotated, output_shift):
    """Discriminator value r of the rotated sum u, shifted with no rounding."""
    return int(rotated) >> (15 + output_shift)


def discriminate(sum_i, sum_q, rotation, output_shift, threshold):
    """Return (r, out_of_range, outcome) of the rotation and threshold."""
    c = signed(rotation, 16)
    s = signed(rotation >> 16, 16)
    u = int(sum_i) * c - int(sum_q) * s
    r = scaled(u, output_shift)
    return r, not DISC_MIN <= r <= DISC_MAX, int(r >= signed(threshold, 32))


def window_weights(table, base, count):
    index = np.minimum(base + np.arange(count), WEIGHT_DEPTH - 1)
    return table[index]


# =============================================================================
# Charge sensing
# =============================================================================


def filtered(samples, length_log2):
    """Filtered values f_n for n >= 2^k - 1, empty for a short window."""
    x = np.asarray(samples, dtype=np.int64)
    span = 1 << length_log2
    if len(x) < span:
        return np.zeros(0, dtype=np.int64)
    total = np.concatenate(([0], np.cumsum(x)))
    return (total[span:] - total[:-span]) >> length_log2


def longest_run(flags):
    best = run = 0
    for flag in flags.tolist():
        run = run + 1 if flag else 0
        best = max(best, run)
    return best


def charge_decision(samples, length_log2, threshold, polarity, dwell):
    """Return (outcome, short, longest run past the threshold)."""
    f = filtered(samples, length_log2)
    if len(samples) < (1 << length_log2):
        return 0, True, 0
    limit = signed(threshold, 32)
    past = f < limit if polarity else f > limit
    run = longest_run(past)
    return int(run >= max(dwell, 1)), False, run


# =============================================================================
# Settings
# =============================================================================


class SetConfig:
    def __init__(self, words=None):
        self.words = dict(SET_RESET) if words is None else dict(words)

    def copy(self):
        return SetConfig(self.words)

    @property
    def rotation(self):
        return self.words[ROTATION]

    @property
    def threshold(self):
        return self.words[THRESHOLD]

    @property
    def input_shift(self):
        return self.words[SHIFT] & 0x1F

    @property
    def output_shift(self):
        return (self.words[SHIFT] >> 8) & 0x1F

    @property
    def weight_base(self):
        return self.words[WEIGHT] & 0xFFF

    @property
    def length_log2(self):
        return self.words[CHARGE] & 0xF

    @property
    def polarity(self):
        return (self.words[CHARGE] >> 8) & 1

    @property
    def dwell(self):
        return self.words[CHARGE] >> 16


def shot_value(mode, config, samples, weights, phases):
    """Return (value, invalid, sum_i, sum_q) of a complete window's samples."""
    x = np.asarray(samples, dtype=np.int64)
    full_scale = bool(np.any((x == SAMPLE_MAX) | (x == SAMPLE_MIN)))
    if mode == 0:
        sum_i, sum_q, saturated = reflect_sums(x, weights, phases, config.input_shift)
        _, out_of_range, outcome = discriminate(
            sum_i, sum_q, config.rotation, config.output_shift, config.threshold
        )
        invalid = full_scale or saturated or out_of_range
        return (0 if invalid else outcome), invalid, sum_i, sum_q
    outcome, short, _ = charge_decision(
        x, config.length_log2, config.threshold, config.polarity, config.dwell
    )
    invalid = full_scale or short
    return (0 if invalid else outcome), invalid, 0, 0


# =============================================================================
# Cycle reference of the input
# =============================================================================


class StimulusError(Exception):
    """The stimulus asks for something the reference leaves undefined."""


class Window:
    def __init__(self, start, request, delay, mode, config, weights, weight_known):
        self.start = start
        self.bit, self.set_index, self.length, self.tag = request
        self.delay = delay
        self.mode = mode
        self.config = config
        self.weights = weights
        self.weight_known = weight_known
        self.last = start + delay + self.length - 1
        self.end = self.last
        self.reset_ended = False
        self.cleared = False


class Reference:
    """Expected port activity of kq_ro_demod for one stimulus.

    A setting written in a request cycle holds its new value from the next
    cycle, and the readout reset command acts two cycles after its request.
    """

    def __init__(self, stimulus, input_index):
        self.stim = stimulus
        self.input_index = input_index
        self.base = register_base(input_index)
        self.cycles = len(stimulus.rst_n)
        low = np.flatnonzero(stimulus.rst_n == 0)
        self.first = int(low[-1]) + 1 if len(low) else 0

        self.mode = 0
        self.update = 0
        self.ro_delay = MIN_RO_DELAY
        self.nco_freq = 0
        self.sets = [SetConfig() for _ in range(NUM_SETS)]
        self.weights = np.zeros(WEIGHT_DEPTH, dtype=np.int64)
        self.weight_known = np.zeros(WEIGHT_DEPTH, dtype=bool)
        self.weights_shared = False

        self.windows = []
        self.update_changes = [(0, 0)]
        self.freq_changes = [(0, 0)]
        self.resets = []
        self.setting_writes = []
        self.rmw_line = None
        self.rmw_read = None
        self.drains = []
        self.clears = []

        self.results = {}
        self.acks = {}
        self.responses = {}
        self.errors = {}

    # -------------------------------------------------------------------------
    # State in a cycle
    # -------------------------------------------------------------------------

    def update_at(self, cycle):
        value = 0
        for effect, level in self.update_changes:
            if effect <= cycle:
                value = level
        return value

    def in_reset_at(self, cycle):
        return any(first <= cycle <= last for first, last in self.resets)

    def busy_at(self, cycle):
        return any(w.start <= cycle <= w.end for w in self.windows[-2:])

    # -------------------------------------------------------------------------
    # Events
    # -------------------------------------------------------------------------

    def run(self):
        stim = self.stim
        cycles = sorted(
            set(stim.starts)
            | set(stim.regs)
            | set(stim.mems)
            | set(np.flatnonzero(stim.clear).tolist())
        )
        for cycle in cycles:
            if cycle < self.first:
                raise StimulusError(f"event in reset at cycle {cycle}")
            if cycle in stim.starts:
                self.start(cycle, stim.starts[cycle])
            if cycle in stim.regs:
                self.register(cycle, *stim.regs[cycle])
            if cycle in stim.mems:
                self.memory(cycle, *stim.mems[cycle])
            if stim.clear[cycle]:
                self.clear(cycle)
        self.racc, self.rinc, self.phase_known = self.nco()
        for window in self.windows:
            self.clear_hits(window)
            self.result(window)
        return self

    def start(self, cycle, request):
        if self.busy_at(cycle):
            raise StimulusError(f"start at {cycle} while busy")
        if self.update_at(cycle) or self.in_reset_at(cycle):
            raise StimulusError(f"start at {cycle} in update mode or reset")
        if any(cycle - COMMAND_EFFECT <= write <= cycle for write in self.setting_writes[-4:]):
            raise StimulusError(f"start at {cycle} right after a setting write")
        if request[2] == 0:
            raise StimulusError(f"zero window at {cycle}")
        config = self.sets[request[1]].copy()
        window = Window(
            cycle, request, self.ro_delay, self.mode, config, self.weights, self.weight_known
        )
        self.weights_shared = True
        for first, _ in self.resets:
            if window.start <= first <= window.end:
                self.end_by_reset(window, first)
        self.windows.append(window)

    def end_by_reset(self, window, first):
        # The window ends in the first reset cycle and is logged in the next.
        window.end = first
        window.reset_ended = True
        self.errors[first + 1] = (ERR_RDO_CUT, window.bit)

    def decode(self, offset):
        if offset in (MODE, RO_DELAY, NCO_FREQ, STATUS, CMD):
            return offset, None
        if SET_BASE <= offset < SET_BASE + NUM_SETS * SET_SPAN:
            field = (offset - SET_BASE) % SET_SPAN
            if field in SET_FIELDS:
                return field, (offset - SET_BASE) // SET_SPAN
        return None, None

    def register(self, cycle, write, addr, wdata):
        offset = addr - self.base
        if not 0 <= offset < 0x100:
            raise StimulusError(f"register request outside the window at {cycle}")
        if self.in_reset_at(cycle):
            raise StimulusError(f"register request in readout reset at {cycle}")
        field, set_index = self.decode(offset)
        if field is None:
            return
        answer = cycle + 1
        if not write:
            self.acks[answer] = (0, 0, self.read(cycle, field, set_index))
            return
        setting = set_index is not None or field not in (STATUS, CMD)
        if setting and self.busy_at(cycle):
            self.acks[answer] = (1, ERR_REG_LOCKED, None)
            return
        if set_index is None and field == RO_DELAY and (wdata & 0xFFFF) < MIN_RO_DELAY:
            self.acks[answer] = (1, ERR_REG_VALUE, None)
            return
        if set_index is not None and field == SHIFT and (wdata & 0x1F) > 16:
            self.acks[answer] = (1, ERR_REG_VALUE, None)
            return
        if set_index is not None and field == CHARGE and (wdata & 0xF) > 8:
            self.acks[answer] = (1, ERR_REG_VALUE, None)
            return
        self.acks[answer] = (0, 0, None)
        if setting:
            self.setting_writes.append(cycle)
        if set_index is not None:
            self.sets[set_index].words[field] = wdata & SET_MASKS[field]
        elif field == MODE:
            self.mode = wdata & 1
            update = (wdata >> 1) & 1
            if update != self.update:
                self.update = update
                self.update_changes.append((cycle + SETTING_EFFECT, update))
        elif field == RO_DELAY:
            self.ro_delay = wdata & 0xFFFF
        elif field == NCO_FREQ:
            self.nco_freq = wdata
            self.freq_changes.append((cycle + SETTING_EFFECT, wdata))
        elif field == CMD and wdata & 1:
            first = cycle + COMMAND_EFFECT
            self.resets.append((first, first + RESET_CYCLES - 1))
            for window in self.windows[-2:]:
                if window.start <= first <= window.end:
                    self.end_by_reset(window, first)

    def read(self, cycle, field, set_index):
        if set_index is not None:
            return self.sets[set_index].words[field]
        if field == MODE:
            return self.mode | (self.update << 1)
        if field == RO_DELAY:
            return self.ro_delay
        if field == NCO_FREQ:
            return self.nco_freq
        if field == STATUS:
            return (
                int(self.busy_at(cycle))
                | (self.update_at(cycle) << 1)
                | (int(self.in_reset_at(cycle)) << 2)
            )
        return 0

    def memory(self, cycle, write, rmw, line, wdata):
        answer = cycle + RSP_LATENCY
        if line >= WEIGHT_LINES:
            raise StimulusError(f"weight line {line} at {cycle}")
        rows = slice(line * WEIGHTS_PER_LINE, (line + 1) * WEIGHTS_PER_LINE)
        if self.in_reset_at(cycle):
            self.responses[answer] = (1, 1, None)
            if rmw:
                self.rmw_line = None
            return
        if write:
            drain = rmw and self.rmw_line == line
            if drain:
                self.drains.append((self.rmw_read, cycle))
            if rmw:
                self.rmw_line = None
            if self.update_at(cycle) or drain:
                if self.weights_shared:
                    self.weights = self.weights.copy()
                    self.weight_known = self.weight_known.copy()
                    self.weights_shared = False
                words = [
                    signed(wdata >> (16 * lane), 16) for lane in range(WEIGHTS_PER_LINE)
                ]
                self.weights[rows] = words
                self.weight_known[rows] = True
                self.responses[answer] = (0, 0, None)
            else:
                self.responses[answer] = (1, 0, None)
            return
        if not self.update_at(cycle):
            raise StimulusError(f"weight read outside host-update mode at {cycle}")
        if not self.weight_known[rows].all():
            raise StimulusError(f"read of unwritten weight line {line} at {cycle}")
        data = 0
        for lane, word in enumerate(self.weights[rows].tolist()):
            data |= (word & 0xFFFF) << (16 * lane)
        self.responses[answer] = (0, 0, data)
        self.rmw_line = line if rmw else None
        self.rmw_read = cycle

    def clear(self, cycle):
        if self.in_reset_at(cycle) or self.in_reset_at(cycle + 1):
            raise StimulusError(f"NCO clear in readout reset at {cycle}")
        self.clears.append(cycle)

    def clear_hits(self, window):
        # The clear acts in the cycle after its pulse. A window accepted in
        # that same cycle opens on the cleared phase and is left valid.
        # A window that a reset ends in that cycle is logged only as a cut.
        for cycle in self.clears:
            if window.reset_ended and window.end == cycle + 1:
                continue
            if window.start < cycle + 1 <= window.end:
                window.cleared = True
                self.errors[cycle + 2] = (ERR_RDO_CLEAR, self.input_index)

    # -------------------------------------------------------------------------
    # Readout NCO and results
    # -------------------------------------------------------------------------

    def nco(self):
        """Return racc and rinc per cycle and where racc is known."""
        n = self.cycles
        rinc = np.zeros(n, dtype=np.uint64)
        for effect, value in self.freq_changes:
            rinc[min(effect, n) :] = value
        step = (rinc * np.uint64(2)) & np.uint64(MASK32)
        before = np.concatenate(([0], np.cumsum(step, dtype=np.uint64)[:-1])).astype(np.uint64)
        origin = np.full(n, -1, dtype=np.int64)
        for cycle in np.flatnonzero(self.stim.clear).tolist():
            if cycle + 1 < n:
                origin[cycle + 1] = cycle + 1
        origin = np.maximum.accumulate(origin)
        lost = np.full(n, -1, dtype=np.int64)
        for first, _ in self.resets:
            if first < n:
                lost[first] = first
        lost = np.maximum.accumulate(lost)
        known = (origin >= 0) & (origin > lost)
        racc = (before - before[np.maximum(origin, 0)]) & np.uint64(MASK32)
        return racc.astype(np.int64), rinc.astype(np.int64), known

    def result(self, window):
        due = window.end + RESULT_DELAY
        if window.reset_ended:
            self.results[due] = (window.bit, 0, 1, window.tag, None, None)
            return
        cycles = np.arange(window.start + window.delay, window.last + 1)
        if len(cycles) and cycles[-1] >= self.cycles:
            raise StimulusError(f"window of {window.start} runs past the stimulus")
        samples = self.stim.adc[cycles].reshape(-1)
        count = len(samples)
        invalid_port = bool(self.stim.oor[cycles].any()) or window.cleared
        if window.mode == 0:
            if not self.phase_known[cycles].all():
                raise StimulusError(f"window of {window.start} with unknown NCO phase")
            racc = self.racc[cycles]
            phases = np.stack((racc, racc + self.rinc[cycles]), axis=1).reshape(-1)
            index = np.minimum(window.config.weight_base + np.arange(count), WEIGHT_DEPTH - 1)
            if not window.weight_known[index].all():
                raise StimulusError(f"window of {window.start} uses unwritten weights")
            weights = window.weights[index]
        else:
            phases = weights = None
        value, invalid, sum_i, sum_q = shot_value(
            window.mode, window.config, samples, weights, phases
        )
        invalid = invalid or invalid_port
        if window.cleared:
            sum_i = sum_q = None
        self.results[due] = (
            window.bit,
            0 if invalid else value,
            int(invalid),
            window.tag,
            sum_i,
            sum_q,
        )

    def status_mask(self, cycles):
        """Status bits that are compared in each cycle.

        Update mode may stay exposed while a read-modify-write drains after the
        mode was left, so that bit is not compared between its two halves.
        """
        mask = np.full(cycles, 0b11111, dtype=np.int64)
        for first, last in self.drains:
            mask[first : last + 1] &= ~0b00010
        return mask

    def status(self, cycles):
        """Expected status bits per cycle, as recorded by the bench."""
        busy = np.zeros(cycles + 1, dtype=np.int64)
        busy_next = np.zeros(cycles + 1, dtype=np.int64)
        for window in self.windows:
            busy[window.start : window.end + 1] = 1
            busy_next[window.start : window.end] = 1
        reset = np.zeros(cycles + 2, dtype=np.int64)
        for first, last in self.resets:
            reset[first : last + 1] = 1
        update = np.zeros(cycles + 2, dtype=np.int64)
        for effect, level in self.update_changes:
            update[effect:] = level
        return (
            busy_next[:cycles]
            | (update[1 : cycles + 1] << 1)
            | (reset[1 : cycles + 1] << 2)
            | (busy[:cycles] << 3)
            | (reset[:cycles] << 4)
        )
