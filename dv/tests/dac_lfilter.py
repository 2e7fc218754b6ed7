#!/usr/bin/env python3
# =============================================================================
# dac_lfilter.py : DAC stream of a DC pulse against SciPy lfilter
# =============================================================================

import argparse
import math
import subprocess
import sys
from pathlib import Path

import numpy as np
from scipy import signal

LANES          = 4
TOLERANCE_LSB  = 0.53125
CAPTURE_CYCLES = 1600
LEVEL          = 6000
SLEW           = 300

FIR_TAPS = [15565, 983, -328, 164]

# Section 1 is the exact inverse of a one-pole bias tee (an integrator with
# gain 1/alpha - 1), section 2 a droop of 300 samples with a small gain.
BIAS_TEE_TAU = 2000.0
DROOP_TAU    = 300.0
DROOP_GAIN   = 0.004

DECAY_SCALE = 2.0 ** -26
GAIN_SCALE  = 2.0 ** -32


def section_codes(tau, gain):
    """Decay and gain codes as software computes them."""
    pole = math.exp(-1.0 / tau)
    decays = [round((1 - pole ** (p + 1)) / DECAY_SCALE) for p in range(LANES)]
    gains = [round(gain * pole ** m / GAIN_SCALE) for m in range(LANES)]
    return decays, gains


def bias_tee_codes(tau):
    alpha = math.exp(-1.0 / tau)
    return [0] * LANES, [round((1 / alpha - 1) / GAIN_SCALE)] * LANES


SECTIONS = [bias_tee_codes(BIAS_TEE_TAU), section_codes(DROOP_TAU, DROOP_GAIN)]


# =============================================================================
# Reference
# =============================================================================


def fir(x):
    """FIR of the specification, from lfilter on exact dyadic taps."""
    taps = np.array(FIR_TAPS, dtype=float) / 16384.0
    return np.floor(signal.lfilter(taps, [1.0], x) + 0.5)


def section(x2, decays, gains):
    """Look-ahead section in real arithmetic on the programmed codes.

    The state of cycle t follows s(t) = A[3] s(t-1) + sum_m B[3-m] x_m(t),
    a first-order recursion at the cycle rate, and lane p adds
    A[p] s(t-1) + sum_{m<=p} B[p-m] x_m(t).
    """
    poles = 1.0 - np.array(decays, dtype=float) * DECAY_SCALE
    gains = np.array(gains, dtype=float) * GAIN_SCALE
    blocks = x2.reshape(-1, LANES)
    drive = sum(gains[LANES - 1 - m] * blocks[:, m] for m in range(LANES))
    state = signal.lfilter([1.0], [1.0, -poles[LANES - 1]], drive)
    previous = np.concatenate(([0.0], state[:-1]))
    out = np.zeros_like(blocks)
    for p in range(LANES):
        out[:, p] = poles[p] * previous + sum(gains[p - m] * blocks[:, m] for m in range(p + 1))
    return out.reshape(-1)


# =============================================================================
# Test program
# =============================================================================


def pair(low, high):
    return (low & 0xFFFF) | (high & 0xFFFF) << 16


def write_test(path, capture):
    lines = []
    for channel in (0, 1):
        lines += [f"write CH[{channel}].CTRL MODE=DC", f"write CH[{channel}].SLEW {SLEW}"]
    taps = FIR_TAPS + [0] * (16 - len(FIR_TAPS))
    for index in range(8):
        lines.append(f"write CH[1].FIR_I[{index}] 0x{pair(taps[2 * index], taps[2 * index + 1]):08x}")
    for number, (decays, gains) in enumerate(SECTIONS, start=1):
        for p in range(LANES):
            lines.append(f"write CH[1].IIR_D{number}[{p}] {decays[p]}")
            lines.append(f"write CH[1].IIR_B{number}[{p}] 0x{gains[p] & 0x3FFFFFFF:08x}")
    for channel in (0, 1):
        lines += [f"prog ch={channel} bank=0",
                  "  wait dur=10",
                  f"  sta amp={LEVEL} dur=700",
                  "  sta amp=0 dur=1000",
                  "  end",
                  "endprog"]
    lines += ["start ch=0x03",
              f"capture ch=0x03 cycles={CAPTURE_CYCLES} file={capture}",
              "settle"]
    path.write_text("\n".join(lines) + "\n")


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--harness", default="build/harness/kq_harness")
    parser.add_argument("--work", default="build/dac_lfilter")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    capture = work / "pulse.npy"
    capture.unlink(missing_ok=True)
    write_test(work / "dac_lfilter.kqt", capture)
    run = subprocess.run([args.harness, "+verilator+rand+reset+2", "--test", "dac_lfilter",
                          "--cases", str(work), "--seed", str(args.seed)],
                         capture_output=True, text=True)
    tail = run.stdout.strip().splitlines()[-3:]
    print("\n".join(tail))
    if not capture.exists():
        print("FAIL dac_lfilter: no capture")
        return 1
    data = np.load(capture).astype(float)
    if data.shape != (CAPTURE_CYCLES * LANES, 2, 2):
        print(f"FAIL dac_lfilter: capture has shape {data.shape}")
        return 1

    # Channel 0 runs at identity, so its stream is the chain's input. The
    # capture starts before either channel runs, on a cycle boundary, with
    # every filter state at zero.
    x = data[:, 0, 0]
    seen = data[:, 1, 0]
    if np.max(np.abs(x)) < LEVEL * 0.9 or x[0] != 0:
        print("FAIL dac_lfilter: the captured pulse is not the one programmed")
        return 1
    x2 = fir(x)
    expected = x2 + section(x2, *SECTIONS[0]) + section(x2, *SECTIONS[1])
    if np.max(np.abs(expected)) >= 32767:
        print("FAIL dac_lfilter: the reference leaves 16 bits, so the tolerance does not hold")
        return 1
    error = np.abs(seen - expected)
    worst = int(np.argmax(error))
    print(f"dac lfilter: {len(x)} samples, worst difference {error[worst]:.4f} LSB at sample "
          f"{worst} (seen {seen[worst]:.0f}, reference {expected[worst]:.4f}), tolerance "
          f"{TOLERANCE_LSB} LSB, peak correction {np.max(np.abs(expected - x2)):.1f} LSB")
    failed = run.returncode != 0 or error[worst] > TOLERANCE_LSB
    print(f"{'FAIL' if failed else 'PASS'} dac_lfilter: FIR and two IIR sections on a DC pulse")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
