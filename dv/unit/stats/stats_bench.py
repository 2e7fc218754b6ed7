#!/usr/bin/env python3
# =============================================================================
# stats_bench.py : statistics stimulus, expected responses and bench runs
# =============================================================================

import argparse
import os
import random
import subprocess
import uuid
import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import stats_model as model
from stats_model import BASE, CLEAR, JOINT, NUM_BITS, NUM_CORR, NUM_INPUTS, PAIR, SELECT
from stats_model import SNAPSHOT, TAG_MOD, UNMAPPED, pair_word

RESET_CYCLES   = 3
RECORD_BYTES   = 72
RECORD_PAD     = 15
RANDOM_CYCLES  = 20000
BURST_CYCLES   = 400000
HOST_SPACING   = 4
SUM_RANGE      = 1 << 47
MAX_REPORTS    = 10


# =============================================================================
# Plans
# =============================================================================


class Plan:
    """RDO starts, results without a window and host requests, per cycle."""

    def __init__(self, cycles):
        self.cycles = cycles
        self.starts = {}
        self.orphans = {}
        self.requests = {}

    def start(self, cycle, bit, refused=False, input_index=0, delay=12, value=0, invalid=0,
              sums=(0, 0)):
        shot = (bit, refused, input_index, delay, value, invalid, tuple(sums))
        self.starts.setdefault(cycle, []).append(shot)

    def request(self, cycle, write, offset, wdata=0):
        assert cycle not in self.requests, f"two requests in cycle {cycle}"
        self.requests[cycle] = (write, offset, wdata)

    def read_joints(self, cycle, correlator):
        for k in range(model.NUM_JOINTS):
            self.request(cycle + HOST_SPACING * k, 0, JOINT + 16 * correlator + 4 * k)

    def read_snapshot(self, cycle, bit):
        """SELECT in the cycle given, then the snapshot words, HOST_SPACING apart."""
        self.request(cycle, 1, SELECT, bit)
        for index, offset in enumerate(SNAPSHOT, start=1):
            self.request(cycle + HOST_SPACING * index, 0, offset)


def coverage_args(name):
    """Name a coverage file of its own for this run when coverage is collected."""
    directory = os.environ.get("KQ_COVERAGE_DIR")
    if not directory:
        return []
    return [f"+verilator+coverage+file+{directory}/{name}.{uuid.uuid4().hex}.dat"]


def random_sum(rng, extreme):
    if extreme:
        return rng.choice([SUM_RANGE - 1, -SUM_RANGE, rng.randrange(-SUM_RANGE, SUM_RANGE)])
    return rng.randrange(-(1 << 40), 1 << 40)


def random_plan(rng, cycles, extreme):
    plan = Plan(cycles)
    active = rng.sample(range(NUM_BITS), rng.choice([2, 3, 4, 8, 32]))
    start_rate = rng.choice([0.05, 0.2, 0.5])
    refuse_rate = rng.choice([0.0, 0.1, 0.3])
    invalid_rate = rng.choice([0.0, 0.2, 0.5])
    orphan_rate = rng.choice([0.0, 0.05, 0.2])
    max_delay = rng.choice([3, 12, 40])

    # RDOs and results that lost their window
    for t in range(20, cycles - 80):
        while rng.random() < start_rate:
            invalid = int(rng.random() < invalid_rate)
            plan.start(t, rng.choice(active), rng.random() < refuse_rate,
                       rng.randrange(NUM_INPUTS), rng.randrange(max_delay),
                       0 if invalid else rng.randrange(2), invalid,
                       (random_sum(rng, extreme), random_sum(rng, extreme)))
            if rng.random() < 0.5:
                break
        if rng.random() < orphan_rate:
            invalid = int(rng.random() < invalid_rate)
            plan.orphans.setdefault(t, []).append({
                "bit": rng.choice(active), "value": 0 if invalid else rng.randrange(2),
                "invalid": invalid, "tag": rng.randrange(TAG_MOD),
                "sums": (random_sum(rng, extreme), random_sum(rng, extreme))})

    # Host traffic at the host port's pace
    t = 40
    while t < cycles - 60:
        choice = rng.random()
        if choice < 0.35:
            plan.request(t, 1, SELECT, rng.choice(active + [rng.getrandbits(32)]))
            for offset in SNAPSHOT:
                t += rng.randrange(HOST_SPACING, HOST_SPACING + 3)
                plan.request(t, 0, offset)
        elif choice < 0.6:
            plan.request(t, 0, JOINT + 4 * rng.randrange(4 * NUM_CORR))
        elif choice < 0.72:
            a = rng.choice(active)
            b = a if rng.random() < 0.15 else rng.choice(active)
            noise = rng.getrandbits(32) & 0xFFFEE0E0
            plan.request(t, 1, PAIR + 4 * rng.randrange(NUM_CORR),
                         pair_word(a, b, int(rng.random() < 0.9)) | noise)
        elif choice < 0.76:
            plan.request(t, 1, CLEAR, rng.choice([1, 0, 0xFFFFFFFF, 2]))
        elif choice < 0.80:
            plan.request(t, 1, JOINT + 4 * rng.randrange(4 * NUM_CORR), rng.getrandbits(32))
        elif choice < 0.84:
            plan.request(t, 0, PAIR + 4 * rng.randrange(NUM_CORR))
        elif choice < 0.88:
            plan.request(t, 1, rng.choice(SNAPSHOT), rng.getrandbits(32))
        elif choice < 0.92:
            plan.request(t, rng.randrange(2), rng.choice(UNMAPPED), rng.getrandbits(32))
        else:
            plan.request(t, 0, rng.choice([CLEAR, SELECT]))
        t += rng.randrange(HOST_SPACING, 12)

    # Every correlator armed early, the last one with a equal to b
    for c in range(NUM_CORR):
        a = rng.choice(active)
        b = a if c == NUM_CORR - 1 else rng.choice(active)
        plan.requests[4 + HOST_SPACING * c] = (1, PAIR + 4 * c, pair_word(a, b))
    return plan


def fresh_plan():
    """Shot 1 with a invalid and b valid, then shot 2 with both valid.

    Shot 2 on b starts only after shot 2 on a is delivered, so a flag left
    over from shot 1 would pair a2 with b1 and count (1, 1) instead of (1, 0).
    """
    plan = Plan(260)
    a, b = 3, 7
    sums = (1000, -1000)
    plan.request(4, 1, PAIR, pair_word(a, b))
    plan.start(30, a, input_index=0, delay=10, value=0, invalid=1, sums=sums)
    plan.start(30, b, input_index=1, delay=15, value=1, sums=sums)
    plan.read_joints(60, 0)
    plan.start(90, a, input_index=0, delay=5, value=1, sums=sums)
    plan.start(110, b, input_index=1, delay=5, value=0, sums=sums)
    plan.read_joints(150, 0)
    expected = {60: [0, 0, 0, 0], 150: [0, 0, 1, 0]}
    return plan, expected


def order_plan():
    """Delivery orders of one pair in both directions and of a pair with a equal to b."""
    plan = Plan(600)
    a, b, same = 3, 7, 5
    sums = (1000, -1000)
    plan.request(4, 1, PAIR + 0, pair_word(a, b))
    plan.request(8, 1, PAIR + 4, pair_word(same, same))
    plan.request(12, 1, PAIR + 8, pair_word(b, a))

    # shot 1 a invalid and first, shot 2 (1, 0)
    plan.start(30, a, input_index=0, delay=10, value=0, invalid=1, sums=sums)
    plan.start(30, b, input_index=1, delay=15, value=1, sums=sums)
    plan.start(70, a, input_index=0, delay=10, value=1, sums=sums)
    plan.start(70, b, input_index=1, delay=12, value=0, sums=sums)

    # shot 3 (1, 1) delivered in one cycle
    plan.start(110, a, input_index=0, delay=10, value=1, sums=sums)
    plan.start(110, b, input_index=1, delay=10, value=1, sums=sums)

    # shot 4 b refused, shot 5 (0, 1)
    plan.start(150, b, refused=True)
    plan.start(150, a, input_index=0, delay=10, value=1, sums=sums)
    plan.start(190, a, input_index=0, delay=5, value=0, sums=sums)
    plan.start(190, b, input_index=1, delay=9, value=1, sums=sums)

    # a equal to b counts every valid delivery as (v, v)
    plan.start(230, same, input_index=0, delay=5, value=1, sums=sums)
    plan.start(250, same, input_index=1, delay=5, value=0, sums=sums)
    plan.start(270, same, input_index=0, delay=5, value=0, invalid=1, sums=sums)
    plan.start(290, same, input_index=0, delay=5, value=1, sums=sums)

    for c in range(3):
        plan.read_joints(400 + 16 * c, c)
    expected = {400: [0, 1, 1, 1], 416: [1, 0, 0, 2], 432: [0, 1, 1, 1]}
    return plan, expected


def snapshot_words(shots, ones, invalids, sum_i, sum_q):
    words = [shots, ones, invalids]
    for total in (sum_i, sum_q):
        total &= model.MASK64
        words += [total & model.MASK32, total >> 32]
    return words


def stale_plan():
    """Two valid results of one value on one bit in one cycle, one of them stale.

    The older RDO's result is stale because a later RDO took the bit. Only the
    later one's sums may be added. The stale result sits on the lower input for
    bit 4 and on the upper input for bit 9.
    """
    plan = Plan(300)
    stale_sums = (1 << 40, -(1 << 39))
    current_sums = (123456, -654321)
    plan.start(30, 4, input_index=0, delay=30, value=1, sums=stale_sums)
    plan.start(40, 4, input_index=1, delay=20, value=1, sums=current_sums)
    plan.start(100, 9, input_index=1, delay=30, value=0, sums=stale_sums)
    plan.start(110, 9, input_index=0, delay=20, value=0, sums=current_sums)
    plan.read_snapshot(180, 4)
    plan.read_snapshot(220, 9)
    expected = {
        180 + HOST_SPACING: snapshot_words(1, 1, 0, *current_sums),
        220 + HOST_SPACING: snapshot_words(1, 0, 0, *current_sums),
    }
    return plan, expected


def pair_plan():
    """The fresh-flag rule with two inputs, simultaneous and staggered.

    Correlator 0 pairs bits 2 and 6, correlator 1 bits 6 and 2.
    Shot 1: both delivered in one cycle as (1, 0), counted once.
    Shot 2: a delivered, b 17 cycles later, (0, 1), counted on b.
    Shot 3: a delivered twice, then b, (1, 1) with the second a, counted once.
    Shot 4: b delivered, then taken again, and a delivered while b is
    pending, so the count waits for the new b, (0, 0).
    Shot 5: a invalid and b valid in one cycle, both flags clear without a
    count, and a later b alone does not count.
    """
    plan = Plan(600)
    a, b = 2, 6
    sums = (5, -5)
    plan.request(4, 1, PAIR + 0, pair_word(a, b))
    plan.request(8, 1, PAIR + 4, pair_word(b, a))

    plan.start(30, a, input_index=0, delay=10, value=1, sums=sums)
    plan.start(30, b, input_index=1, delay=10, value=0, sums=sums)

    plan.start(70, a, input_index=0, delay=3, value=0, sums=sums)
    plan.start(70, b, input_index=1, delay=20, value=1, sums=sums)

    plan.start(120, a, input_index=0, delay=2, value=0, sums=sums)
    plan.start(130, a, input_index=0, delay=2, value=1, sums=sums)
    plan.start(140, b, input_index=1, delay=2, value=1, sums=sums)

    plan.start(180, b, input_index=1, delay=1, value=1, sums=sums)
    plan.start(190, b, input_index=1, delay=30, value=0, sums=sums)
    plan.start(195, a, input_index=0, delay=2, value=0, sums=sums)

    plan.start(250, a, input_index=0, delay=10, value=0, invalid=1, sums=sums)
    plan.start(250, b, input_index=1, delay=10, value=1, sums=sums)
    plan.start(280, b, input_index=1, delay=5, value=1, sums=sums)

    plan.read_joints(400, 0)
    plan.read_joints(420, 1)
    expected = {400: [1, 1, 1, 1], 420: [1, 1, 1, 1]}
    return plan, expected


def burst_plan(rng, cycles):
    """Bit 0 delivered nearly every cycle from alternating inputs.

    The sums run into positive saturation, down through zero into negative
    saturation and back up, with snapshots read all the way. The outcome
    register drops a result when the next RDO on its bit follows this closely,
    so the plan is run with late results delivered, to keep valid shots on one
    bit in consecutive cycles under test.
    """
    plan = Plan(cycles)
    phase_cycles = cycles // 4
    for t in range(20, cycles - 40):
        if rng.random() < 0.05:
            continue
        sign = 1 if (t // phase_cycles) % 4 in (0, 3) else -1
        if rng.random() < 0.1:
            sign = -sign
        big = rng.randrange(SUM_RANGE - (1 << 24), SUM_RANGE)
        sums = (big if sign > 0 else -big - 1 + (1 << 20), -sign * big)
        invalid = int(rng.random() < 0.02)
        plan.start(t, 0, input_index=t % 2, delay=0,
                   value=0 if invalid else rng.randrange(2), invalid=invalid, sums=sums)
        if rng.random() < 0.3:
            plan.start(t, 1 + rng.randrange(3), input_index=1 - t % 2, delay=0,
                       value=rng.randrange(2), sums=sums)
    plan.request(4, 1, PAIR, pair_word(1, 2))
    plan.request(8, 1, PAIR + 4, pair_word(3, 3))
    t = 100
    while t < cycles - 60:
        plan.request(t, 1, SELECT, rng.choice([0, 0, 0, 1]))
        for offset in SNAPSHOT:
            t += HOST_SPACING
            plan.request(t, 0, offset)
        t += HOST_SPACING
        plan.request(t, 0, JOINT + 4 * rng.randrange(8))
        t += rng.choice([4, 5, 7, 40])
    return plan


# =============================================================================
# Records
# =============================================================================


def pack(fields):
    word = 0
    for value, width in fields:
        word = (word << width) | (value & ((1 << width) - 1))
    return word


class Run:
    """One plan through the outcome register and the models of both widths."""

    def __init__(self, plan, widths, rng, drop_late=True):
        self.plan = plan
        self.rng = rng
        self.outcome = model.Outcome(drop_late)
        self.stats = [model.Stats(width) for width in widths]
        self.schedule = {}
        self.reads = {}
        self.windows_next = [None] * NUM_INPUTS
        self.windows_now = [None] * NUM_INPUTS
        self.window_tag = [0] * NUM_BITS
        self.same_bit_pairs = 0

    def place(self, cycle, input_index, result):
        while True:
            slot = self.schedule.setdefault(cycle, {})
            for index in (input_index, 1 - input_index):
                if index not in slot:
                    slot[index] = result
                    return
            cycle += 1

    def announce(self, t):
        """Ownership for cycle t + 1, with the results of accepted RDOs placed.

        An input starts one window per cycle, so a second RDO for the same
        input in one cycle is refused, as the arbiter would.
        """
        own_next = refuse_next = 0
        self.windows_now = self.windows_next
        self.windows_next = [None] * NUM_INPUTS
        for window in self.windows_now:
            if window is not None:
                self.window_tag[window[0]] = window[1]
        for bit, refused, input_index, delay, value, invalid, sums in self.plan.starts.get(
                t + 1, []):
            mask = 1 << bit
            if own_next & mask:
                continue
            own_next |= mask
            if refused or self.windows_next[input_index] is not None:
                refuse_next |= mask
                continue
            tag = (self.outcome.tag[bit] + 1) % TAG_MOD
            self.windows_next[input_index] = (bit, tag)
            self.place(t + 1 + delay, input_index,
                       {"bit": bit, "value": value, "invalid": invalid, "tag": tag,
                        "sums": sums})
        return own_next, refuse_next

    def results(self, t):
        slot = self.schedule.pop(t, {})
        for orphan in self.plan.orphans.get(t, []):
            free = [i for i in range(NUM_INPUTS) if i not in slot]
            if free:
                slot[self.rng.choice(free)] = self.physical(dict(orphan))
        found = [slot.get(i) for i in range(NUM_INPUTS)]
        first, second = found
        if first and second and first["bit"] == second["bit"]:
            self.same_bit_pairs += 1
        return found

    def physical(self, orphan):
        """An orphan never holds a tag that no window started under.

        After a refused RDO the register's tag has no window, so no result
        can carry it until the tags wrap.
        """
        b = orphan["bit"]
        if orphan["tag"] == self.outcome.tag[b] != self.window_tag[b]:
            orphan["tag"] = (orphan["tag"] + 1) % TAG_MOD
        return orphan

    def records(self):
        rng = self.rng
        out = bytearray(bytes(RECORD_BYTES) * RESET_CYCLES)
        view_before = model.IDLE_VIEW
        answer = (0, [0] * len(self.stats), None)
        for t in range(self.plan.cycles):
            own_next, refuse_next = self.announce(t)
            found = self.results(t)
            view = self.outcome.cycle(own_next, refuse_next, found)
            request = self.plan.requests.get(t)
            responses = [stats.cycle(view_before, request) for stats in self.stats]
            view_before = view

            fields = [(1, 1), (view["valid"], 32), (view["value"], 32), (view["invalid"], 32),
                      (view["pending"], 32), (view["delivered"], 32), (rng.getrandbits(32), 32)]
            for result in reversed(found):
                if result is None:
                    fields += [(0, 1), (rng.getrandbits(59), 59), (rng.getrandbits(48), 48)]
                else:
                    fields += [(1, 1), (result["bit"], 5), (result["value"], 1),
                               (result["invalid"], 1), (result["tag"], 4),
                               (result["sums"][0], 48), (result["sums"][1], 48)]
            for window in reversed(self.windows_now):
                if window is None:
                    fields += [(0, 1), (rng.getrandbits(9), 9)]
                else:
                    fields += [(1, 1), (window[0], 5), (window[1], 4)]
            if request is None:
                fields += [(0, 1), (rng.getrandbits(49), 49)]
            else:
                fields += [(1, 1), (request[0], 1), (BASE + request[1], 16), (request[2], 32)]
            ack, data, asked = answer
            fields += [(1, 1), (ack, 1)] + [(word, 32) for word in reversed(data)]
            fields += [(0 if asked is None else BASE + asked, 16), (0, RECORD_PAD)]
            out += pack(fields).to_bytes(RECORD_BYTES, "big")

            if ack and asked is not None:
                self.reads[t - 1] = data[0]
            answer = (responses[0][0], [response[1] for response in responses],
                      None if request is None else request[1])
        return bytes(out)


# =============================================================================
# Bench runs
# =============================================================================


def run_bench(bench, path, data):
    """Run the bench on one record file; return (ok, report lines)."""
    Path(path).write_bytes(data)
    out = subprocess.run([bench, "+verilator+rand+reset+2", f"+stim={path}",
                          *coverage_args("kq_stats_tb")],
                         capture_output=True, text=True)
    text = out.stdout + out.stderr
    verdicts = [line for line in text.splitlines() if line.startswith(("PASS", "FAIL"))]
    ok = (out.returncode == 0 and len(verdicts) == 1 and verdicts[0].startswith("PASS")
          and "%Error" not in text)
    if ok:
        os.remove(path)
        return ok, []
    report = [f"  bench status {out.returncode}, records kept in {path}"]
    return ok, report + ["  " + line for line in text.splitlines()[-MAX_REPORTS:]]


def directed(name, make, bench, work, widths):
    """Run a directed plan. Each expected list holds reads HOST_SPACING apart."""
    plan, expected = make()
    run = Run(plan, widths, random.Random(0))
    data = run.records()
    problems = []
    for cycle, words in expected.items():
        seen = [run.reads.get(cycle + HOST_SPACING * k) for k in range(len(words))]
        if seen != words:
            problems.append(f"  model reads {seen} at cycle {cycle}, written {words}")
    ok, report = run_bench(bench, f"{work}/{name}.bin", data)
    ok = ok and not problems
    detail = ", ".join(f"cycle {cycle} {words}" for cycle, words in expected.items())
    return ok, [f"{'PASS' if ok else 'FAIL'} {name}: reads {detail}"] + problems + report


def burst(seed, bench, work, widths):
    rng = random.Random(seed)
    run = Run(burst_plan(rng, BURST_CYCLES), widths, rng, drop_late=False)
    data = run.records()
    ok, report = run_bench(bench, f"{work}/burst.bin", data)
    stats = run.stats[0]
    ok = ok and stats.saturations > 0
    summary = (f"{stats.saturations} saturating additions, final sums of bit 0 "
               f"{stats.sums[0][0]} {stats.sums[0][1]}")
    return ok, [f"{'PASS' if ok else 'FAIL'} burst: {summary}"] + report


def random_seed(seed, bench, work, widths):
    rng = random.Random(seed)
    run = Run(random_plan(rng, RANDOM_CYCLES, seed % 3 == 0), widths, rng)
    data = run.records()
    ok, report = run_bench(bench, f"{work}/seed_{seed}.bin", data)
    summary = f"{RANDOM_CYCLES} cycles, {run.same_bit_pairs} cycles with two results on one bit"
    return ok, [f"{'PASS' if ok else 'FAIL'} seed {seed}: {summary}"] + report


def main():
    parser = argparse.ArgumentParser(description="Run the statistics bench.")
    parser.add_argument("--bench", required=True)
    parser.add_argument("--narrow-width", type=int, required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("seeds", type=int, nargs="+")
    args = parser.parse_args()

    widths = [model.REG_WIDTH, args.narrow_width]
    Path(args.work).mkdir(parents=True, exist_ok=True)

    jobs = max(1, min(args.jobs, os.cpu_count() or 1))
    with ProcessPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(burst, 1000, args.bench, args.work, widths),
                   pool.submit(directed, "fresh_pair", fresh_plan, args.bench, args.work, widths),
                   pool.submit(directed, "pair_order", order_plan, args.bench, args.work, widths),
                   pool.submit(directed, "pair_fresh_rule", pair_plan, args.bench, args.work, widths),
                   pool.submit(directed, "stale_same_value", stale_plan, args.bench, args.work,
                               widths)]
        futures += [pool.submit(random_seed, seed, args.bench, args.work, widths)
                    for seed in args.seeds]
        passed = failed = 0
        for future in futures:
            ok, lines = future.result()
            print("\n".join(lines), flush=True)
            passed += ok
            failed += not ok

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
