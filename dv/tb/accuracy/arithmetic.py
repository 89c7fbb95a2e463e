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

# Word width of the forward transforms and of the inverse per bin, radix-4 headroom, bits taken off the first
# inverse pass's bound (None for the largest actual Z), shifts that may also go left, the replica's scale, and the
# word width of the streamed last pass when it differs from the inverse.
SPECIFIED = dict(forward=8, inverse=8, last=None, headroom=3, credit=0, both_ways=False, replica_scale=1)
VARIANTS = [
    ("specified, 8-bit words", {}),
    ("forward transforms 16-bit", dict(forward=16)),
    ("inverse per bin 12-bit", dict(inverse=12)),
    ("inverse per bin 16-bit", dict(inverse=16)),
    ("every word 10-bit", dict(forward=10, inverse=10)),
    ("every word 12-bit", dict(forward=12, inverse=12)),
    ("every word 16-bit", dict(forward=16, inverse=16)),
    ("radix-4 headroom 2", dict(headroom=2)),
    ("first inverse shift from actual Z", dict(credit=None)),
    ("first inverse bound less 2 bits", dict(credit=2)),
    ("replica words times 64", dict(replica_scale=64)),
    ("shifts both ways", dict(both_ways=True)),
    ("shifts both ways, inverse 12-bit", dict(both_ways=True, inverse=12)),
    ("shifts both ways, every word 10-bit", dict(both_ways=True, forward=10, inverse=10)),
    ("shifts both ways, every word 12-bit", dict(both_ways=True, forward=12, inverse=12)),
    ("shifts both ways, every word 16-bit", dict(both_ways=True, forward=16, inverse=16)),
    ("replica times 64, every word 12-bit", dict(replica_scale=64, forward=12, inverse=12)),
    ("replica times 64, 12-bit, 8-bit last pass", dict(replica_scale=64, forward=12, inverse=12, last=8)),
    ("both ways, 12-bit, 8-bit last pass", dict(both_ways=True, forward=12, inverse=12, last=8)),
    ("both ways, 12-bit, 10-bit last pass", dict(both_ways=True, forward=12, inverse=12, last=10)),
]


def passes(points):
    log2n = int(np.log2(points))
    return ([("radix2", points)] if log2n % 2 else []) + \
        [("radix4", points >> (log2n % 2) >> (2 * j)) for j in range(log2n // 2)]


def scale_out(v_re, v_im, twiddle, shift, width):
    w_re = fft_ref.TWIDDLE_RE[twiddle]
    w_im = fft_ref.TWIDDLE_IM[twiddle]
    rounding = 1 << (13 + shift)
    top = (1 << (width - 1)) - 1
    out_re = (v_re * w_re - v_im * w_im + rounding) >> (14 + shift)
    out_im = (v_re * w_im + v_im * w_re + rounding) >> (14 + shift)
    return np.clip(out_re, -top - 1, top), np.clip(out_im, -top - 1, top)


def transform(re, im, exponent, width, headroom, both_ways, first_bits=None, last=None):
    """The specified passes with a given word width and radix-4 headroom; output at digit-reversed positions."""
    points = len(re)
    plan = passes(points)
    inner = width
    for index, (kind, block) in enumerate(plan):
        width = last if (last is not None and index == len(plan) - 1) else inner
        largest = int(max(np.max(np.abs(re)), np.max(np.abs(im))))
        bits = first_bits if (index == 0 and first_bits is not None) else largest.bit_length()
        shift = bits + (2 if kind == "radix2" else headroom) - (width - 1)
        if not both_ways:
            shift = max(0, shift)
        exponent += shift
        up = max(0, -shift)
        shift = max(0, shift)
        re = re << up
        im = im << up
        out_re = np.empty_like(re)
        out_im = np.empty_like(im)
        if kind == "radix2":
            half = points // 2
            k = np.arange(half)
            out_re[k], out_im[k] = scale_out(re[k] + re[k + half], im[k] + im[k + half], 0 * k, shift, width)
            out_re[k + half], out_im[k + half] = scale_out(re[k] - re[k + half], im[k] - im[k + half],
                                                           k * 65536 // points, shift, width)
        else:
            quarter = block // 4
            every = np.arange(points)
            k = every % block
            base = every - k
            keep = k < quarter
            k = k[keep]
            base = base[keep]
            a_re = [re[base + k + i * quarter] for i in range(4)]
            a_im = [im[base + k + i * quarter] for i in range(4)]
            sums = [
                (a_re[0] + a_re[1] + a_re[2] + a_re[3], a_im[0] + a_im[1] + a_im[2] + a_im[3]),
                (a_re[0] + a_im[1] - a_re[2] - a_im[3], a_im[0] - a_re[1] - a_im[2] + a_re[3]),
                (a_re[0] - a_re[1] + a_re[2] - a_re[3], a_im[0] - a_im[1] + a_im[2] - a_im[3]),
                (a_re[0] - a_im[1] - a_re[2] + a_im[3], a_im[0] + a_re[1] - a_im[2] - a_re[3]),
            ]
            step = k * (65536 // block)
            for i, (v_re, v_im) in enumerate(sums):
                out_re[base + k + i * quarter], out_im[base + k + i * quarter] = scale_out(
                    v_re, v_im, i * step, shift, width)
        re, im = out_re, out_im
    return exponent, re, im


def search(capture, replica, forward, inverse, last, headroom, credit, both_ways, replica_scale):
    """Power of every bin and lag, aligned to one scale."""
    points = len(capture)
    lags = fft_ref.lag_of_position(points)
    position = np.empty(points, dtype=np.int64)
    position[lags] = np.arange(points)
    exp_x, x_re, x_im = transform(np.real(capture).astype(np.int64), np.imag(capture).astype(np.int64), 0,
                                  forward, headroom, both_ways)
    exp_r, r_re, r_im = transform(np.real(replica).astype(np.int64) * replica_scale,
                                  np.imag(replica).astype(np.int64) * replica_scale, 0, forward, headroom, both_ways)
    first_bits = int(max(np.max(np.abs(x_re)), np.max(np.abs(x_im)))).bit_length() + \
        int(max(np.max(np.abs(r_re)), np.max(np.abs(r_im)))).bit_length() + 1
    if credit is not None:
        first_bits -= credit
    k = np.arange(points)
    power = np.empty((accuracy.BIN_COUNT, points))
    for index in range(accuracy.BIN_COUNT):
        m = accuracy.BIN_FIRST + index
        xr = x_re[position[(k + m) % points]]
        xi = x_im[position[(k + m) % points]]
        rr = r_re[position[k]]
        ri = r_im[position[k]]
        exponent, out_re, out_im = transform(xr * rr + xi * ri, xr * ri - xi * rr, exp_x + exp_r, inverse, headroom,
                                             both_ways, None if credit is None else first_bits, last)
        by_lag = np.empty(points)
        by_lag[lags] = (out_re.astype(float) ** 2 + out_im.astype(float) ** 2) * 4.0 ** exponent
        power[index] = by_lag
    return power


def measure(variant, cases):
    name, changes = variant
    settings = dict(SPECIFIED, **changes)
    ratio_loss = []
    peak_loss = []
    floor_rise = []
    same_point = 0
    same_sample = 0
    good = 0
    for capture, replica, exact in cases:
        power = search(capture, replica, **settings)
        top = np.unravel_index(int(np.argmax(power)), power.shape)
        top_exact = np.unravel_index(int(np.argmax(exact)), exact.shape)
        point = (accuracy.POINTS - int(top[1])) % accuracy.POINTS
        point_exact = (accuracy.POINTS - int(top_exact[1])) % accuracy.POINTS
        peak_loss.append(10 * np.log10(power[top] / exact[top_exact]))
        floor_rise.append(10 * np.log10(power.mean() / exact.mean()))
        ratio_loss.append(peak_loss[-1] - floor_rise[-1])
        same_point += top == top_exact
        same_sample += top[0] == top_exact[0] and \
            accuracy.sample_of_point(point) == accuracy.sample_of_point(point_exact)
        good += top == top_exact and abs(ratio_loss[-1]) <= accuracy.TOLERANCE_DB
    return (f"{name:42s} {np.mean(ratio_loss):+8.2f} {np.min(ratio_loss):+9.2f} {np.mean(peak_loss):+8.2f} "
            f"{np.mean(floor_rise):+9.2f} {same_point:5d} {same_sample:7d} {good:6d}")


def reference_case(seed, cn0_dbhz, cap_shift):
    capture_words, replica_words, _ = accuracy.make_capture(seed, cn0_dbhz, cap_shift)
    capture = accuracy.complex_words(capture_words)
    replica = accuracy.complex_words(replica_words) / (1 << fft_ref.replica_scale(accuracy.DWELL, accuracy.POINTS))
    x = np.fft.fft(capture)
    r = np.fft.fft(replica)
    k = np.arange(accuracy.POINTS)
    exact = np.array([
        np.abs(np.fft.fft(np.conj(x[(k + m) % accuracy.POINTS]) * r))**2
        for m in range(accuracy.BIN_FIRST, accuracy.BIN_FIRST + accuracy.BIN_COUNT)
    ])
    return capture, replica, exact


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--captures", type=int, default=accuracy.CAPTURES)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--cn0", type=float, default=accuracy.CN0_DBHZ, help="dB-Hz")
    parser.add_argument("--cap-shift", type=int, default=accuracy.CAP_SHIFT)
    parser.add_argument("--match", default="", help="comma-separated parts of the names of the variants to run")
    args = parser.parse_args()
    variants = [variant for variant in VARIANTS if any(part in variant[0] for part in args.match.split(","))]

    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        cases = list(pool.map(partial(reference_case, cn0_dbhz=args.cn0, cap_shift=args.cap_shift),
                              range(args.captures)))
        lines = list(pool.map(measure, variants, [cases] * len(variants)))
    print(f"{args.captures} captures at {args.cn0:.1f} dB-Hz, cap_shift {args.cap_shift}")
    print("Ratio, peak and floor against double precision in dB, then the captures with the same point, with the "
          f"same sample, and within {accuracy.TOLERANCE_DB} dB at the same point")
    print(f"{'arithmetic':42s} {'mean dB':>8s} {'worst dB':>9s} {'peak dB':>8s} {'floor dB':>9s} {'point':>5s} "
          f"{'sample':>7s} {'within':>6s}")
    for line in lines:
        print(line)
    return 0


if __name__ == "__main__":
    sys.exit(main())
