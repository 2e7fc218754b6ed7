#!/usr/bin/env python3
# =============================================================================
# nco_exact.py : random frame programs checked sample by sample
# =============================================================================

import argparse
import random
import sys

import numpy as np

import nco_model as model

RUNS         = 60
MAX_REPORTS  = 10
SWAP_CYCLES  = 6
SWEEP_FREQ   = 0x80
SWEEP_CYCLES = 1 << 19


# =============================================================================
# Program generator
# =============================================================================


def random_freq(rng):
    kind = rng.randrange(5)
    if kind == 0:
        return rng.getrandbits(28)
    if kind == 1:
        return rng.randrange(-4096, 4096) % (1 << 28)
    if kind == 2:
        return ((1 << 27) + rng.randrange(-4096, 4096)) % (1 << 28)
    if kind == 3:
        return ((1 << 26) + rng.randrange(-4096, 4096)) % (1 << 28)
    return (1 << 28) - 1 - rng.getrandbits(8)


def random_duration(rng):
    kind = rng.random()
    if kind < 0.4:
        return 1
    if kind < 0.8:
        return rng.randint(2, 8)
    return rng.randint(9, 300)


class Program:
    def __init__(self, rng):
        self.rng = rng
        self.words = []
        self.frame = 0
        self.on = 0
        self.amp = 0

    def emit(self, count, **fields):
        if count == 0:
            return
        word = model.control_word(count=count, active=1, frame=self.frame, on=self.on,
                                  amp=self.amp)
        word.update(fields)
        self.words.append(word)

    def reset(self, cycles):
        self.frame = self.on = self.amp = 0
        self.emit(cycles, rst_n=0, active=0)

    def idle(self, cycles):
        self.on = 0
        self.emit(cycles, active=0)

    def start(self, clear):
        self.frame = self.on = self.amp = 0
        return {"run_start": 1, "frames_clear": int(clear)}

    def pulse(self, frame, silent=0, duration=1, **fields):
        self.frame = frame
        self.on = int(not silent)
        if "amp" in fields:
            self.amp = fields.pop("amp")
        self.emit(duration, start=1, env_restart=self.on, **fields)

    def stf(self, frame, freq, **fields):
        self.pulse(frame, freq_upd=1, freq=freq, **fields)

    def stp(self, frame, value, add, **fields):
        self.pulse(frame, phase_upd=1, phase_add=int(add), phase=(value & 0xFFFF) << 16,
                   **fields)

    def stap(self, frame, amp, value, **fields):
        self.pulse(frame, phase_upd=1, phase=(value & 0x3FFF) << 18, amp=amp, **fields)

    def wait(self, duration, **fields):
        self.emit(duration, start=1, **fields)

    def finish(self):
        self.emit(self.rng.randint(SWAP_CYCLES, 10), start=1)

    def random_instruction(self, run_fields):
        rng = self.rng
        frame = self.frame if rng.random() < 0.5 else rng.randrange(model.FRAMES)
        shared = dict(run_fields, silent=int(rng.random() < 0.25),
                      duration=random_duration(rng))
        kind = rng.randrange(6)
        if kind == 0:
            self.stf(frame, random_freq(rng), **shared)
        elif kind == 1:
            self.stp(frame, rng.getrandbits(16), rng.random() < 0.5, **shared)
        elif kind == 2:
            self.stap(frame, rng.randrange(-8192, 8192) * 4, rng.getrandbits(14), **shared)
        elif kind == 3:
            self.pulse(frame, amp=rng.randrange(-32768, 32768), **shared)
        elif kind == 4:
            self.pulse(frame, **shared)
        else:
            self.wait(shared["duration"], **run_fields)

    def random_run(self, length):
        run_fields = self.start(self.rng.random() < 0.5)
        for _ in range(length):
            self.random_instruction(run_fields)
            run_fields = {}
        self.finish()


def directed(program):
    """Frequency change on a wrapping frame, STP add wrap, clear with state."""
    fast = 0x3000001

    program.idle(3)
    run = program.start(clear=True)
    program.stf(2, fast, duration=3, **run)
    program.stf(2, fast + 0x123457, duration=2)
    program.stp(2, 0xFFF0, add=False, duration=2)
    program.stp(2, 0x0123, add=True, duration=2)
    program.stf(0, 0x0ABCDEF, duration=2)
    program.stp(3, 0x8000, add=True, silent=1, duration=1)
    program.stf(1, (1 << 28) - 0x51, duration=3)
    program.stf(1, 0x7FFFFF1, duration=2)
    program.stap(1, 1024, 0x3FFF)
    program.stp(1, 0x7FFF, add=True, duration=4)
    program.finish()

    program.idle(2)
    run = program.start(clear=True)
    program.stp(3, 0x4000, add=True, duration=5, **run)
    program.stf(3, fast, duration=4)
    program.finish()

    program.idle(1)
    program.wait(6, **program.start(clear=False))
    program.pulse(2, duration=3)
    program.finish()


def make_program(seed):
    rng = random.Random(seed)
    program = Program(rng)
    program.reset(4)
    directed(program)
    for run in range(RUNS):
        if run == RUNS // 2:
            program.reset(rng.randint(1, 3))
        program.idle(rng.randint(0, 20))
        program.random_run(rng.randint(1, 40))
    program.idle(6)
    return program.words


# =============================================================================
# Expected phasor and coverage
# =============================================================================


def expected_phases(cycles):
    frames = model.Frames()
    phases = np.zeros((len(cycles), model.LANES), dtype=np.int64)
    hits = dict.fromkeys(("frequency change while wrapping", "STP add wrap",
                          "START clear of running frames", "frame switch",
                          "reset of running frames"), 0)
    carried = [False] * model.FRAMES
    previous = None

    for t, word in enumerate(cycles):
        if not word["rst_n"]:
            if any(frames.inc):
                hits["reset of running frames"] += 1
            frames.clear()
            carried = [False] * model.FRAMES
            previous = None
            continue

        frame = word["frame"]
        if word["frames_clear"] and any(frames.acc + frames.inc + frames.off):
            hits["START clear of running frames"] += 1
        if (word["freq_upd"] and word["on"] and carried[frame] and previous is not None
                and previous["on"] and previous["frame"] == frame
                and word["freq"] << model.FREQ_SHIFT != frames.inc[frame]):
            hits["frequency change while wrapping"] += 1
        if word["phase_upd"] and word["phase_add"] and not word["frames_clear"]:
            if frames.off[frame] + word["phase"] >= model.PHASE_MOD:
                hits["STP add wrap"] += 1
        if previous is not None and previous["frame"] != frame and word["active"]:
            hits["frame switch"] += 1

        before = list(frames.acc)
        phases[t] = frames.step(word)
        carried = [frames.acc[f] < before[f] for f in range(model.FRAMES)]
        previous = word
    return phases, hits


def report(phases, want_cos, want_sin, got_cos, got_sin, label):
    bad = (got_cos != want_cos) | (got_sin != want_sin)
    for place in list(zip(*np.nonzero(bad)))[:MAX_REPORTS]:
        where = " ".join(str(int(index)) for index in place)
        print(f"FAIL {label} {where}: phase {phases[place]:08x} expected cos "
              f"{want_cos[place]} sin {want_sin[place]}, got cos {got_cos[place]} "
              f"sin {got_sin[place]}")
    return int(bad.sum())


def sweep(bench, work, seed):
    """Step the phase through every quadrant, table index and residual once."""
    words = model.held_frequency_program([SWEEP_FREQ], SWEEP_CYCLES)
    cosine, sine = model.simulate(bench, words, work, "sweep", seed)
    phases = model.held_frequency_phases(SWEEP_FREQ, SWEEP_CYCLES * model.LANES)
    want_sin, want_cos = model.sincos(phases)
    return phases.size, report(phases, want_cos, want_sin,
                               model.held_frequency_capture(cosine, 0, SWEEP_CYCLES),
                               model.held_frequency_capture(sine, 0, SWEEP_CYCLES),
                               "sweep sample")


def check(cycles, cosine, sine):
    phases, hits = expected_phases(cycles)
    want_sin, want_cos = model.sincos(phases)

    reset_level = np.array([word["rst_n"] for word in cycles], dtype=bool)
    latency = model.PHASOR_LATENCY
    checked = np.ones(len(cycles), dtype=bool)
    for shift in range(latency + 1):
        checked[:len(cycles) - shift] &= reset_level[shift:]

    rows = np.arange(len(cycles)) + latency
    got_cos = np.where(checked[:, None], cosine[rows], want_cos)
    got_sin = np.where(checked[:, None], sine[rows], want_sin)
    errors = report(phases, want_cos, want_sin, got_cos, got_sin, "cycle, lane")

    for name, count in hits.items():
        print(f"  {name}: {count}")
        if count == 0:
            print(f"FAIL coverage: no {name}")
            errors += 1
    return int(checked.sum()), errors


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bench", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("seeds", nargs="+", type=int)
    args = parser.parse_args()

    failed = 0
    try:
        samples, errors = sweep(args.bench, args.work, args.seeds[0])
        print(f"sweep: {samples} phases compared, {errors} errors")
    except RuntimeError as error:
        print(f"FAIL sweep: {error}")
        errors = 1
    failed += errors != 0

    for seed in args.seeds:
        words = make_program(seed)
        try:
            cosine, sine = model.simulate(args.bench, words, args.work, f"exact_{seed}", seed)
        except RuntimeError as error:
            print(f"FAIL seed {seed}: {error}")
            failed += 1
            continue

        compared, errors = check(model.expand(words), cosine, sine)
        verdict = "FAIL" if errors else "ok"
        print(f"seed {seed}: {compared} cycles compared, {errors} errors, {verdict}")
        failed += errors != 0

    runs = len(args.seeds) + 1
    print(f"{'FAIL' if failed else 'PASS'} nco_exact: {runs - failed} of {runs} runs "
          f"passed (sweep and {len(args.seeds)} seeds)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
