#!/usr/bin/env python3

import argparse
import os
import sys
from concurrent.futures import ProcessPoolExecutor
from functools import partial
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "fft"))

import accuracy  # noqa: E402
import fft_ref  # noqa: E402

WIDTH = 8
TOP = (1 << (WIDTH - 1)) - 1
SPUR_LAGS = 4  # lags 0 to 3 carry the rounding-bias spur

# Every variant keeps 8-bit I and Q in every buffer. Block scaling takes the largest of max(|I|, |Q|) or of
# |I| + |Q| over the buffer, with `headroom` bits for radix 4 and `headroom2` for radix 2. The first inverse pass
# takes its shift from one of:
#   bound      bX + bR + 1 less `credit` bits (the specified rule when credit is 0), with the pass headroom
#   oracle     the largest Z of the same bin, which the hardware cannot know in time
#   calibrated the largest Z of the first bin, measured by one read-only pass at job start, for every bin
#   previous   the largest Z of the previous bin, and of the calibration pass for the first bin
#   energy     sums of squares of the X and R words, accumulated while the last forward pass writes them; the
#              pass output rms is then near 2^(target / 2)
# The three measured rules use `first_headroom` in place of the pass headroom.
FIRST_BUILD = dict(headroom=3, headroom2=2, measure="max", first="bound", credit=0, first_headroom=3, target=0,
                   replica_shift=0, rounding="up")
SPECIFIED_CHANGES = dict(headroom=2, headroom2=1, measure="sum", first="energy", target=8, replica_shift=6,
                         rounding="even")
SPECIFIED = dict(FIRST_BUILD, **SPECIFIED_CHANGES)
VARIANTS = [
    ("specified", SPECIFIED_CHANGES),
    ("specified, headroom 3", dict(SPECIFIED_CHANGES, headroom=3, headroom2=2)),
    ("specified, energy 10", dict(SPECIFIED_CHANGES, target=10)),
    ("first build", {}),
    ("round half even", dict(rounding="even")),
    ("replica << 6", dict(replica_shift=6)),
    ("headroom 2", dict(headroom=2)),
    ("bound less 3", dict(credit=3)),
    ("bound less 3, even", dict(credit=3, rounding="even")),
    ("oracle", dict(first="oracle")),
    ("oracle, even", dict(first="oracle", rounding="even")),
    ("energy 8", dict(first="energy", target=8)),
    ("energy 8, even", dict(first="energy", target=8, rounding="even")),
    ("energy 8, replica << 6, even", dict(first="energy", target=8, replica_shift=6, rounding="even")),
    ("energy 8, headroom 2, even", dict(first="energy", target=8, headroom=2, rounding="even")),
    ("energy 8, replica << 6, headroom 2", dict(first="energy", target=8, replica_shift=6, headroom=2)),
    ("energy 8, replica << 6, headroom 2, even", dict(first="energy", target=8, replica_shift=6, headroom=2,
                                                     rounding="even")),
    ("energy 6, replica << 6, headroom 2, even", dict(first="energy", target=6, replica_shift=6, headroom=2,
                                                     rounding="even")),
    ("energy 10, replica << 6, headroom 2, even", dict(first="energy", target=10, replica_shift=6, headroom=2,
                                                      rounding="even")),
    ("calibrated, replica << 6, headroom 2, even", dict(first="calibrated", first_headroom=1, replica_shift=6,
                                                        headroom=2, rounding="even")),
    ("previous, replica << 6, headroom 2, even", dict(first="previous", first_headroom=1, replica_shift=6,
                                                      headroom=2, rounding="even")),
    ("oracle, replica << 6, headroom 2, even", dict(first="oracle", first_headroom=1, replica_shift=6, headroom=2,
                                                    rounding="even")),
]


def plan_of(points):
    log2n = int(np.log2(points))
    return ([("radix2", points)] if log2n % 2 else []) + \
        [("radix4", points >> (log2n % 2) >> (2 * j)) for j in range(log2n // 2)]


def largest(re, im, measure="max"):
    if measure == "sum":
        return int(np.max(np.abs(re) + np.abs(im)))
    return int(max(np.max(np.abs(re)), np.max(np.abs(im))))


def scale_out(v_re, v_im, twiddle, shift, rounding, count):
    """sat8((v W + 2^(13+sh)) >>> (14+sh)) rounding half up, or half to even with a constant of
    2^(13+sh) - 1 + bit (14+sh) of v W."""
    drop = 14 + shift
    out = []
    for product in (v_re * fft_ref.TWIDDLE_RE[twiddle] - v_im * fft_ref.TWIDDLE_IM[twiddle],
                    v_re * fft_ref.TWIDDLE_IM[twiddle] + v_im * fft_ref.TWIDDLE_RE[twiddle]):
        constant = 1 << (drop - 1)
        if rounding == "even":
            constant = constant - 1 + ((product >> drop) & 1)
        value = (product + constant) >> drop
        count[0] += int(np.count_nonzero((value > TOP) | (value < -TOP - 1)))
        out.append(np.clip(value, -TOP - 1, TOP))
    return out


def transform(re, im, exponent, headroom, headroom2, measure, rounding, count, first_bits=None,
              first_headroom=None):
    """One transform with 8-bit words; output at digit-reversed positions."""
    points = len(re)
    for index, (kind, block) in enumerate(plan_of(points)):
        if index == 0 and first_bits is not None:
            bits, gain = first_bits, first_headroom
        else:
            bits, gain = largest(re, im, measure).bit_length(), headroom2 if kind == "radix2" else headroom
        shift = max(0, bits + gain - (WIDTH - 1))
        exponent += shift
        out_re = np.empty_like(re)
        out_im = np.empty_like(im)
        if kind == "radix2":
            half = points // 2
            k = np.arange(half)
            sums = [(re[k] + re[k + half], im[k] + im[k + half], 0 * k, k),
                    (re[k] - re[k + half], im[k] - im[k + half], k * 65536 // points, k + half)]
        else:
            quarter = block // 4
            every = np.arange(points)
            k = every % block
            base = (every - k)[k < quarter]
            k = k[k < quarter]
            a_re = [re[base + k + i * quarter] for i in range(4)]
            a_im = [im[base + k + i * quarter] for i in range(4)]
            step = k * (65536 // block)
            sums = [
                (a_re[0] + a_re[1] + a_re[2] + a_re[3], a_im[0] + a_im[1] + a_im[2] + a_im[3], 0 * step, base + k),
                (a_re[0] + a_im[1] - a_re[2] - a_im[3], a_im[0] - a_re[1] - a_im[2] + a_re[3], step,
                 base + k + quarter),
                (a_re[0] - a_re[1] + a_re[2] - a_re[3], a_im[0] - a_im[1] + a_im[2] - a_im[3], 2 * step,
                 base + k + 2 * quarter),
                (a_re[0] - a_im[1] - a_re[2] + a_im[3], a_im[0] + a_re[1] - a_im[2] - a_re[3], 3 * step,
                 base + k + 3 * quarter),
            ]
        for v_re, v_im, twiddle, target in sums:
            out_re[target], out_im[target] = scale_out(v_re, v_im, twiddle, shift, rounding, count)
        re, im = out_re, out_im
    return exponent, re, im


def search(capture, replica, headroom, headroom2, measure, first, credit, first_headroom, target, replica_shift,
           rounding):
    """Power of every bin by lag, aligned to one scale, and the saturated components."""
    points = len(capture)
    lags = fft_ref.lag_of_position(points)
    position = np.empty(points, dtype=np.int64)
    position[lags] = np.arange(points)
    count = [0]
    exp_x, x_re, x_im = transform(np.real(capture).astype(np.int64), np.imag(capture).astype(np.int64), 0,
                                  headroom, headroom2, measure, rounding, count)
    replica_re = np.clip(np.real(replica).astype(np.int64) << replica_shift, -TOP - 1, TOP)
    replica_im = np.clip(np.imag(replica).astype(np.int64) << replica_shift, -TOP - 1, TOP)
    exp_r, r_re, r_im = transform(replica_re, replica_im, 0, headroom, headroom2, measure, rounding, count)

    # First inverse shift known before each bin
    bound = largest(x_re, x_im, measure).bit_length() + largest(r_re, r_im, measure).bit_length() + 1 - credit
    energy_x = int(np.sum(x_re ** 2 + x_im ** 2))
    energy_r = int(np.sum(r_re ** 2 + r_im ** 2))
    log2n = int(np.log2(points))
    k = np.arange(points)
    bins = range(accuracy.BIN_FIRST, accuracy.BIN_FIRST + accuracy.BIN_COUNT)

    def product(m):
        xr = x_re[position[(k + m) % points]]
        xi = x_im[position[(k + m) % points]]
        rr = r_re[position[k]]
        ri = r_im[position[k]]
        return xr * rr + xi * ri, xr * ri - xi * rr

    carried = largest(*product(accuracy.BIN_FIRST), measure).bit_length()
    power = np.empty((accuracy.BIN_COUNT, points))
    for index, m in enumerate(bins):
        z_re, z_im = product(m)
        actual = largest(z_re, z_im, measure).bit_length()
        gain = first_headroom
        if first == "bound":
            bits, gain = bound, headroom
        elif first == "oracle":
            bits = actual
        elif first in ("calibrated", "previous"):
            bits = carried
        else:
            bits, gain = (energy_x.bit_length() + energy_r.bit_length() - 2 * log2n + 1 - target) >> 1, WIDTH - 1
        if first == "previous":
            carried = actual
        exponent, out_re, out_im = transform(z_re, z_im, exp_x + exp_r, headroom, headroom2, measure, rounding,
                                             count, bits, gain)
        by_lag = np.empty(points)
        by_lag[lags] = (out_re.astype(float) ** 2 + out_im.astype(float) ** 2) * 4.0 ** exponent
        power[index] = by_lag
    return power, count[0]


def measure(variant, cases):
    name, changes = variant
    settings = dict(FIRST_BUILD, **changes)
    loss = []
    spur = []
    saturated = 0
    same_point = same_sample = within = within_sample = spur_peaks = 0
    for capture, replica, exact in cases:
        power, count = search(capture, replica, **settings)
        saturated += count
        top = np.unravel_index(int(np.argmax(power)), power.shape)
        top_exact = np.unravel_index(int(np.argmax(exact)), exact.shape)
        loss.append(10 * np.log10(power[top] / power.mean()) - 10 * np.log10(exact[top_exact] / exact.mean()))
        spur.append(10 * np.log10(power[:, :SPUR_LAGS].max() / power.mean()) -
                    10 * np.log10(exact[:, :SPUR_LAGS].max() / exact.mean()))
        point = (accuracy.POINTS - int(top[1])) % accuracy.POINTS
        point_exact = (accuracy.POINTS - int(top_exact[1])) % accuracy.POINTS
        same_bin = top[0] == top_exact[0]
        at_point = same_bin and point == point_exact
        at_sample = same_bin and accuracy.sample_of_point(point) == accuracy.sample_of_point(point_exact)
        close = abs(loss[-1]) <= accuracy.TOLERANCE_DB
        same_point += at_point
        same_sample += at_sample
        within += at_point and close
        within_sample += at_sample and close
        spur_peaks += top[1] < SPUR_LAGS and top_exact[1] >= SPUR_LAGS
    return dict(name=name, mean=np.mean(loss), worst=loss[int(np.argmax(np.abs(loss)))], point=same_point,
                sample=same_sample, within=within, within_sample=within_sample, spur=np.mean(spur), spur_max=max(spur),
                spur_peaks=spur_peaks, saturated=saturated / len(cases))


def reference_case(seed, cn0_dbhz, cap_shift, cache):
    path = Path(cache) / f"case_{cn0_dbhz:.1f}_{cap_shift}_{seed}.npz" if cache else None
    if path is not None and path.exists():
        saved = np.load(path)
        return saved["capture"], saved["replica"], saved["exact"]
    capture_words, replica_words, _ = accuracy.make_capture(seed, cn0_dbhz, cap_shift)
    capture = accuracy.complex_words(capture_words)
    # Back to the unscaled words, because every variant sets its own replica scale
    replica = accuracy.complex_words(replica_words) / (1 << fft_ref.replica_scale(accuracy.DWELL, accuracy.POINTS))
    x = np.fft.fft(capture)
    r = np.fft.fft(replica)
    k = np.arange(accuracy.POINTS)
    exact = np.array([np.abs(np.fft.fft(np.conj(x[(k + m) % accuracy.POINTS]) * r)) ** 2
                      for m in range(accuracy.BIN_FIRST, accuracy.BIN_FIRST + accuracy.BIN_COUNT)])
    if path is not None:
        np.savez(path, capture=capture, replica=replica, exact=exact)
    return capture, replica, exact


def self_check(case):
    """The specified variant must equal the bit-exact model of the FFT unit test."""
    capture, replica, _ = case
    power, _ = search(capture, replica, **SPECIFIED)
    bins = list(range(accuracy.BIN_FIRST, accuracy.BIN_FIRST + accuracy.BIN_COUNT))
    scale = 1 << fft_ref.replica_scale(accuracy.DWELL, accuracy.POINTS)
    words = fft_ref.model_bins(capture, replica * scale, bins)
    model = np.array([(np.real(words[m][1]) ** 2 + np.imag(words[m][1]) ** 2) * 4.0 ** words[m][0] for m in bins])
    return bool(np.array_equal(power, model))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--captures", type=int, default=accuracy.CAPTURES)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--cn0", type=float, default=accuracy.CN0_DBHZ, help="dB-Hz")
    parser.add_argument("--cap-shift", type=int, default=accuracy.CAP_SHIFT)
    parser.add_argument("--cache", default="", help="folder that keeps the captures and references between runs")
    parser.add_argument("--match", default="", help="comma-separated parts of the names of the variants to run")
    args = parser.parse_args()
    variants = [v for v in VARIANTS if any(part in v[0] for part in args.match.split(","))]
    if args.cache:
        Path(args.cache).mkdir(parents=True, exist_ok=True)

    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        cases = list(pool.map(partial(reference_case, cn0_dbhz=args.cn0, cap_shift=args.cap_shift,
                                      cache=args.cache), range(args.captures)))
        conforming = pool.submit(self_check, cases[0])
        rows = list(pool.map(measure, variants, [cases] * len(variants)))
        conforming = conforming.result()
    print(f"{args.captures} captures at {args.cn0:.1f} dB-Hz, cap_shift {args.cap_shift}")
    print("Ratio against double precision in dB (mean, largest difference); captures with the reference's bin and "
          "point, and sample, and those also within 0.5 dB; rise of the largest of lags 0 to 3 over the reference in "
          "dB (mean, largest); peaks at lags 0 to 3 that the reference has elsewhere; saturated components per "
          "capture")
    print(f"{'arithmetic':44s} {'mean':>6s} {'worst':>6s} {'point':>5s} {'sample':>6s} {'within':>6s} {'w/smp':>5s} "
          f"{'spur':>6s} {'max':>6s} {'false':>5s} {'sat':>7s}")
    for row in rows:
        print(f"{row['name']:44s} {row['mean']:+6.2f} {row['worst']:+6.2f} {row['point']:5d} {row['sample']:6d} "
              f"{row['within']:6d} {row['within_sample']:5d} {row['spur']:+6.2f} {row['spur_max']:+6.2f} "
              f"{row['spur_peaks']:5d} {row['saturated']:7.1f}")
    print(f"specified variant equal to the bit-exact model: {'yes' if conforming else 'NO'}")
    return 0 if conforming else 1


if __name__ == "__main__":
    sys.exit(main())
