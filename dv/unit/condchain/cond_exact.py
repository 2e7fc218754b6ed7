#!/usr/bin/env python3
# =============================================================================
# cond_exact.py : random streams against the bit-exact reference
# =============================================================================

import argparse
import sys
from pathlib import Path

import numpy as np

import cond_model as model
from cond_bench import (
    COEF_INDEX,
    COEFFICIENTS,
    DAC_DELAY,
    LANES,
    SAMPLE_MAX,
    SAMPLE_MIN,
    Stimulus,
    coef_range,
    fir_names,
    iir_names,
    run_bench,
)

KINDS        = ("identity", "plausible", "random", "extreme", "rails", "cancel", "recover", "bias")
STEADY_KINDS = ("rails", "cancel", "recover")
FIXED_SKEWS  = (0, 1, 3, 4, 5, 255)

SEGMENT_CYCLES      = (250, 500)
CHUNK_CYCLES        = (8, 80)
STEADY_CHUNK_CYCLES = (40, 160)
MASK_START          = 0.03
MASK_RUN            = (1, 12)
LIVE_CHANGE         = 0.015
RESET_RUN           = (1, 3)
RESET_SETTLE        = 10

# Per seed, below these the seed fails for lack of coverage
MIN_WORDS        = 3000
MIN_DC_WORDS     = 1000
MIN_CLIPPED      = 200
MIN_FIR_CLAMPS   = 20
MIN_IIR_CLAMPS   = 20
MIN_LIVE_CHANGES = 20

SHOWN_CASES = 6


# =============================================================================
# Coefficients
# =============================================================================


def fixed_point(value, name, fraction):
    low, high = coef_range(name)
    return int(np.clip(np.rint(value * (1 << fraction)), low, high))


def draw_extreme(rng, name):
    low, high = coef_range(name)
    values = [low, low + 1, high, high - 1, 0, 1, -1, high // 2, low // 2]
    return int(rng.choice([value for value in values if low <= value <= high]))


def draw_uniform(rng, name):
    low, high = coef_range(name)
    return int(rng.integers(low, high + 1))


def iir_from_pole(rng, section, pole, gain):
    d_names, b_names = iir_names(section)
    values = {}
    for p, name in enumerate(d_names):
        values[name] = fixed_point(1 - pole ** (p + 1), name, 26)
    for m, name in enumerate(b_names):
        values[name] = fixed_point(gain * pole**m, name, 32)
    return values


def pole_of(tau):
    return float(np.exp(-1 / tau))


def draw_plausible(rng):
    values = {
        "m11": fixed_point(1 + rng.normal(0, 0.05), "m11", 14),
        "m12": fixed_point(rng.normal(0, 0.06), "m12", 14),
        "m21": fixed_point(rng.normal(0, 0.06), "m21", 14),
        "m22": fixed_point(1 + rng.normal(0, 0.05), "m22", 14),
        "offset_i": int(rng.integers(-2000, 2001)),
        "offset_q": int(rng.integers(-2000, 2001)),
    }
    for lane in ("i", "q"):
        taps = rng.normal(0, 0.04, 16) * np.exp(-np.arange(16) / 4.0)
        taps[int(rng.integers(0, 3))] += 0.9
        for name, tap in zip(fir_names(lane), taps):
            values[name] = fixed_point(tap, name, 14)
    for section in (1, 2):
        tau = 2 ** rng.uniform(6, 20)
        values.update(iir_from_pole(rng, section, pole_of(tau), rng.uniform(-2, 2) / tau))
    return values


def draw_bias(rng):
    """Section 1 an integrator, the exact inverse of a bias tee, section 2 moderate."""
    values = {name: int(value) for name, _, value in COEFFICIENTS}
    values["offset_i"] = int(rng.integers(-500, 501))
    values.update(iir_from_pole(rng, 1, 1.0, 1 / 2 ** rng.uniform(8, 20)))
    tau = 2 ** rng.uniform(6, 12)
    values.update(iir_from_pole(rng, 2, pole_of(tau), rng.uniform(-0.5, 0.5) / tau))
    return values


def draw_rails(rng):
    """Same-sign coefficients near full scale, which drive every clamp."""
    values = {}
    for group in (["m11", "m12"], ["m21", "m22"], ["offset_i"], ["offset_q"], fir_names("i"), fir_names("q")):
        sign = 1 if rng.random() < 0.7 else -1
        for name in group:
            high = coef_range(name)[1]
            values[name] = int(rng.integers(high // 2, high + 1)) * sign
    # Small decays and large gains, so the states run into their clamps
    for section in (1, 2):
        d_names, b_names = iir_names(section)
        for name in d_names:
            values[name] = int(rng.integers(0, 64))
        for name in b_names:
            high = coef_range(name)[1]
            values[name] = int(rng.integers(high // 2, high + 1))
    return values


def draw_cancel(rng):
    """Section 1 ramps against the FIR output, so a clamped FIR sum shows at the DAC."""
    values = draw_rails(rng)
    d_names, b_names = iir_names(1)
    for name in d_names:
        values[name] = 0
    values[b_names[0]] = coef_range(b_names[0])[0]
    for name in b_names[1:]:
        values[name] = int(rng.integers(-(1 << 20), (1 << 20) + 1))
    for name in sum(iir_names(2), []):
        values[name] = 0
    return values


def draw_recover(rng):
    """A decaying section driven onto its rail, so the clamped state shows."""
    values = draw_rails(rng)
    values["offset_i"] = 0
    values.update(iir_from_pole(rng, 1, pole_of(2 ** rng.uniform(7.2, 7.6)), rng.uniform(0.12, 0.124)))
    for name in sum(iir_names(2), []):
        values[name] = 0
    return values


def draw_set(rng, kind):
    if kind == "identity":
        return {name: int(value) for name, _, value in COEFFICIENTS}
    if kind == "plausible":
        return draw_plausible(rng)
    if kind == "bias":
        return draw_bias(rng)
    if kind == "rails":
        return draw_rails(rng)
    if kind == "cancel":
        return draw_cancel(rng)
    if kind == "recover":
        return draw_recover(rng)
    if kind == "random":
        return {name: draw_uniform(rng, name) for name, _, _ in COEFFICIENTS}
    return {name: draw_extreme(rng, name) for name, _, _ in COEFFICIENTS}


def draw_change(rng, kind):
    """A few coefficients of a new set of the same kind."""
    fresh = draw_set(rng, kind if kind != "identity" else "plausible")
    names = rng.choice(list(fresh), size=int(rng.integers(1, 5)), replace=False)
    return {name: fresh[name] for name in names}


# =============================================================================
# Samples
# =============================================================================


def draw_chunk(rng, cycles, steady):
    styles = ["steps", "zeros"] if steady else ["uniform", "small", "extreme", "steps", "zeros", "tone"]
    style = rng.choice(styles)
    shape = (cycles, LANES)
    if style == "uniform":
        return rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1, shape)
    if style == "small":
        return np.clip(np.rint(rng.normal(0, 2000, shape)), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)
    if style == "extreme":
        return rng.choice([SAMPLE_MAX, SAMPLE_MIN, SAMPLE_MIN + 1, 0, 1, -1], size=shape)
    if style == "steps":
        level = int(rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1))
        return np.full(shape, level, dtype=np.int64)
    if style == "zeros":
        return np.zeros(shape, dtype=np.int64)
    index = np.arange(cycles * LANES).reshape(shape)
    tone = rng.uniform(2000, 32000) * np.sin(rng.uniform(0.001, 3.1) * index + rng.uniform(0, 6.3))
    return np.rint(tone).astype(np.int64)


def draw_stream(rng, cycles, steady=False):
    parts = []
    total = 0
    while total < cycles:
        length = int(rng.integers(*(STEADY_CHUNK_CYCLES if steady else CHUNK_CYCLES)))
        parts.append(draw_chunk(rng, length, steady))
        total += length
    return np.concatenate(parts)[:cycles]


# =============================================================================
# Stimulus
# =============================================================================


def play_segment(stim, rng, kind, with_reset):
    cycles = int(rng.integers(*SEGMENT_CYCLES))
    i_words = draw_stream(rng, cycles, steady=kind in STEADY_KINDS)
    q_words = draw_stream(rng, cycles)
    reset_at = int(rng.integers(cycles // 4, 3 * cycles // 4)) if with_reset else -1
    mask_start = MASK_START / 4 if kind in STEADY_KINDS else MASK_START
    mask_run = 0
    live = 0
    for index in range(cycles):
        if index == reset_at:
            stim.reset(int(rng.integers(RESET_RUN[0], RESET_RUN[1] + 1)))
            stim.gap(RESET_SETTLE)
        if rng.random() < LIVE_CHANGE:
            stim.set_many(draw_change(rng, kind))
            live += 1
        if mask_run == 0 and rng.random() < mask_start:
            mask_run = int(rng.integers(MASK_RUN[0], MASK_RUN[1] + 1))
        zero = mask_run > 0
        mask_run = max(mask_run - 1, 0)
        stim.cycle(i_words[index], q_words[index], zero=zero)
    return live


def build(seed):
    rng = np.random.default_rng(seed)
    stim = Stimulus()
    plan = [(dc_mode, kind) for dc_mode in (0, 1) for kind in KINDS]
    plan += [(1, kind) for kind in STEADY_KINDS]
    order = rng.permutation(len(plan)).tolist()
    reset_segments = set(rng.choice(len(plan), size=2, replace=False).tolist())
    live = 0
    for position, index in enumerate(order):
        dc_mode, kind = plan[index]

        # Settings change halfway through the gap, once the ring has drained
        stim.gap()
        stim.dc_mode = dc_mode
        if position < len(FIXED_SKEWS) and seed % 2 == 1:
            stim.skew = FIXED_SKEWS[position]
        else:
            stim.skew = int(rng.integers(0, 256))
        stim.set_many(draw_set(rng, kind))
        stim.gap(DAC_DELAY + 10)

        live += play_segment(stim, rng, kind, position in reset_segments)
    stim.gap()
    return stim, live


# =============================================================================
# Compare
# =============================================================================


def describe(inputs, cycle, lane):
    skew = int(inputs["skew"][cycle])
    sample = LANES * (cycle - DAC_DELAY) + lane - skew
    word = max(sample // LANES, 0)
    coef = inputs["coef"][word]
    mode = "DC" if inputs["dc_mode"][word] else "RF"
    shown = ("m11", "m12", "m21", "m22", "offset_i", "offset_q", "fir_i0", "fir_i1", "fir_q0",
             "iir_d1_3", "iir_b1_0", "iir_d2_3", "iir_b2_0")
    setting = " ".join(f"{name}={int(coef[COEF_INDEX[name]])}" for name in shown)
    samples = f"I {inputs['i'][word].tolist()} Q {inputs['q'][word].tolist()}"
    return f"{mode} skew {skew}, word {word} lane {sample % LANES}, input {samples}, {setting}"


def compare(inputs, expected, seen):
    expected_i, expected_q, expected_clip_i, expected_clip_q = expected
    dac_i, dac_q, clip_i, clip_q = seen
    cases = []

    # Row 0 holds the power-up state, before the first reset edge
    bad_lanes = (expected_i != dac_i) | (expected_q != dac_q)
    bad_lanes[0] = False
    for cycle, lane in np.argwhere(bad_lanes)[:SHOWN_CASES].tolist():
        cases.append(
            f"cycle {cycle} lane {lane}: DAC I/Q expected {expected_i[cycle, lane]} "
            f"{expected_q[cycle, lane]}, seen {dac_i[cycle, lane]} {dac_q[cycle, lane]} "
            f"({describe(inputs, cycle, lane)})"
        )

    bad_clips = (expected_clip_i != clip_i) | (expected_clip_q != clip_q)
    bad_clips[0] = False
    for cycle in np.flatnonzero(bad_clips)[:SHOWN_CASES].tolist():
        cases.append(
            f"cycle {cycle}: clip counts expected {expected_clip_i[cycle]} {expected_clip_q[cycle]}, "
            f"seen {clip_i[cycle]} {clip_q[cycle]}"
        )
    return int(np.count_nonzero(bad_lanes)), int(np.count_nonzero(bad_clips)), cases


def check_seed(bench, work, seed):
    stim, live = build(seed)
    inputs = stim.arrays()
    *expected, stats = model.run(inputs)
    *seen, _ = run_bench(bench, stim, work, f"exact_{seed}", seed)
    bad_lanes, bad_clips, cases = compare(inputs, expected, seen)

    short = []
    for label, value, limit in (
        ("words", stats["words"], MIN_WORDS),
        ("DC words", stats["dc_words"], MIN_DC_WORDS),
        ("clipped samples", stats["clipped"], MIN_CLIPPED),
        ("FIR clamps", stats["fir_clamps"], MIN_FIR_CLAMPS),
        ("IIR clamps", stats["iir_clamps"], MIN_IIR_CLAMPS),
        ("live changes", live, MIN_LIVE_CHANGES),
    ):
        if value < limit:
            short.append(f"{label} {value} < {limit}")

    summary = (
        f"seed {seed}: {stim.size} cycles, {stats['words']} words ({stats['dc_words']} DC), "
        f"{stats['nonzero']} nonzero DAC samples, {stats['clipped']} clipped, "
        f"{stats['fir_clamps']} FIR and {stats['iir_clamps']} IIR clamps, {live} live changes, "
        f"{bad_lanes} lane and {bad_clips} clip mismatches"
    )
    passed = bad_lanes == 0 and bad_clips == 0 and not short
    print(("PASS " if passed else "FAIL ") + summary)
    for line in cases:
        print("  " + line)
    if short:
        print("  too little coverage: " + ", ".join(short))
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bench", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("seeds", nargs="+", type=int)
    args = parser.parse_args()

    failed = 0
    for seed in args.seeds:
        try:
            passed = check_seed(Path(args.bench), Path(args.work), seed)
        except RuntimeError as error:
            print(f"FAIL seed {seed}: {error}")
            passed = False
        failed += 0 if passed else 1
    total = len(args.seeds)
    if failed:
        print(f"FAIL condchain_exact: {failed} of {total} seeds failed")
        return 1
    print(f"PASS condchain_exact: {total} seeds")
    return 0


if __name__ == "__main__":
    sys.exit(main())
