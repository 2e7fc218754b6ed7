# =============================================================================
# cond_model.py : bit-exact reference of the conditioning chain
# =============================================================================

import numpy as np

from cond_bench import CLIP_DELAY, COEF_INDEX, DAC_DELAY, LANES, fir_names, iir_names

TAPS       = 16
X1_BITS    = 19
X2_BITS    = 20
STATE_BITS = 56
STATE_FRAC = 32
CUT_SHIFT  = 27
QMC_SHIFT  = 14
FIR_SHIFT  = 14

# Each block samples its coefficients once per word, this many cycles after
# the word is at the input. A live change therefore reaches the matrix two
# cycles before the FIR and five before the IIR.
COEF_DELAY = {
    "qmc": 0,
    "fir": 2,
    "iir": 5,
}


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def saturate(value, bits):
    return np.clip(value, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def latest_reset(reset):
    """Index of the latest reset cycle at or before each cycle, -1 if none."""
    index = np.where(reset, np.arange(len(reset)), -1)
    return np.maximum.accumulate(index)


class Coefficients:
    """Coefficient value used by every word, by step."""

    def __init__(self, coef, delay):
        self.coef = coef
        self.delay = delay
        self.size = len(coef)

    def __call__(self, names, step):
        rows = np.minimum(np.arange(self.size) + self.delay[step], self.size - 1)
        if isinstance(names, str):
            return self.coef[rows, COEF_INDEX[names]]
        return self.coef[rows][:, [COEF_INDEX[name] for name in names]]


# =============================================================================
# Chain
# =============================================================================


def quadrature(inputs, coef, masked):
    i = inputs["i"]
    q = inputs["q"]
    dc = inputs["dc_mode"][:, None]

    rf_i = rnd(coef("m11", "qmc")[:, None] * i + coef("m12", "qmc")[:, None] * q, QMC_SHIFT)
    rf_q = rnd(coef("m21", "qmc")[:, None] * i + coef("m22", "qmc")[:, None] * q, QMC_SHIFT)
    x1_i = np.where(dc, i, rf_i) + coef("offset_i", "qmc")[:, None]
    x1_q = np.where(dc, 0, rf_q + coef("offset_q", "qmc")[:, None])

    limit = 1 << (X1_BITS - 1)
    if np.any(np.abs(x1_i) > limit) or np.any(np.abs(x1_q) > limit):
        raise ValueError("matrix output outside the signed 19-bit range")

    # Masked words feed zeros into the FIR history
    x1_i = np.where(masked[:, None], 0, x1_i)
    x1_q = np.where(masked[:, None], 0, x1_q)
    return x1_i, x1_q


def fir(x1, taps):
    """x1 and the result are words x lanes, taps is words x 16."""
    samples = x1.reshape(-1)
    padded = np.concatenate((np.zeros(TAPS - 1, dtype=np.int64), samples))
    history = np.lib.stride_tricks.sliding_window_view(padded, TAPS)[:, ::-1]
    per_sample = np.repeat(taps, LANES, axis=0)
    total = np.einsum("nj,nj->n", history, per_sample)
    full = rnd(total, FIR_SHIFT).reshape(-1, LANES)
    x2 = saturate(full, X2_BITS)
    return x2, x2 != full


def feed_forward(x2, b_coef):
    """Exact sum of B[p - j] * x_j over j <= p for every word and p."""
    terms = np.zeros_like(x2)
    for p in range(LANES):
        for j in range(p + 1):
            terms[:, p] += b_coef[:, p - j] * x2[:, j]
    return terms


def iir(x2, inputs, coef, masked):
    """Both look-ahead sections on the I lane of DC words."""
    active = inputs["dc_mode"] & ~masked
    total = np.zeros_like(x2)
    clamps = 0
    for section in (1, 2):
        d_names, b_names = iir_names(section)
        d_list = coef(d_names, "iir").tolist()
        terms_list = feed_forward(x2, coef(b_names, "iir")).tolist()
        out = np.zeros_like(x2)
        state = 0
        previous = -2
        for word in np.flatnonzero(active).tolist():
            if word != previous + 1:
                state = 0
            previous = word
            multiplicand = 2 * (state >> CUT_SHIFT) + 1
            row = []
            for p in range(LANES):
                full = state - d_list[word][p] * multiplicand + terms_list[word][p]
                value = min(max(full, -(1 << (STATE_BITS - 1))), (1 << (STATE_BITS - 1)) - 1)
                clamps += value != full
                row.append(value)
            out[word] = row
            state = row[-1]
        total += out
    return x2 + rnd(total, STATE_FRAC), clamps


def run(inputs, delay=None):
    """Return the expected DAC lanes, clip counts and statistics per cycle."""
    delay = COEF_DELAY if delay is None else delay
    size = len(inputs["reset"])
    coef = Coefficients(inputs["coef"], delay)
    masked = inputs["zero"] | inputs["reset"]

    x1_i, x1_q = quadrature(inputs, coef, masked)
    x2_i, fir_clamped_i = fir(x1_i, coef(fir_names("i"), "fir"))
    x2_q, fir_clamped_q = fir(x1_q, coef(fir_names("q"), "fir"))
    x3_i, iir_clamps = iir(x2_i, inputs, coef, masked)
    x3_q = x2_q

    # Output saturation and clip counts
    y_i = saturate(x3_i, 16)
    y_q = saturate(x3_q, 16)
    clip_i_word = np.where(masked, 0, np.count_nonzero(y_i != x3_i, axis=1))
    clip_q_word = np.where(masked, 0, np.count_nonzero(y_q != x3_q, axis=1))

    # A reset drops every word still in the pipeline or the skew ring
    last_reset = latest_reset(inputs["reset"])
    cycles = np.arange(size)
    before = np.concatenate(([-1], last_reset[:-1]))

    word = cycles - CLIP_DELAY
    valid = (word >= 0) & (word > before)
    clip_i = np.where(valid, clip_i_word[np.maximum(word, 0)], 0)
    clip_q = np.where(valid, clip_q_word[np.maximum(word, 0)], 0)

    # Skew, read with the setting of the DAC cycle; it changes only in gaps
    sample = (LANES * (cycles - DAC_DELAY))[:, None] + np.arange(LANES)[None, :]
    sample = sample - inputs["skew"][:, None]
    word = np.floor_divide(sample, LANES)
    lane = sample - LANES * word
    safe = np.maximum(word, 0)
    keep = (sample >= 0) & (word > before[:, None]) & ~masked[safe]
    dac_i = np.where(keep, y_i[safe, lane], 0)
    dac_q = np.where(keep, y_q[safe, lane], 0)

    stats = {
        "words": int(np.count_nonzero(~masked)),
        "dc_words": int(np.count_nonzero(~masked & inputs["dc_mode"])),
        "masked_words": int(np.count_nonzero(masked)),
        "clipped": int(clip_i_word.sum() + clip_q_word.sum()),
        "fir_clamps": int(np.count_nonzero((fir_clamped_i | fir_clamped_q) & ~masked[:, None])),
        "iir_clamps": int(iir_clamps),
        "nonzero": int(np.count_nonzero(dac_i) + np.count_nonzero(dac_q)),
    }
    return dac_i, dac_q, clip_i, clip_q, stats
