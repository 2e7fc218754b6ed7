#!/usr/bin/env python3
# =============================================================================
# cond_scipy.py : FIR, matrix and IIR against SciPy and NumPy filters
# =============================================================================

import argparse
import sys
from pathlib import Path

import numpy as np
from scipy import signal

from cond_bench import COEF_RESET, COEFFICIENTS, DAC_DELAY, LANES, Stimulus, fir_names, iir_names, run_bench

FIR_ONE     = 1 << 14
DECAY_ONE   = 1 << 26
GAIN_ONE    = 1 << 32
STATE_MAX   = (1 << 23) - 1
OUTPUT_MAX  = 32767
FLOAT_SLACK = 1e-6

# Supported time constants of an IIR section in samples, and the tolerance of
# the IIR against the real-valued look-ahead filter (specification 6.5.1)
TAU_MIN       = 64
TAU_MAX       = 1 << 20
IIR_TOLERANCE = 0.5 + 2 * 2.0**-6

# Bias tee: one-pole high-pass with a 4096-sample (3.2 us) time constant,
# driven by a pulse as long as the time constant
BIAS_TAU       = 4096.0
BIAS_PULSE     = 4096
BIAS_TAIL      = 2048
BIAS_AMPLITUDE = 15000


# =============================================================================
# Coefficients
# =============================================================================


def quantize(values, one, bits, name):
    codes = np.rint(np.asarray(values, dtype=float) * one).astype(np.int64)
    limit = 1 << (bits - 1)
    if np.any(codes < -limit) or np.any(codes >= limit):
        raise ValueError(f"{name} does not fit its format")
    return codes


def defaults():
    return {name: int(value) for (name, _, _), value in zip(COEFFICIENTS, COEF_RESET)}


def fir_setting(lane, codes):
    return {name: int(code) for name, code in zip(fir_names(lane), codes)}


def iir_setting(section, pole, gain):
    """Codes of D[p] = 1 - pole^(p+1) and B[m] = gain * pole^m."""
    powers = np.arange(LANES)
    d_codes = np.rint((1 - pole ** (powers + 1)) * DECAY_ONE).astype(np.int64)
    if np.any(d_codes < 0) or np.any(d_codes >= 1 << 22):
        raise ValueError("D does not fit its format")
    b_codes = quantize(gain * pole**powers, GAIN_ONE, 30, "B")
    d_names, b_names = iir_names(section)
    setting = dict(zip(d_names, d_codes.tolist()))
    setting.update(zip(b_names, b_codes.tolist()))
    return setting, d_codes, b_codes


# =============================================================================
# Reference
# =============================================================================


def look_ahead(x, d_codes, b_codes):
    """One section in real arithmetic on the programmed codes.

    The state at the end of each cycle is a first-order recursion at the cycle
    rate, s(t) = A[3] s(t-1) + sum B[3-j] x_j, run by lfilter. Each sample p of
    a cycle is then A[p] s(t-1) + sum over j <= p of B[p-j] x_j.
    """
    decay = 1 - d_codes / DECAY_ONE
    gain = b_codes / GAIN_ONE
    words = np.asarray(x, dtype=float).reshape(-1, LANES)
    feed = np.zeros(words.shape)
    for p in range(LANES):
        for j in range(p + 1):
            feed[:, p] += gain[p - j] * words[:, j]
    state = signal.lfilter([1.0], [1.0, -decay[LANES - 1]], feed[:, LANES - 1])
    entry = np.concatenate(([0.0], state[:-1]))
    return (decay[None, :] * entry[:, None] + feed).reshape(-1)


def ideal_correction(x, codes):
    y = np.asarray(x, dtype=float).copy()
    for d_codes, b_codes in codes:
        y += look_ahead(x, d_codes, b_codes)
    return y


# =============================================================================
# Checks
# =============================================================================


class Check:
    """One stream on the bench and its comparison with a SciPy or NumPy filter."""

    name = ""
    dc_mode = 0

    def __init__(self, rng):
        self.rng = rng
        self.start = 0
        self.words = 0
        self.setting = defaults()

    def stimulus(self):
        raise NotImplementedError

    def play(self, stim):
        i_words, q_words = self.stimulus()
        stim.gap()
        stim.dc_mode = self.dc_mode
        stim.skew = 0
        stim.set_many(self.setting)
        stim.gap(DAC_DELAY + 10)
        self.start = stim.size
        self.words = len(i_words)
        stim.words(i_words, q_words)

    def output(self, dac):
        first = self.start + DAC_DELAY
        return dac[first : first + self.words].reshape(-1).astype(float)

    def judge(self, out_i, out_q):
        raise NotImplementedError


def as_words(samples):
    return np.asarray(samples, dtype=np.int64).reshape(-1, LANES)


def impulses(count, spacing, amplitude, offset=0):
    x = np.zeros(count * spacing)
    for index in range(count):
        # Walk the impulse over every lane position
        x[index * spacing + offset + index % LANES] = amplitude * (1 if index % 2 == 0 else -1)
    return x


def steps(length, amplitude):
    x = np.zeros(length)
    quarter = length // 4
    x[quarter : 2 * quarter] = amplitude
    x[3 * quarter + 1 :] = -amplitude
    return x


def summary(name, passed, samples, error, bound, extra=""):
    verdict = "PASS" if passed else "FAIL"
    text = f"{verdict} {name}: {samples} samples, max error {error:.3f} LSB, bound {bound:.3f} LSB"
    return text + (f", {extra}" if extra else "")


# -----------------------------------------------------------------------------
# FIR
# -----------------------------------------------------------------------------


class FirCheck(Check):
    """RF mode, identity matrix, FIR on both lanes against lfilter(h, 1, x)."""

    def __init__(self, rng, name, shape):
        super().__init__(rng)
        self.name = name
        self.shape = shape
        low_pass = signal.firwin(16, 0.3)
        # Truncated inverse of a cable with an echo at -0.75, every tap in use
        equalizer = 0.6 * (-0.75) ** np.arange(16)
        self.codes = {"i": quantize(low_pass, FIR_ONE, 16, "hI"), "q": quantize(equalizer, FIR_ONE, 16, "hQ")}
        self.taps = {lane: codes / FIR_ONE for lane, codes in self.codes.items()}
        for lane in ("i", "q"):
            self.setting.update(fir_setting(lane, self.codes[lane]))
        self.ideal = {}
        self.samples = {}

    def lane_input(self, lane):
        amplitude = np.floor(30000 / np.sum(np.abs(self.taps[lane])))
        length = 4096
        if self.shape == "impulse":
            return impulses(length // 64, 64, amplitude, 8 if lane == "q" else 0)
        if self.shape == "step":
            return steps(length, amplitude)
        return self.rng.uniform(-amplitude, amplitude, length)

    def stimulus(self):
        words = {}
        for lane in ("i", "q"):
            ideal = self.lane_input(lane)
            self.ideal[lane] = ideal
            words[lane] = as_words(np.rint(ideal))
        return words["i"], words["q"]

    def judge(self, out_i, out_q):
        worst = 0.0
        bound = 0.0
        passed = True
        for lane, out in (("i", out_i), ("q", out_q)):
            taps = self.taps[lane]
            ideal = self.ideal[lane]
            expected = signal.lfilter(taps, 1.0, ideal)
            quantization = np.max(np.abs(np.rint(ideal) - ideal)) * np.sum(np.abs(taps))
            limit = 0.5 + quantization
            error = float(np.max(np.abs(out - expected)))
            passed &= error <= limit + FLOAT_SLACK
            worst = max(worst, error)
            bound = max(bound, limit)
        return passed, summary(self.name, passed, 2 * len(out_i), worst, bound)


# -----------------------------------------------------------------------------
# Matrix and offsets
# -----------------------------------------------------------------------------


class MatrixCheck(Check):
    """RF mode, identity FIR, matrix and offsets against NumPy."""

    name = "qmc_random"

    def __init__(self, rng):
        super().__init__(rng)
        self.matrix = np.array([[1.03, -0.06], [0.05, 0.96]])
        self.offset = np.array([311.0, -207.0])
        codes = quantize(self.matrix, FIR_ONE, 16, "matrix")
        self.setting.update(
            {
                "m11": int(codes[0, 0]),
                "m12": int(codes[0, 1]),
                "m21": int(codes[1, 0]),
                "m22": int(codes[1, 1]),
                "offset_i": int(self.offset[0]),
                "offset_q": int(self.offset[1]),
            }
        )
        self.matrix = codes / FIR_ONE

    def stimulus(self):
        self.ideal = self.rng.uniform(-25000, 25000, (2, 4096))
        quantized = np.rint(self.ideal)
        return as_words(quantized[0]), as_words(quantized[1])

    def judge(self, out_i, out_q):
        expected = self.matrix @ self.ideal + self.offset[:, None]
        seen = np.vstack((out_i, out_q))
        quantization = 0.5 * np.sum(np.abs(self.matrix), axis=1)
        limit = 0.5 + quantization
        error = np.max(np.abs(seen - expected), axis=1)
        passed = bool(np.all(error <= limit + FLOAT_SLACK))
        return passed, summary(self.name, passed, seen.size, float(np.max(error)), float(np.max(limit)))


# -----------------------------------------------------------------------------
# IIR
# -----------------------------------------------------------------------------


class IirCheck(Check):
    """DC mode, identity FIR, both sections against the real-valued look-ahead filter."""

    dc_mode = 1

    def __init__(self, rng, name, shape, sections):
        super().__init__(rng)
        self.name = name
        self.shape = shape
        self.sections = sections
        self.codes = []
        for number, (pole, gain) in enumerate(sections, start=1):
            setting, d_codes, b_codes = iir_setting(number, pole, gain)
            self.setting.update(setting)
            self.codes.append((d_codes, b_codes))

    def samples(self):
        if self.shape == "impulse":
            return impulses(4, 2048, 20000)
        if self.shape == "step":
            return steps(8192, 10000)
        return np.rint(self.rng.uniform(-8000, 8000, 8192))

    def stimulus(self):
        self.x = self.samples()
        noise = self.rng.integers(-32768, 32768, (len(self.x) // LANES, LANES))
        return as_words(self.x), noise

    def reference(self):
        """The filter output, after checking that no state or output clamps."""
        for d_codes, b_codes in self.codes:
            if np.max(np.abs(look_ahead(self.x, d_codes, b_codes))) + 1 >= STATE_MAX:
                raise ValueError(f"{self.name}: section state may saturate")
        expected = ideal_correction(self.x, self.codes)
        if np.max(np.abs(expected)) + IIR_TOLERANCE >= OUTPUT_MAX:
            raise ValueError(f"{self.name}: output may clip")
        return expected

    def judge(self, out_i, out_q):
        expected = self.reference()
        error = float(np.max(np.abs(out_i - expected)))
        passed = error <= IIR_TOLERANCE + FLOAT_SLACK and not np.any(out_q)
        extra = "" if not np.any(out_q) else "Q lane not zero in DC mode"
        return passed, summary(self.name, passed, len(out_i), error, IIR_TOLERANCE, extra)


class PulseCheck(IirCheck):
    """Pulses several time constants long at one end of the supported range."""

    def __init__(self, rng, name, tau, pulses):
        pole = float(np.exp(-1 / tau))
        super().__init__(rng, name, "pulse", ((pole, 0.8 / tau), (pole, -0.4 / tau)))
        self.tau = tau
        self.pulses = pulses

    def samples(self):
        parts = []
        for length, amplitude in self.pulses:
            parts.append(np.full(length, float(amplitude)))
            parts.append(np.zeros(length // 2))
        x = np.concatenate(parts)
        return np.concatenate((x, np.zeros(-len(x) % LANES)))

    def judge(self, out_i, out_q):
        passed, line = super().judge(out_i, out_q)
        return passed, f"{line}, tau {self.tau} samples, longest pulse {max(n for n, _ in self.pulses)} samples"


class BiasTeeCheck(IirCheck):
    """A long DC pulse through a one-pole bias tee, corrected by an integrator."""

    def __init__(self, rng):
        self.alpha = np.exp(-1 / BIAS_TAU)
        super().__init__(rng, "bias_tee", "pulse", ((1.0, 1 / self.alpha - 1), (1.0, 0.0)))

    def samples(self):
        return np.concatenate((np.full(BIAS_PULSE, float(BIAS_AMPLITUDE)), np.zeros(BIAS_TAIL)))

    def bias_tee(self, x):
        return signal.lfilter([self.alpha, -self.alpha], [1.0, -self.alpha], x)

    def judge(self, out_i, out_q):
        passed, line = super().judge(out_i, out_q)
        lines = [line]

        # The bias tee passes the output error with at most its l1 gain of 2 alpha
        plateau = slice(0, BIAS_PULSE)
        ideal_after = self.bias_tee(self.reference())
        seen_after = self.bias_tee(out_i)
        droop = 1 - self.bias_tee(self.x)[BIAS_PULSE - 1] / BIAS_AMPLITUDE

        residual = float(np.max(np.abs(ideal_after[plateau] - BIAS_AMPLITUDE)))
        tolerance = (residual + 2 * self.alpha * IIR_TOLERANCE) / BIAS_AMPLITUDE
        flatness = float(np.max(np.abs(seen_after[plateau] - BIAS_AMPLITUDE))) / BIAS_AMPLITUDE
        flat = flatness <= tolerance
        lines.append(
            f"{'PASS' if flat else 'FAIL'} bias_tee_flatness: tau {BIAS_TAU:.0f} samples, "
            f"pulse {BIAS_PULSE} samples of {BIAS_AMPLITUDE}, droop uncorrected {100 * droop:.1f}%, "
            f"corrected {100 * flatness:.4f}%, tolerance {100 * tolerance:.4f}%"
        )
        return passed and flat, "\n".join(lines)


# =============================================================================
# Run
# =============================================================================


# Poles of time constants 200 and 5,000 samples, gains of either sign
MODERATE = ((float(np.exp(-1 / 200)), 0.004), (float(np.exp(-1 / 5000)), -1e-4))


def build_checks(rng):
    return [
        FirCheck(rng, "fir_impulse", "impulse"),
        FirCheck(rng, "fir_step", "step"),
        FirCheck(rng, "fir_random", "random"),
        MatrixCheck(rng),
        IirCheck(rng, "iir_impulse", "impulse", MODERATE),
        IirCheck(rng, "iir_step", "step", MODERATE),
        IirCheck(rng, "iir_random", "random", MODERATE),
        PulseCheck(rng, "iir_tau_min", TAU_MIN, [(8 * TAU_MIN, 20000), (4 * TAU_MIN, -21000), (TAU_MIN, 22000)]),
        PulseCheck(rng, "iir_tau_max", TAU_MAX, [(3 * TAU_MAX, 18000)]),
        BiasTeeCheck(rng),
    ]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bench", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    checks = build_checks(rng)
    stim = Stimulus()
    for check in checks:
        check.play(stim)
    stim.gap()

    try:
        dac_i, dac_q, _, _, _ = run_bench(Path(args.bench), stim, Path(args.work), "scipy", args.seed)
    except RuntimeError as error:
        print(f"FAIL condchain_scipy: {error}")
        return 1

    failed = 0
    for check in checks:
        try:
            passed, text = check.judge(check.output(dac_i), check.output(dac_q))
        except ValueError as error:
            passed, text = False, f"FAIL {check.name}: {error}"
        print(text)
        failed += 0 if passed else 1
    if failed:
        print(f"FAIL condchain_scipy: {failed} of {len(checks)} checks failed")
        return 1
    print(f"PASS condchain_scipy: {len(checks)} checks")
    return 0


if __name__ == "__main__":
    sys.exit(main())
