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


def threshold_shots(seq, p, sets):
    """Shots of every set in turn, each state drawn at random."""
    rng = seq.rng
    window = int(p["window"])
    period = int(p["weight_period"])
    place = np.arange(model.WEIGHT_DEPTH) % period
    table = np.rint(p["weight_peak"] * np.sin(np.pi * (place + 0.5) / period))
    seq.load_weights(table.astype(np.int64))
    seq.set_mode(0)
    seq.set_reg(model.RO_DELAY, int(p["ro_delay"]))
    seq.set_frequency(int(p["nco_freq"]))
    for set_index, q in enumerate(sets):
        seq.set_field(set_index, model.ROTATION, rotation_word(q["rotation"]))
        seq.set_field(set_index, model.SHIFT, shift_word(int(q["input_shift"]), int(q["output_shift"])))
        seq.set_field(set_index, model.WEIGHT, 0)
        seq.set_field(set_index, model.THRESHOLD, int(q["threshold"]) & model.MASK32)

    shots = [[] for _ in sets]
    for number in range(int(p["shots"]) * len(sets)):
        set_index = number % len(sets)
        shot = seq.plan(set_index, window)
        state = int(rng.integers(0, 2))
        seq.paint_tone(shot, p["amplitude"], p["phase%d" % state], p["noise"])
        seq.fire(shot, result_bit=number % 32)
        shots[set_index].append(shot)
    return shots


# =============================================================================
# Double-precision decisions
# =============================================================================


def reflect_float(seq, shots):
    """Decisions and distances to the threshold of shots of one set."""
    cycles = np.stack([shot.cycles for shot in shots])
    samples = seq.sc.adc[cycles].reshape(len(shots), -1)
    phases = ro_float.nco_phases(cycles, seq.clear_cycle, seq.rinc)
    phases = phases.reshape(len(shots), -1)
    config = seq.sets[shots[0].set_index]
    weights = model.window_weights(seq.weights, config.weight_base, samples.shape[1])
    rotation = (model.signed(config.rotation, 16), model.signed(config.rotation >> 16, 16))
    value = ro_float.reflect_value(
        samples, weights, phases, config.input_shift, rotation, config.output_shift
    )
    threshold = model.signed(config.threshold, 32)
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


def agreement(test, name, shots, trace, decision, distance):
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
        print(f"FAIL {test} ({name}): agreement below {TARGET_PERCENT} %")
        failures += 1
    if worst > MAX_DISTANCE:
        print(f"FAIL {test} ({name}): a disagreement lies {worst:.3f} LSB from the threshold")
        failures += 1
    if missing:
        print(f"FAIL {test} ({name}): {missing} shots missing or invalid")
        failures += 1
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bench", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--input", type=int, default=INPUT_INDEX)
    parser.add_argument("--name", default="readout_agreement")
    args = parser.parse_args()

    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    cases = read_cases(args.cases)
    reflect = group(cases, "reflect")
    charge = group(cases, "charge")
    threshold = group(cases, "threshold")
    sets = [group(cases, f"set{index}") for index in range(model.NUM_SETS)]
    sets = [q for q in sets if q]
    if not (reflect or charge or threshold) or (threshold and not sets):
        print(f"FAIL {args.name}: no shots in {args.cases}")
        return 1

    # The other input draws traces of its own.
    spawn = () if args.input == INPUT_INDEX else (args.input,)
    seed = np.random.SeedSequence(args.seed, spawn_key=spawn)
    seq = Sequencer(np.random.default_rng(seed), input_index=args.input)
    seq.wait(3)
    reflect_list = reflect_shots(seq, reflect) if reflect else []
    charge_list = charge_shots(seq, charge) if charge else []
    set_lists = threshold_shots(seq, threshold, sets) if threshold else []
    seq.idle()
    seq.wait(24)

    stim_path = work / "agreement.stim"
    trace_path = work / "agreement.trace"
    seq.sc.save(stim_path)
    status, log = run_bench(args.bench, stim_path, trace_path, args.seed)
    if status != 0 or "%Error" in log or "%Warning" in log:
        print(log)
        print(f"FAIL {args.name}: bench exited with status {status}")
        return 1
    trace = read_trace(trace_path)

    failures = 0
    if reflect_list:
        failures += agreement(args.name, "reflectometry", reflect_list, trace,
                              *reflect_float(seq, reflect_list))
    if charge_list:
        failures += agreement(args.name, "charge sensing", charge_list, trace,
                              *charge_float(seq, charge_list, charge))
    for shots in set_lists:
        config = seq.sets[shots[0].set_index]
        name = (
            f"input {args.input}, set {shots[0].set_index}, h {config.input_shift}, "
            f"g {config.output_shift}, T {model.signed(config.threshold, 32)}"
        )
        failures += agreement(args.name, name, shots, trace, *reflect_float(seq, shots))

    # The same run against the exact reference
    reference = model.Reference(seq.sc, args.input).run()
    problems = compare(reference, trace)
    print(f"exact reference: {len(reference.results)} shots, {len(problems)} mismatches")
    for problem in problems:
        print(f"  {problem}")
    if problems:
        failures += 1

    print(f"PASS {args.name}" if not failures else f"FAIL {args.name}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
