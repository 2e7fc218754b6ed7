#!/usr/bin/env python3
# =============================================================================
# ro_agreement.py : RTL decisions against the double-precision discriminators
# =============================================================================

import argparse
import math
import sys
from pathlib import Path

import numpy as np

import ro_float
import ro_model as model
from ro_bench import INPUT_INDEX, compare, read_trace, run_bench
from ro_stim import Sequencer, charge_word, rotation_word, shift_word

TARGET_PERCENT = 99.9
MAX_DISTANCE = 1.0


def read_cases(path):
    values = {}
    for line in Path(path).read_text().splitlines():
        text = line.split("#", 1)[0].strip()
        if text:
            key, value = text.split()
            values[key] = float(value)
    return values


def group(cases, prefix):
    return {key.split(".", 1)[1]: value for key, value in cases.items() if key.startswith(prefix + ".")}


# =============================================================================
# Shots
# =============================================================================


def reflect_shots(seq, p):
    rng = seq.rng
    window = int(p["window"])
    count = 2 * window
    table = np.zeros(model.WEIGHT_DEPTH, dtype=np.int64)
    table[:count] = np.rint(p["weight_peak"] * np.sin(np.pi * (np.arange(count) + 0.5) / count) ** 2)
    seq.load_weights(table)
    seq.set_mode(0)
    seq.set_reg(model.RO_DELAY, int(p["ro_delay"]))
    seq.set_frequency(int(p["nco_freq"]))

    middle = (p["phase0"] + p["phase1"]) / 2
    seq.set_field(0, model.ROTATION, rotation_word(math.pi / 2 - middle))
    seq.set_field(0, model.SHIFT, shift_word(int(p["input_shift"]), int(p["output_shift"])))
    seq.set_field(0, model.WEIGHT, 0)
    seq.set_field(0, model.THRESHOLD, int(p["threshold"]))

    shots = []
    for number in range(int(p["shots"])):
        shot = seq.plan(0, window)
        state = int(rng.integers(0, 2))
        seq.paint_tone(shot, p["amplitude"], p["phase%d" % state], p["noise"])
        seq.fire(shot, result_bit=number % 32)
        shots.append(shot)
    return shots


def charge_shots(seq, p):
    rng = seq.rng
    window = int(p["window"])
    count = 2 * window
    seq.idle()
    seq.set_mode(1)
    seq.set_reg(model.RO_DELAY, int(p["ro_delay"]))
    word = charge_word(int(p["filter_length"]), int(p["polarity"]), int(p["dwell"]))
    seq.set_field(1, model.CHARGE, word)
    seq.set_field(1, model.THRESHOLD, int(p["threshold"]))

    shots = []
    for number in range(int(p["shots"])):
        shot = seq.plan(1, window)
        length = int(rng.integers(0, int(p["blip_max"]) + 1))
        first = int(rng.integers(0, count - length + 1))
        seq.paint_charge(shot, p["baseline"], [(first, length, p["level"])], p["noise"])
        seq.fire(shot, result_bit=number % 32)
        shots.append(shot)
    return shots


# =============================================================================
# Double-precision decisions
# =============================================================================


def reflect_float(seq, shots, p):
    cycles = np.stack([shot.cycles for shot in shots])
    samples = seq.sc.adc[cycles].reshape(len(shots), -1)
    phases = ro_float.nco_phases(cycles, seq.clear_cycle, int(p["nco_freq"]))
    phases = phases.reshape(len(shots), -1)
    weights = seq.weights[: samples.shape[1]]
    config = seq.sets[0]
    rotation = (model.signed(config.rotation, 16), model.signed(config.rotation >> 16, 16))
    value = ro_float.reflect_value(
        samples, weights, phases, int(p["input_shift"]), rotation, int(p["output_shift"])
    )
    threshold = p["threshold"]
    return (value >= threshold).astype(np.int64), np.abs(value - threshold)


def charge_float(seq, shots, p):
    cycles = np.stack([shot.cycles for shot in shots])
    samples = seq.sc.adc[cycles].reshape(len(shots), -1)
    averages = ro_float.charge_values(samples, int(p["filter_length"]))
    threshold = p["threshold"]
    outcome = ro_float.charge_outcome(averages, threshold, int(p["polarity"]), int(p["dwell"]))
    return outcome, np.min(np.abs(averages - threshold), axis=1)


# =============================================================================
# Check
# =============================================================================


def agreement(name, shots, trace, decision, distance):
    """Print the agreement line and return the number of failed targets."""
    failures = 0
    seen = []
    for shot in shots:
        result = trace.results.get(shot.last + model.RESULT_DELAY)
        if result is None or result[2]:
            seen.append(-1)
        else:
            seen.append(result[1])
    seen = np.array(seen)
    missing = int(np.sum(seen < 0))
    agree = int(np.sum(seen == decision))
    disagree = len(shots) - agree
    percent = 100.0 * agree / len(shots)
    worst = float(np.max(distance[seen != decision])) if disagree else 0.0
    near = int(np.sum(distance < MAX_DISTANCE))
    print(
        f"discriminator agreement ({name}): {len(shots)} shots, {agree} agree "
        f"({percent:.3f} %), {disagree} disagree, max distance {worst:.3f} LSB"
    )
    print(f"  {near} shots within {MAX_DISTANCE:g} LSB of the threshold, {missing} missing or invalid")
    if percent < TARGET_PERCENT:
        print(f"FAIL readout_agreement ({name}): agreement below {TARGET_PERCENT} %")
        failures += 1
    if worst > MAX_DISTANCE:
        print(f"FAIL readout_agreement ({name}): a disagreement lies {worst:.3f} LSB from the threshold")
        failures += 1
    if missing:
        print(f"FAIL readout_agreement ({name}): {missing} shots missing or invalid")
        failures += 1
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bench", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    cases = read_cases(args.cases)
    reflect = group(cases, "reflect")
    charge = group(cases, "charge")

    seq = Sequencer(np.random.default_rng(args.seed))
    seq.wait(3)
    reflect_list = reflect_shots(seq, reflect)
    charge_list = charge_shots(seq, charge)
    seq.idle()
    seq.wait(24)

    stim_path = work / "agreement.stim"
    trace_path = work / "agreement.trace"
    seq.sc.save(stim_path)
    status, log = run_bench(args.bench, stim_path, trace_path, args.seed)
    if status != 0 or "%Error" in log or "%Warning" in log:
        print(log)
        print(f"FAIL readout_agreement: bench exited with status {status}")
        return 1
    trace = read_trace(trace_path)

    failures = agreement("reflectometry", reflect_list, trace, *reflect_float(seq, reflect_list, reflect))
    failures += agreement("charge sensing", charge_list, trace, *charge_float(seq, charge_list, charge))

    # The same run against the exact reference
    reference = model.Reference(seq.sc, INPUT_INDEX).run()
    problems = compare(reference, trace)
    print(f"exact reference: {len(reference.results)} shots, {len(problems)} mismatches")
    for problem in problems:
        print(f"  {problem}")
    if problems:
        failures += 1

    print("PASS readout_agreement" if not failures else "FAIL readout_agreement")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
