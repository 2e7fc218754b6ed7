# =============================================================================
# ro_float.py : double-precision discriminators for the agreement check
# =============================================================================

import numpy as np

SINE_FULL = 131071.0
PHASE_SPAN = 2.0**32


def nco_phases(cycles, clear_cycle, increment):
    """Ideal phases in radians of both samples of each ADC cycle.

    The accumulator is zero in the cycle after the clear pulse and advances
    by two increments per cycle.
    """
    count = 2 * (np.asarray(cycles, dtype=np.int64) - clear_cycle - 1)
    steps = np.stack((count, count + 1), axis=-1).astype(np.uint64)
    turns = (steps * np.uint64(increment)) % np.uint64(2**32)
    return 2 * np.pi * turns.astype(np.float64) / PHASE_SPAN


def reflect_value(samples, weights, phases, input_shift, rotation, output_shift):
    """Discriminator value per shot, in units of its LSB.

    samples, weights and phases hold one row per shot. rotation is the
    (c, s) pair of the set as signed integers.
    """
    x = np.asarray(samples, dtype=np.float64)
    reference = np.asarray(weights, dtype=np.float64) * SINE_FULL / 2.0**16
    sum_i = np.sum(x * reference * np.cos(phases), axis=-1) / 2.0**input_shift
    sum_q = -np.sum(x * reference * np.sin(phases), axis=-1) / 2.0**input_shift
    c, s = rotation
    return (sum_i * c - sum_q * s) / 2.0 ** (15 + output_shift)


def charge_values(samples, length_log2):
    """Moving averages over 2^k samples, from the first full average on."""
    x = np.asarray(samples, dtype=np.float64)
    span = 1 << length_log2
    total = np.concatenate((np.zeros(x.shape[:-1] + (1,)), np.cumsum(x, axis=-1)), axis=-1)
    return (total[..., span:] - total[..., :-span]) / span


def charge_outcome(averages, threshold, polarity, dwell):
    """Outcome per shot: a run of at least dwell averages past the threshold."""
    past = averages < threshold if polarity else averages > threshold
    run = np.zeros(past.shape[0], dtype=np.int64)
    longest = np.zeros(past.shape[0], dtype=np.int64)
    for column in range(past.shape[1]):
        run = np.where(past[:, column], run + 1, 0)
        longest = np.maximum(longest, run)
    return (longest >= max(dwell, 1)).astype(np.int64)
