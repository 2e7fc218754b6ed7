#!/usr/bin/env python3
# =============================================================================
# nco_spur.py : worst NCO spur over the test frequencies
# =============================================================================

import argparse
import sys

import numpy as np

import nco_model as model

SAMPLES         = 65536
CYCLES          = SAMPLES // model.LANES
SAMPLE_RATE_MHZ = 1280.0
TARGET_DBC      = -90.0

# Kaiser beta 20 keeps the sidelobes below -160 dB, far under the quantization
# spurs. Zero padding by two limits the scalloping loss to 0.13 dB.
KAISER_BETA = 20.0
PAD         = 2
LOBE_BINS   = 8

CAL_DBC          = -100.0
CAL_TOLERANCE_DB = 0.5

FULL_SCALE_AMP = 32767
FLAT_ENVELOPE  = 32768
MAGNITUDE      = int(model.sat16(model.rnd(FULL_SCALE_AMP * FLAT_ENVELOPE, 15)))


def read_words(path):
    words = []
    with open(path) as cases:
        for line in cases:
            text = line.split("#", 1)[0].strip()
            if text:
                words.append(int(text, 16))
    return words


def to_mhz(freq):
    signed = freq - (1 << model.FREQ_BITS) if freq >> (model.FREQ_BITS - 1) else freq
    return signed * SAMPLE_RATE_MHZ / (1 << model.FREQ_BITS)


# =============================================================================
# Spectrum
# =============================================================================

WINDOW   = np.kaiser(SAMPLES, KAISER_BETA)
FFT_SIZE = PAD * SAMPLES
BIN_MHZ  = SAMPLE_RATE_MHZ / FFT_SIZE


def signed_bins(bins):
    return (bins + FFT_SIZE // 2) % FFT_SIZE - FFT_SIZE // 2


def worst_spur(i_samples, q_samples):
    """Return the largest bin outside the carrier lobe in dBc, and its offset in MHz."""
    spectrum = np.fft.fft((i_samples + 1j * q_samples) * WINDOW, FFT_SIZE)
    power = np.abs(spectrum) ** 2
    carrier = int(np.argmax(power))
    distance = np.abs(signed_bins(np.arange(FFT_SIZE) - carrier))
    outside = np.where(distance > LOBE_BINS * PAD, power, 0.0)
    spur = int(np.argmax(outside))
    return 10 * np.log10(outside[spur] / power[carrier]), signed_bins(spur - carrier) * BIN_MHZ


def calibration_error():
    """Measure a known spur between padded bins, ten bins from the carrier."""
    n = np.arange(SAMPLES)
    carrier = 0.1234567
    spur = carrier + (10 + 1 / (2 * PAD)) / SAMPLES
    tone = np.exp(2j * np.pi * carrier * n) + 10 ** (CAL_DBC / 20) * np.exp(2j * np.pi * spur * n)
    measured, _ = worst_spur(tone.real, tone.imag)
    return measured - CAL_DBC


def ideal_output(phase):
    angle = 2 * np.pi * phase / model.PHASE_MOD
    i_samples = model.sat16(np.floor(MAGNITUDE * np.cos(angle) + 0.5))
    q_samples = model.sat16(np.floor(MAGNITUDE * np.sin(angle) + 0.5))
    return i_samples, q_samples


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bench", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    error = calibration_error()
    if abs(error) > CAL_TOLERANCE_DB:
        print(f"FAIL nco_spur: a {CAL_DBC:.0f} dBc test tone reads {error:+.2f} dB off")
        return 1

    freqs = read_words(args.cases)
    if not freqs:
        print(f"FAIL nco_spur: no frequencies in {args.cases}")
        return 1

    words = model.held_frequency_program(freqs, CYCLES, FULL_SCALE_AMP)
    try:
        cosine, sine = model.simulate(args.bench, words, args.work, "spur", args.seed)
    except RuntimeError as error:
        print(f"FAIL nco_spur: {error}")
        return 1

    print(f"{'F':>9} {'f (MHz)':>10} {'design':>8} {'formula':>8} {'ideal':>8} "
          f"{'offset (MHz)':>13}")
    worst = (-np.inf, 0.0)
    worst_formula = worst_ideal = -np.inf
    mismatches = 0
    for index, freq in enumerate(freqs):
        design_cos = model.held_frequency_capture(cosine, index, CYCLES)
        design_sin = model.held_frequency_capture(sine, index, CYCLES)
        phase = model.held_frequency_phases(freq, SAMPLES)
        want_sin, want_cos = model.sincos(phase)
        mismatches += int(np.count_nonzero((design_cos != want_cos) | (design_sin != want_sin)))

        design, spur_mhz = worst_spur(*model.mix(MAGNITUDE, design_sin, design_cos))
        formula, _ = worst_spur(*model.mix(MAGNITUDE, want_sin, want_cos))
        ideal, _ = worst_spur(*ideal_output(phase))
        print(f"0x{freq:07x} {to_mhz(freq):10.3f} {design:8.1f} {formula:8.1f} {ideal:8.1f} "
              f"{spur_mhz:13.3f}")

        if design > worst[0]:
            worst = (design, to_mhz(freq))
        worst_formula = max(worst_formula, formula)
        worst_ideal = max(worst_ideal, ideal)

    print(f"formula alone: worst {worst_formula:.1f} dBc, ideal NCO with 16-bit output: "
          f"worst {worst_ideal:.1f} dBc")
    print(f"phasor samples differing from the formula: {mismatches}")
    print(f"nco spur: worst {worst[0]:.1f} dBc at f={worst[1]:.3f} MHz, "
          f"target {TARGET_DBC:.0f} dBc")

    failed = mismatches != 0 or worst[0] > TARGET_DBC
    print(f"{'FAIL' if failed else 'PASS'} nco_spur: {len(freqs)} frequencies")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
