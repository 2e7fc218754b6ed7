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
IIR_ONE     = 1 << 17
STATE_MAX   = (1 << 23) - 1
OUTPUT_MAX  = 32767
FLOAT_SLACK = 1e-6

# Bias tee: one-pole high-pass with a 4096-sample (3.2 us) time constant,
# driven by a pulse as long as the time constant
BIAS_TAU       = 4096.0
BIAS_PULSE     = 4096
BIAS_TAIL      = 2048
BIAS_AMPLITUDE = 15000
IDEAL_POLE     = 1 - 2.0**-17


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
    """Codes of A[p] = pole^(p+1) and B[m] = gain * pole^m, and their real values."""
    powers = np.arange(LANES)
    a_codes = quantize(pole ** (powers + 1), IIR_ONE, 18, "A")
    b_codes = quantize(gain * pole**powers, IIR_ONE, 18, "B")
    a_names, b_names = iir_names(section)
    setting = dict(zip(a_names, a_codes.tolist()))
    setting.update(zip(b_names, b_codes.tolist()))
    return setting, a_codes, b_codes


# =============================================================================
# Bounds
# =============================================================================


def section_bound(x, pole, gain, a_codes, b_codes):
    """Worst case of |RTL - ideal| for one look-ahead section, per sample.

    Each section output v_p holds one rounded A product and p + 1 rounded B
    products, each off by at most half an LSB. The coefficient errors act on
    the ideal state and on the input, and the state error carries over with
    the programmed A[p]. The second result bounds the change of the error
    from the state entering the cycle to each sample of the cycle.
    """
    if pole == 0 and gain == 0:
        return np.zeros(len(x)), np.zeros(len(x)), 0.0
    powers = np.arange(LANES)
    a_error = np.abs(a_codes / IIR_ONE - pole ** (powers + 1))
    b_error = np.abs(b_codes / IIR_ONE - gain * pole**powers)
    a_size = np.abs(a_codes / IIR_ONE)
    a_drift = np.abs(a_codes / IIR_ONE - 1)

    ideal = signal.lfilter([gain], [1.0, -pole], x)
    words = np.abs(x).reshape(-1, LANES)
    entry = np.concatenate(([0.0], np.abs(ideal[LANES - 1 :: LANES])[:-1]))

    bound = np.zeros(words.shape)
    change = np.zeros(words.shape)
    carried = 0.0
    for t in range(len(words)):
        for p in range(LANES):
            fresh = a_error[p] * entry[t] + np.dot(b_error[p::-1], words[t, : p + 1]) + (p + 2) / 2
            bound[t, p] = a_size[p] * carried + fresh
            change[t, p] = a_drift[p] * carried + fresh
        carried = bound[t, LANES - 1]
    peak = float(np.max(np.abs(ideal)) + np.max(bound))
    return bound.reshape(-1), change.reshape(-1), peak


def ideal_correction(x, sections):
    y = np.asarray(x, dtype=float).copy()
    for pole, gain in sections:
        y += signal.lfilter([gain], [1.0, -pole], x)
    return y


def l1_gain(sections):
    return 1 + sum(abs(gain) / (1 - abs(pole)) for pole, gain in sections)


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
    """DC mode, identity FIR, both sections against the ideal one-pole sum."""

    dc_mode = 1

    def __init__(self, rng, name, shape, sections=((0.995, 0.004), (0.9, -0.03))):
        super().__init__(rng)
        self.name = name
        self.shape = shape
        self.sections = sections
        self.codes = []
        for number, (pole, gain) in enumerate(sections, start=1):
            setting, a_codes, b_codes = iir_setting(number, pole, gain)
            self.setting.update(setting)
            self.codes.append((a_codes, b_codes))

    def stimulus(self):
        if self.shape == "impulse":
            self.ideal = impulses(4, 2048, 20000)
        elif self.shape == "step":
            self.ideal = steps(8192, 10000)
        else:
            self.ideal = self.rng.uniform(-8000, 8000, 8192)
        quantized = np.rint(self.ideal)
        noise = self.rng.integers(-32768, 32768, (len(quantized) // LANES, LANES))
        return as_words(quantized), noise

    def bounds(self):
        """Per-sample bound of |RTL - ideal| and a check that nothing saturates."""
        quantized = np.rint(self.ideal)
        total = np.zeros(len(quantized))
        for (pole, gain), (a_codes, b_codes) in zip(self.sections, self.codes):
            bound, _, peak = section_bound(quantized, pole, gain, a_codes, b_codes)
            if peak >= STATE_MAX:
                raise ValueError(f"{self.name}: section state may saturate")
            total += bound
        total += np.max(np.abs(quantized - self.ideal)) * l1_gain(self.sections)
        expected = ideal_correction(self.ideal, self.sections)
        if np.max(np.abs(expected) + total) >= OUTPUT_MAX:
            raise ValueError(f"{self.name}: output may clip")
        return expected, total

    def judge(self, out_i, out_q):
        expected, limit = self.bounds()
        error = np.abs(out_i - expected)
        passed = bool(np.all(error <= limit + FLOAT_SLACK)) and not np.any(out_q)
        extra = "" if not np.any(out_q) else "Q lane not zero in DC mode"
        return passed, summary(self.name, passed, len(out_i), float(np.max(error)), float(np.max(limit)), extra)


class BiasTeeCheck(IirCheck):
    """A long DC pulse, corrected by section 1, through a one-pole bias tee."""

    def __init__(self, rng):
        self.alpha = np.exp(-1 / BIAS_TAU)
        gain = 1 / self.alpha - 1
        super().__init__(rng, "bias_tee", "pulse", ((IDEAL_POLE, gain), (0.0, 0.0)))

    def stimulus(self):
        self.ideal = np.concatenate((np.full(BIAS_PULSE, float(BIAS_AMPLITUDE)), np.zeros(BIAS_TAIL)))
        noise = self.rng.integers(-32768, 32768, (len(self.ideal) // LANES, LANES))
        return as_words(self.ideal), noise

    def bias_tee(self, x):
        return signal.lfilter([self.alpha, -self.alpha], [1.0, -self.alpha], x)

    def flatness_bound(self):
        """Per-sample bound of |bias_tee(RTL) - bias_tee(ideal)|.

        The RTL error is split into the state error entering each cycle, which
        steps once per cycle, and its change inside the cycle. The bias tee
        sums the steps with weights alpha^k, and it passes the change inside a
        cycle with at most its l1 gain of 2 alpha.
        """
        pole, gain = self.sections[0]
        a_codes, b_codes = self.codes[0]
        _, change, _ = section_bound(np.rint(self.ideal), pole, gain, a_codes, b_codes)
        kicks = np.zeros(len(change))
        kicks[LANES::LANES] = change[LANES - 1 :: LANES][:-1]
        stepped = signal.lfilter([self.alpha], [1.0, -self.alpha], kicks)
        return stepped + 2 * self.alpha * float(np.max(change))

    def judge(self, out_i, out_q):
        passed, line = super().judge(out_i, out_q)
        lines = [line]

        plateau = slice(0, BIAS_PULSE)
        ideal_after = self.bias_tee(ideal_correction(self.ideal, self.sections))
        seen_after = self.bias_tee(out_i)
        droop = 1 - self.bias_tee(self.ideal)[BIAS_PULSE - 1] / BIAS_AMPLITUDE

        residual = np.abs(ideal_after[plateau] - BIAS_AMPLITUDE)
        tolerance = float(np.max(residual + self.flatness_bound()[plateau])) / BIAS_AMPLITUDE
        flatness = float(np.max(np.abs(seen_after[plateau] - BIAS_AMPLITUDE))) / BIAS_AMPLITUDE
        flat = flatness <= tolerance
        lines.append(
            f"{'PASS' if flat else 'FAIL'} bias_tee_flatness: tau {BIAS_TAU:.0f} samples, "
            f"pulse {BIAS_PULSE} samples of {BIAS_AMPLITUDE}, droop uncorrected {100 * droop:.1f}%, "
            f"corrected {100 * flatness:.2f}%, tolerance {100 * tolerance:.2f}%"
        )
        return passed and flat, "\n".join(lines)


# =============================================================================
# Run
# =============================================================================


def build_checks(rng):
    return [
        FirCheck(rng, "fir_impulse", "impulse"),
        FirCheck(rng, "fir_step", "step"),
        FirCheck(rng, "fir_random", "random"),
        MatrixCheck(rng),
        IirCheck(rng, "iir_impulse", "impulse"),
        IirCheck(rng, "iir_step", "step"),
        IirCheck(rng, "iir_random", "random"),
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
