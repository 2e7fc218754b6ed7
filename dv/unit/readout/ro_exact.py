#!/usr/bin/env python3
# =============================================================================
# ro_exact.py : random and corner windows against the exact reference
# =============================================================================

import argparse
import math
import sys
from pathlib import Path

import numpy as np

import ro_model as model
from ro_bench import INPUT_INDEX, compare, read_trace, run_bench
from ro_stim import Sequencer, charge_word, pack_line, rotation_word, shift_word

SATURATION_WINDOW = 33000
TURN_WINDOW = 131200
TURN_TAIL = 16
TURN_SAMPLE = 32765


# =============================================================================
# Weights and settings
# =============================================================================


def weight_table(rng):
    index = np.arange(model.WEIGHT_DEPTH)
    smooth = 26000 * np.exp(-(((index - 1024) / 700.0) ** 2)) + 4000
    table = np.rint(smooth + rng.normal(0, 200, model.WEIGHT_DEPTH)).astype(np.int64)
    table[2048:] = rng.integers(-32768, 32768, 2048)
    table[4088:4095] = [-32768, 32767, -32768, 32767, 0, 1, -1]
    table[4095] = 32767
    return np.clip(table, -32768, 32767)


def random_reflect_set(seq, set_index):
    rng = seq.rng
    seq.set_field(set_index, model.ROTATION, rotation_word(rng.uniform(0, 2 * math.pi)))
    seq.set_field(set_index, model.SHIFT, shift_word(int(rng.integers(0, 17)), int(rng.integers(8, 24))))
    base = int(rng.choice([rng.integers(0, 2048), rng.integers(0, 4096), 4080]))
    seq.set_field(set_index, model.WEIGHT, base)
    seq.set_field(set_index, model.THRESHOLD, int(rng.integers(-5000, 5000)))


def random_charge_set(seq, set_index):
    rng = seq.rng
    length_log2 = int(rng.choice([0, 1, 2, 3, 4, 5, 8]))
    word = charge_word(length_log2, int(rng.integers(0, 2)), int(rng.integers(0, 12)))
    seq.set_field(set_index, model.CHARGE, word)
    seq.set_field(set_index, model.THRESHOLD, int(rng.integers(-3000, 3000)))


# =============================================================================
# Shots
# =============================================================================


def tuned_output_shift(rotated, rng):
    """Pick g so that r lands at a random size, sometimes out of range."""
    magnitude = max(abs(rotated), 1).bit_length()
    if rng.random() < 0.05 and magnitude > 47:
        return 0
    return int(np.clip(magnitude - 15 - int(rng.integers(2, 20)), 0, 31))


def reflect_shot(seq, length, tuned=True, amplitude=None, set_index=None):
    rng = seq.rng
    set_index = int(rng.integers(0, 4)) if set_index is None else set_index
    shot = seq.plan(set_index, length, lead=2 if tuned else 0)
    amplitude = rng.uniform(500, 20000) if amplitude is None else amplitude
    angle = rng.choice([0.3, 0.3 + 2 * math.pi / 3]) + rng.normal(0, 0.2)
    seq.paint_tone(shot, amplitude, angle, rng.uniform(50, 3000))
    if tuned:
        config = seq.sets[set_index]
        rotated = seq.rotated_sum(shot)
        shift = tuned_output_shift(rotated, rng)
        r = model.scaled(rotated, shift)
        threshold = r + int(rng.choice([-1, 0, 1, 2, rng.integers(-300, 300)]))
        threshold = int(np.clip(threshold, model.DISC_MIN, model.DISC_MAX))
        seq.set_field(set_index, model.SHIFT, shift_word(config.input_shift, shift))
        seq.set_field(set_index, model.THRESHOLD, threshold)
    return shot


def charge_trace(seq, shot, polarity):
    rng = seq.rng
    count = 2 * shot.length
    baseline = int(rng.integers(-2000, 2000))
    level = baseline + (-1 if polarity else 1) * int(rng.integers(800, 8000))
    blips = []
    for _ in range(int(rng.integers(0, 4))):
        blips.append((int(rng.integers(-4, count)), int(rng.integers(1, 24)), level))
    seq.paint_charge(shot, baseline, blips, rng.uniform(20, 900))
    return baseline, level


def charge_shot(seq, length, tuned=True, set_index=None, dwell_offset=None):
    rng = seq.rng
    set_index = int(rng.integers(0, 4)) if set_index is None else set_index
    shot = seq.plan(set_index, length, lead=2 if tuned else 0)
    config = seq.sets[set_index]
    baseline, level = charge_trace(seq, shot, config.polarity)
    if tuned:
        threshold = int(round((baseline + level) / 2 + rng.normal(0, 200)))
        values = model.filtered(seq.samples(shot), config.length_log2)
        if len(values) and rng.random() < 0.3:
            threshold = int(rng.choice(values))
        _, _, run = model.charge_decision(
            seq.samples(shot), config.length_log2, threshold, config.polarity, 1
        )
        offset = int(rng.choice([0, 1, -1, 3])) if dwell_offset is None else dwell_offset
        dwell = max(run + offset, 0)
        word = charge_word(config.length_log2, config.polarity, dwell)
        seq.set_field(set_index, model.CHARGE, word)
        seq.set_field(set_index, model.THRESHOLD, threshold)
    return shot


def traffic_in_window(seq, shot):
    """Reads and refused writes while the window is scheduled or open."""
    rng = seq.rng
    sc = seq.sc
    while sc.now <= shot.last and rng.random() < 0.5:
        choice = rng.random()
        if choice < 0.4:
            offset = int(rng.choice([model.MODE, model.RO_DELAY, model.NCO_FREQ, model.STATUS,
                                     model.set_offset(int(rng.integers(0, 4)), model.CHARGE)]))
            sc.read(offset)
        elif choice < 0.8:
            field = int(rng.choice(model.SET_FIELDS))
            offset = int(rng.choice([model.MODE, model.RO_DELAY, model.NCO_FREQ,
                                     model.set_offset(int(rng.integers(0, 4)), field)]))
            sc.write(offset, int(rng.integers(0, 2**32)))
        else:
            sc.mem(1, int(rng.integers(0, 256)), int(rng.integers(0, 2**63)))
            sc.wait(2)


def spoil(seq, shot):
    """Full-scale samples and out-of-range flags inside and just outside."""
    rng = seq.rng
    sc = seq.sc
    choice = rng.random()
    if choice < 0.04:
        cycle = int(rng.integers(shot.first, shot.last + 1))
        sc.adc[cycle, int(rng.integers(0, 2))] = int(rng.choice([32767, -32768]))
    elif choice < 0.08:
        sc.adc[int(rng.choice([shot.first - 1, shot.last + 1])), int(rng.integers(0, 2))] = 32767
    elif choice < 0.12:
        sc.oor[int(rng.integers(shot.first, shot.last + 1))] = 1
    elif choice < 0.16:
        sc.oor[int(rng.choice([shot.first - 1, shot.last + 1]))] = 1


# =============================================================================
# Random part
# =============================================================================


def random_windows(seq, count):
    rng = seq.rng
    for number in range(count):
        if number % 16 == 0:
            seq.set_mode(int(rng.integers(0, 2)))
            for set_index in range(4):
                (random_charge_set if seq.mode else random_reflect_set)(seq, set_index)
        if rng.random() < 0.08:
            seq.set_reg(model.RO_DELAY, int(rng.choice([4, 5, 7, 12, 40, int(rng.integers(4, 300))])))
        if seq.mode == 0 and rng.random() < 0.06:
            seq.set_frequency(int(rng.integers(0, 2**32)))
        if rng.random() < 0.04:
            seq.clear_nco()
        tuned = rng.random() < 0.6
        if seq.mode == 0:
            length = int(rng.choice([1, 2, 3, rng.integers(1, 64), rng.integers(64, 300)]))
            shot = reflect_shot(seq, length, tuned)
        else:
            length = int(rng.choice([1, 2, rng.integers(1, 80), rng.integers(80, 260),
                                     rng.integers(128, 400)]))
            shot = charge_shot(seq, length, tuned)
        spoil(seq, shot)
        seq.fire(shot)
        traffic_in_window(seq, shot)


# =============================================================================
# Corners
# =============================================================================


def corner_registers(seq):
    sc = seq.sc
    seq.idle()
    for offset in (model.MODE, model.RO_DELAY, model.NCO_FREQ, model.STATUS, model.CMD):
        sc.read(offset)
    for set_index in range(4):
        for field in model.SET_FIELDS:
            sc.read(model.set_offset(set_index, field))
    for offset in (0x14, 0x3C, 0x54, 0x58, 0x5C, 0xC0, 0xFC):
        sc.read(offset)
        sc.write(offset, 0xFFFFFFFF)

    # value checks
    sc.write(model.RO_DELAY, 3)
    sc.write(model.RO_DELAY, 0x10000)
    seq.set_reg(model.RO_DELAY, model.MIN_RO_DELAY)
    sc.write(model.set_offset(2, model.SHIFT), shift_word(17, 3))
    seq.set_field(2, model.SHIFT, shift_word(16, 31))
    sc.write(model.set_offset(1, model.CHARGE), charge_word(9, 1, 5))
    seq.set_field(1, model.CHARGE, charge_word(8, 1, 5))
    sc.write(model.STATUS, 0xFFFFFFFF)
    sc.write(model.CMD, 0)
    for set_index in range(4):
        for field in model.SET_FIELDS:
            sc.read(model.set_offset(set_index, field))
    seq.set_reg(model.RO_DELAY, 6)
    sc.read(model.RO_DELAY)


def corner_weights(seq):
    """Refused write, read back, and a read-modify-write that drains."""
    rng = seq.rng
    sc = seq.sc
    seq.idle()
    line = 100
    sc.mem(1, line, pack_line(rng.integers(-32768, 32768, 16)))
    sc.wait(2)
    seq.set_mode(seq.mode, update=1)
    sc.mem(0, line)
    sc.wait(2)

    # The lock is taken between the two halves of the read-modify-write.
    words = rng.integers(-32768, 32768, 16)
    read_at = sc.mem(0, line, rmw=1)
    sc.write(model.MODE, seq.mode, at=read_at + 1)
    sc.mem(1, line, pack_line(words), rmw=1, at=read_at + 4)
    sc.mem(1, line + 1, pack_line(words), at=read_at + 5)
    sc.now = read_at + 8
    sc.extend(sc.now + 1)
    seq.quiet_from = max(seq.quiet_from, sc.now)
    seq.weights[line * 16 : (line + 1) * 16] = words

    seq.set_mode(seq.mode, update=1)
    sc.mem(0, line)
    sc.mem(0, line + 1)
    sc.read(model.STATUS)
    seq.set_mode(seq.mode)
    sc.read(model.STATUS)


def corner_full_scale(seq):
    sc = seq.sc
    for mode in (0, 1):
        seq.set_mode(mode)
        if mode:
            seq.set_field(0, model.CHARGE, charge_word(1, 0, 1))
        for place in ("first", "last", "before", "after"):
            shot = seq.plan(0, 12)
            if mode:
                charge_trace(seq, shot, 0)
            else:
                seq.paint_tone(shot, 9000, 0.3, 500)
            cycle, lane = {
                "first": (shot.first, 0),
                "last": (shot.last, 1),
                "before": (shot.first - 1, 1),
                "after": (shot.last + 1, 0),
            }[place]
            sc.adc[cycle, lane] = 32767 if lane else -32768
            seq.fire(shot)
        for place in ("first", "last", "before", "after"):
            shot = seq.plan(0, 12)
            if mode:
                charge_trace(seq, shot, 0)
            else:
                seq.paint_tone(shot, 9000, 0.3, 500)
            cycle = {
                "first": shot.first,
                "last": shot.last,
                "before": shot.first - 1,
                "after": shot.last + 1,
            }[place]
            sc.oor[cycle] = 1
            seq.fire(shot)


def corner_charge(seq):
    seq.set_mode(1)
    for length_log2, lengths in ((0, (1,)), (3, (3, 4)), (8, (127, 128))):
        seq.set_field(3, model.CHARGE, charge_word(length_log2, 0, 1))
        for length in lengths:
            shot = seq.plan(3, length)
            charge_trace(seq, shot, 0)
            seq.fire(shot)

    # dwell met and one short on the same trace
    seq.set_field(2, model.CHARGE, charge_word(2, 1, 1))
    for offset in (0, 1, 0, 1):
        shot = seq.plan(2, 40, lead=2)
        seq.paint_charge(shot, 1500, [(10, 9, -2500), (40, 14, -2600)], 150)
        config = seq.sets[2]
        _, _, run = model.charge_decision(seq.samples(shot), 2, -500, 1, 1)
        seq.set_field(2, model.CHARGE, charge_word(config.length_log2, 1, run + offset))
        seq.set_field(2, model.THRESHOLD, -500)
        seq.fire(shot)

    # filtered value exactly at the threshold, with a truncated average
    for polarity, level, threshold in ((0, 1000, 1000), (0, 1000, 999), (1, -1000, -1000),
                                       (1, -1000, -999), (1, -1000, -1001)):
        seq.set_field(2, model.CHARGE, charge_word(2, polarity, 3))
        seq.set_field(2, model.THRESHOLD, threshold)
        shot = seq.plan(2, 20)
        seq.paint_charge(shot, 0, [(8, 12, level)], 0)
        seq.sc.adc[shot.first + 4 : shot.first + 10, 1] += 1
        seq.fire(shot)


def corner_weight_end(seq):
    seq.set_mode(0)
    for base, length in ((4090, 20), (4095, 3), (4080, 9)):
        seq.set_field(1, model.WEIGHT, base)
        shot = reflect_shot(seq, length, tuned=True, amplitude=12000, set_index=1)
        seq.fire(shot)


def corner_clear(seq):
    """Readout NCO clear while scheduled, open, at the edges and at the start."""
    seq.set_mode(0)
    seq.set_reg(model.RO_DELAY, 8)
    for when in ("scheduled", "open", "last", "after", "start"):
        seq.idle()
        seq.wait(3)
        shot = seq.plan(0, 10)
        seq.paint_tone(shot, 8000, 0.3, 300)
        cycle = {
            "scheduled": shot.start + 2,
            "open": shot.first + 3,
            "last": shot.last - 1,
            "after": shot.last,
            "start": shot.start - 1,
        }[when]
        seq.sc.pulse_clear(at=cycle)
        seq.fire(shot)
        seq.clear_cycle = cycle
    seq.set_reg(model.RO_DELAY, model.MIN_RO_DELAY)


def corner_update_lock(seq):
    sc = seq.sc
    seq.set_mode(0)
    seq.set_reg(model.RO_DELAY, 8)
    shot = seq.plan(0, 6)
    seq.paint_tone(shot, 8000, 0.3, 300)
    seq.fire(shot)
    for cycle in (shot.start, shot.start + 3, shot.first + 2, shot.last):
        sc.write(model.MODE, 2, at=cycle)
    sc.read(model.STATUS, at=shot.start + 6)
    sc.now = shot.last + 1
    seq.set_mode(0, update=1)
    sc.read(model.STATUS)
    sc.read(model.MODE)
    seq.set_mode(0)
    seq.set_reg(model.RO_DELAY, model.MIN_RO_DELAY)


def after_reset(seq, request):
    seq.busy_until = min(seq.busy_until, request + 2)
    seq.sc.now = max(seq.sc.now, request + 2 + model.RESET_CYCLES)
    seq.sc.extend(seq.sc.now + 1)
    seq.quiet_from = max(seq.quiet_from, seq.sc.now)
    seq.sc.read(model.STATUS)
    seq.sc.read(model.MODE)
    seq.sc.read(model.RO_DELAY)
    seq.sc.read(model.set_offset(0, model.ROTATION))
    seq.clear_nco()


def corner_reset(seq):
    sc = seq.sc
    seq.set_mode(0)
    seq.set_reg(model.RO_DELAY, 6)

    # open, scheduled, accepted in the cycle the command is seen
    for when in ("open", "scheduled", "accepted"):
        shot = seq.plan(0, 30)
        seq.paint_tone(shot, 8000, 0.3, 300)
        if when == "accepted":
            request = sc.write(model.CMD, 1, at=shot.start - 1)
        else:
            request = sc.write(model.CMD, 1, at=shot.start + (1 if when == "scheduled" else 9))
        seq.fire(shot)
        after_reset(seq, request)

    # the window closes one cycle before and exactly when the reset acts
    for margin in (1, 2):
        shot = seq.plan(0, 12)
        seq.paint_tone(shot, 8000, 0.3, 300)
        seq.fire(shot)
        request = sc.write(model.CMD, 1, at=shot.last - margin)
        after_reset(seq, request)

    # weight accesses in reset
    seq.set_mode(0, update=1)
    request = sc.write(model.CMD, 1)
    sc.mem(1, 7, pack_line(seq.rng.integers(-32768, 32768, 16)), at=request + 4)
    sc.mem(0, 7, at=request + 6)
    sc.mem(0, 7, at=request + 17)
    sc.now = request + 2 + model.RESET_CYCLES
    sc.extend(sc.now + 1)
    sc.mem(0, 7)
    sc.read(model.STATUS)
    seq.set_mode(0)
    seq.clear_nco()
    seq.set_reg(model.RO_DELAY, model.MIN_RO_DELAY)


def corner_discriminator(seq):
    seq.set_mode(0)
    seq.set_field(3, model.SHIFT, shift_word(0, 0))
    seq.set_field(3, model.ROTATION, rotation_word(-0.3))
    seq.set_field(3, model.WEIGHT, 1024)
    shot = seq.plan(3, 4)
    seq.paint_tone(shot, 20000, 0.3, 100)
    seq.fire(shot)

    # threshold exactly at r and one above
    seq.set_field(3, model.SHIFT, shift_word(6, 14))
    for offset in (0, 1):
        shot = seq.plan(3, 16, lead=1)
        seq.paint_tone(shot, 7000, 0.3, 300)
        r = model.scaled(seq.rotated_sum(shot), 14)
        seq.set_field(3, model.THRESHOLD, r + offset)
        seq.fire(shot)


def corner_saturation(seq):
    """A full-scale weight and a constant sample overflow SI."""
    seq.set_mode(0)
    seq.set_reg(model.NCO_FREQ, 0)
    seq.clear_nco()
    seq.set_field(0, model.SHIFT, shift_word(0, 31))
    seq.set_field(0, model.WEIGHT, 4095)
    seq.set_field(0, model.ROTATION, 0x7FFF)
    shot = seq.plan(0, SATURATION_WINDOW)
    seq.sc.adc[shot.first : shot.last + 1] = 32766
    seq.fire(shot)


def corner_saturation_turn(seq):
    """SI sits at its maximum while every odd sample is negative.

    With an input shift of 2 every product is 2 mod 4, so each odd sample
    carries a rounding bit, and each even sample clamps the sum again.
    """
    seq.set_mode(0)
    seq.set_reg(model.NCO_FREQ, 0)
    seq.clear_nco()
    seq.set_field(0, model.SHIFT, shift_word(2, 31))
    seq.set_field(0, model.WEIGHT, 4095)
    seq.set_field(0, model.ROTATION, 0x7FFF)
    shot = seq.plan(0, TURN_WINDOW)
    seq.sc.adc[shot.first : shot.last + 1] = TURN_SAMPLE
    seq.sc.adc[shot.last - TURN_TAIL + 1 : shot.last + 1, 1] = -TURN_SAMPLE
    seq.fire(shot)


def corner_back_to_back(seq):
    seq.set_mode(0)
    for set_index in range(4):
        random_reflect_set(seq, set_index)
    for number in range(12):
        shot = reflect_shot(seq, int(seq.rng.choice([1, 1, 2, 5])), tuned=False,
                            set_index=number % 4)
        seq.fire(shot)


# =============================================================================
# Scenario
# =============================================================================


def build(seed, windows):
    rng = np.random.default_rng(seed)
    seq = Sequencer(rng)
    seq.wait(3)
    corner_registers(seq)
    seq.load_weights(weight_table(rng))
    seq.set_mode(0)
    seq.set_frequency(int(rng.integers(0, 2**32)))
    for set_index in range(4):
        random_reflect_set(seq, set_index)

    corners = [
        corner_weights,
        corner_full_scale,
        corner_charge,
        corner_weight_end,
        corner_clear,
        corner_update_lock,
        corner_reset,
        corner_discriminator,
        corner_back_to_back,
    ]
    rng.shuffle(corners)
    for corner in corners:
        random_windows(seq, windows // (len(corners) + 1))
        corner(seq)
    random_windows(seq, windows // (len(corners) + 1))
    if seed % 2 == 0:
        corner_saturation(seq)
    else:
        corner_saturation_turn(seq)
    seq.idle()
    seq.wait(24)
    return seq


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bench", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--windows", type=int, default=400)
    parser.add_argument("seeds", type=int, nargs="+")
    args = parser.parse_args()

    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    failed = 0
    for seed in args.seeds:
        stim_path = work / f"exact_{seed}.stim"
        trace_path = work / f"exact_{seed}.trace"
        seq = build(seed, args.windows)
        seq.sc.save(stim_path)
        status, log = run_bench(args.bench, stim_path, trace_path, seed)
        if status != 0 or "%Error" in log or "%Warning" in log:
            print(log)
            print(f"FAIL readout_exact seed {seed}: bench exited with status {status}")
            failed += 1
            continue
        reference = model.Reference(seq.sc, INPUT_INDEX).run()
        trace = read_trace(trace_path)
        problems = compare(reference, trace)
        results = list(reference.results.values())
        invalid = sum(1 for r in results if r[2])
        ones = sum(1 for r in results if r[1])
        summary = (
            f"{len(results)} shots ({invalid} invalid, {ones} ones), "
            f"{len(reference.acks)} register answers, {len(reference.responses)} weight answers, "
            f"{len(reference.errors)} error events, {trace.cycles} cycles"
        )
        if problems:
            failed += 1
            print(f"FAIL readout_exact seed {seed}: {summary}")
            for problem in problems:
                print(f"  {problem}")
        else:
            print(f"PASS readout_exact seed {seed}: {summary}")
    print(f"readout_exact: {len(args.seeds) - failed} of {len(args.seeds)} seeds pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
