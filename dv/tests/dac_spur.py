#!/usr/bin/env python3
# =============================================================================
# dac_spur.py : worst NCO spur at the DAC ports of the top level
# =============================================================================

import argparse
import subprocess
import sys
from pathlib import Path

import numpy as np

SAMPLES         = 65536
CYCLES          = SAMPLES // 4
SAMPLE_RATE_MHZ = 1280.0
FREQ_BITS       = 28
TARGET_DBC      = -90.0
CHANNELS        = 8

# Same window, padding and lobe as the NCO unit measurement, so the two
# figures compare directly.
KAISER_BETA = 20.0
PAD         = 2
LOBE_BINS   = 8

CAL_DBC          = -100.0
CAL_TOLERANCE_DB = 0.5

FULL_SCALE = 32767

# The pulse starts one cycle after the START and reaches the ports L_OUT
# later. The capture starts once the 16 FIR taps have filled.
CAPTURE_FROM = 40
PULSE_CYCLES = CYCLES + 200

# Quadrature correction, offsets and FIR taps of a calibrated channel. The
# matrix backs off by about 1 dB so that no sample clips.
REAL_COEFS = (
    "qmc=14418,492,-328,14746 offset=37,-21 "
    "fir_i=15565,983,-328,164 fir_q=15401,819,-246,197"
)


def read_words(path):
    words = []
    with open(path) as cases:
        for line in cases:
            text = line.split("#", 1)[0].strip()
            if text:
                words.append(int(text, 16))
    return words


def to_mhz(freq):
    signed = freq - (1 << FREQ_BITS) if freq >> (FREQ_BITS - 1) else freq
    return signed * SAMPLE_RATE_MHZ / (1 << FREQ_BITS)


# =============================================================================
# Spectrum
# =============================================================================

WINDOW   = np.kaiser(SAMPLES, KAISER_BETA)
FFT_SIZE = PAD * SAMPLES
BIN_MHZ  = SAMPLE_RATE_MHZ / FFT_SIZE


def signed_bins(bins):
    return (bins + FFT_SIZE // 2) % FFT_SIZE - FFT_SIZE // 2


def lobe(centre):
    distance = np.abs(signed_bins(np.arange(FFT_SIZE) - centre))
    return distance <= LOBE_BINS * PAD


def spectrum(i_samples, q_samples):
    values = (i_samples.astype(float) + 1j * q_samples.astype(float)) * WINDOW
    return np.abs(np.fft.fft(values, FFT_SIZE)) ** 2


def worst_spur(power, excluded=()):
    """Largest bin outside the carrier lobe and the excluded lobes, in dBc."""
    carrier = int(np.argmax(power))
    outside = np.where(lobe(carrier), 0.0, power)
    for centre in excluded:
        outside = np.where(lobe(centre), 0.0, outside)
    spur = int(np.argmax(outside))
    return (10 * np.log10(outside[spur] / power[carrier]),
            signed_bins(spur - carrier) * BIN_MHZ, carrier)


def lobe_level(power, centre, carrier):
    return 10 * np.log10(np.max(np.where(lobe(centre), power, 0.0)) / power[carrier])


def calibration_error():
    """Measure a known spur between padded bins, ten bins from the carrier."""
    n = np.arange(SAMPLES)
    carrier = 0.1234567
    spur = carrier + (10 + 1 / (2 * PAD)) / SAMPLES
    tone = np.exp(2j * np.pi * carrier * n) + 10 ** (CAL_DBC / 20) * np.exp(2j * np.pi * spur * n)
    measured, _, _ = worst_spur(spectrum(tone.real, tone.imag))
    return measured - CAL_DBC


# =============================================================================
# Test program
# =============================================================================


def batches(freqs):
    return [freqs[first:first + CHANNELS] for first in range(0, len(freqs), CHANNELS)]


def write_test(path, freqs, work):
    """One .kqt that plays every frequency at identity, then with coefficients."""
    lines = ["limit 1000000"]
    for variant in ("identity", "real"):
        if variant == "real":
            lines += [f"coef ch={channel} {REAL_COEFS}" for channel in range(CHANNELS)]
        for index, batch in enumerate(batches(freqs)):
            mask = (1 << len(batch)) - 1
            for channel, freq in enumerate(batch):
                lines += [f"prog ch={channel} bank=0",
                          f"  stf freq=0x{freq:07x} dur=1 silent=1",
                          f"  sta amp={FULL_SCALE} dur={PULSE_CYCLES}",
                          "  end",
                          "endprog"]
            lines += [f"start ch=0x{mask:02x} clear=1",
                      f"until start+{CAPTURE_FROM}",
                      f"capture ch=0x{mask:02x} cycles={CYCLES} file={work / f'{variant}_{index}.npy'}",
                      "settle"]
    path.write_text("\n".join(lines) + "\n")


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--harness", default="build/harness/kq_harness")
    parser.add_argument("--work", default="build/dac_spur")
    parser.add_argument("--freqs", default="dv/tests/cases/nco_spur_freqs.txt")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    error = calibration_error()
    if abs(error) > CAL_TOLERANCE_DB:
        print(f"FAIL dac_spur: a {CAL_DBC:.0f} dBc test tone reads {error:+.2f} dB off")
        return 1

    freqs = read_words(args.freqs)
    if not freqs:
        print(f"FAIL dac_spur: no frequencies in {args.freqs}")
        return 1

    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    for old in work.glob("*.npy"):
        old.unlink()
    write_test(work / "dac_spur.kqt", freqs, work)
    run = subprocess.run([args.harness, "+verilator+rand+reset+2", "--test", "dac_spur",
                          "--cases", str(work), "--seed", str(args.seed)],
                         capture_output=True, text=True)
    tail = run.stdout.strip().splitlines()[-3:]
    if run.returncode != 0:
        print("\n".join(tail))
        print(f"FAIL dac_spur: the harness exited with status {run.returncode}")
        return 1
    print(tail[-1])

    print(f"{'F':>9} {'f (MHz)':>10} {'identity':>9} {'coefs':>9} {'image':>8} {'DC':>8}")
    worst = {"identity": (-np.inf, 0.0), "real": (-np.inf, 0.0)}
    rows = {}
    for variant in ("identity", "real"):
        for index, batch in enumerate(batches(freqs)):
            path = work / f"{variant}_{index}.npy"
            if not path.exists():
                print(f"FAIL dac_spur: capture {path.name} is missing")
                return 1
            data = np.load(path)
            if data.shape != (SAMPLES, len(batch), 2):
                print(f"FAIL dac_spur: capture {path.name} has shape {data.shape}")
                return 1
            for channel, freq in enumerate(batch):
                power = spectrum(data[:, channel, 0], data[:, channel, 1])
                if variant == "identity":
                    level, _, _ = worst_spur(power)
                    rows[freq] = [level]
                else:
                    # The matrix puts a deliberate image at -f and the offsets a
                    # tone at 0 Hz, so both lobes are reported on their own.
                    carrier = int(np.argmax(power))
                    image = (-carrier) % FFT_SIZE
                    level, _, _ = worst_spur(power, excluded=(image, 0))
                    rows[freq] += [level, lobe_level(power, image, carrier),
                                   lobe_level(power, 0, carrier)]
                if level > worst[variant][0]:
                    worst[variant] = (level, to_mhz(freq))

    for freq in freqs:
        identity, real, image, dc = rows[freq]
        print(f"0x{freq:07x} {to_mhz(freq):10.3f} {identity:9.1f} {real:9.1f} {image:8.1f} {dc:8.1f}")
    for variant, name in (("identity", "identity conditioning"), ("real", "with coefficients")):
        level, mhz = worst[variant]
        print(f"dac spur, {name}: worst {level:.1f} dBc at f={mhz:.3f} MHz over {len(freqs)} "
              f"frequencies, target {TARGET_DBC:.0f} dBc")

    failed = max(worst["identity"][0], worst["real"][0]) > TARGET_DBC
    print(f"{'FAIL' if failed else 'PASS'} dac_spur: {len(freqs)} frequencies, 2 settings")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
