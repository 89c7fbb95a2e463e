#!/usr/bin/env python3
"""Correlation loss of an E1C or L1C pilot job against a fine grid, by points per chip of the FFT grid."""

import argparse
import sys

import numpy as np

SAMPLES_PER_CHIP = 48  # fine sampling, divisible by 12 for the BOC(6,1) half-chips
WEIGHT_A = np.sqrt(10 / 11)
WEIGHT_B = np.sqrt(1 / 11)
TMBOC_CHIPS = (0, 4, 6, 29)  # BOC(6,1) chips of each 33 at the reset of TMBOC_MASK


def pilot_signal(code, delay):
    """E1C component with its CBOC weights, delayed by `delay` samples, one code period."""
    phase = (np.arange(len(code) * SAMPLES_PER_CHIP) - delay) % (len(code) * SAMPLES_PER_CHIP)
    chip = phase // SAMPLES_PER_CHIP
    within = phase % SAMPLES_PER_CHIP
    boc11 = np.where(within < SAMPLES_PER_CHIP // 2, 1.0, -1.0)
    boc61 = np.where((within * 12 // SAMPLES_PER_CHIP) % 2 == 0, 1.0, -1.0)
    return -code[chip] * (WEIGHT_A * boc11 - WEIGHT_B * boc61)


def replica(code):
    """E1C code times BOC(1,1), as the replica builder forms it, one code period."""
    within = np.arange(len(code) * SAMPLES_PER_CHIP) % SAMPLES_PER_CHIP
    boc11 = np.where(within < SAMPLES_PER_CHIP // 2, 1.0, -1.0)
    return np.repeat(code, SAMPLES_PER_CHIP) * boc11


def tmboc(code, delay):
    """L1C pilot code times its TMBOC subcarrier, delayed by `delay` samples, one code period.

    The replica builder forms the same waveform, so it serves as signal and replica."""
    phase = (np.arange(len(code) * SAMPLES_PER_CHIP) - delay) % (len(code) * SAMPLES_PER_CHIP)
    chip = phase // SAMPLES_PER_CHIP
    within = phase % SAMPLES_PER_CHIP
    boc11 = np.where(within < SAMPLES_PER_CHIP // 2, 1.0, -1.0)
    boc61 = np.where((within * 12 // SAMPLES_PER_CHIP) % 2 == 0, 1.0, -1.0)
    return code[chip] * np.where(np.isin(chip % 33, TMBOC_CHIPS), boc61, boc11)


def grid_snr(signal, reference, points_per_chip):
    """Peak SNR of the point-summed correlation for unit white noise on every fine sample.

    Over lags below N/2 the zero-padded E1C correlation is the circular correlation of one code
    period, so one period is enough here."""
    width = SAMPLES_PER_CHIP // points_per_chip
    capture = signal.reshape(-1, width).sum(axis=1)
    local = reference.reshape(-1, width).sum(axis=1)
    correlation = np.fft.ifft(np.fft.fft(capture) * np.conj(np.fft.fft(local))).real
    return np.max(correlation ** 2) / (width * np.sum(local ** 2))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--signal", choices=("e1c", "l1c"), default="e1c")
    parser.add_argument("--chips", type=int, help="code length, 4,092 for E1C and 10,230 for L1C by default")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--limit", type=float, default=1.0, help="largest loss in dB")
    args = parser.parse_args()

    chips = args.chips or (4092 if args.signal == "e1c" else 10230)
    if args.signal == "e1c":
        signal = pilot_signal
        reference_of = replica
    else:
        signal = tmboc
        reference_of = lambda code: tmboc(code, 0)

    rng = np.random.default_rng(args.seed)
    code = rng.choice([-1.0, 1.0], size=chips)
    shift = int(rng.integers(chips)) * SAMPLES_PER_CHIP
    reference = reference_of(code)

    # The fine grid takes one point per sample at the true delay.
    fine = grid_snr(signal(code, shift), reference, SAMPLES_PER_CHIP)

    # At one point per chip the BOC(1,1) replica sums to zero in every point, so the table starts at 2.
    print("points per chip | worst loss (dB) | average loss (dB)")
    fewest_worst = None
    fewest_average = None
    for points_per_chip in (2, 3, 4, 6, 8, 12, 16, 24):
        width = SAMPLES_PER_CHIP // points_per_chip
        ratios = np.array([grid_snr(signal(code, shift + offset), reference, points_per_chip) / fine
                           for offset in range(width)])
        worst = -10 * np.log10(ratios.min())
        average = -10 * np.log10(ratios.mean())
        print(f"{points_per_chip:15d} | {worst:15.2f} | {average:17.2f}")
        if fewest_worst is None and worst <= args.limit:
            fewest_worst = points_per_chip
        if fewest_average is None and average <= args.limit:
            fewest_average = points_per_chip
    print(f"fewest points per chip within {args.limit} dB: {fewest_average} on average over the code phase, "
          f"{fewest_worst} at every code phase")
    return 0


if __name__ == "__main__":
    sys.exit(main())
