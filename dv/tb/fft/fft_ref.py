#!/usr/bin/env python3
import argparse
import json
import sys
from pathlib import Path

import numpy as np

# Pass overhead allowed on top of N/4 butterfly cycles, per pass.
PASS_OVERHEAD = 24


def to_word(i_part, q_part):
    return ((int(i_part) & 0xFF) << 8) | (int(q_part) & 0xFF)


def from_word(word):
    i_part = (word >> 8) & 0xFF
    q_part = word & 0xFF
    i_part -= 256 if i_part >= 128 else 0
    q_part -= 256 if q_part >= 128 else 0
    return complex(i_part, q_part)


def write_words(path, values):
    words = [to_word(np.real(v), np.imag(v)) for v in values]
    path.write_text("\n".join(f"{w:04x}" for w in words) + "\n")


def sat8(values):
    return np.clip(np.round(values), -128, 127)


# STIMULUS
def make_jobs(points, seed):
    rng = np.random.default_rng(seed)
    jobs = []

    def random_words():
        return rng.integers(-128, 128, points) + 1j * rng.integers(-128, 128, points)

    # Full-scale random words on both inputs
    jobs.append(dict(kind="random", capture=random_words(), replica=random_words(), bin_first=-2, bin_count=3,
                     channel=3, reuse=0, abort_after=-1, capture_delay=40, replica_delay=10, capture_gap=7))

    # Replica of +-3 chips, capture delayed, rotated by a bin and noisy
    chips = rng.choice([-3, 3], points).astype(float)
    delay = int(rng.integers(0, points))
    bin_true = int(rng.integers(-4, 5))
    n = np.arange(points)
    clean = 6.0 * np.roll(chips, delay) * np.exp(2j * np.pi * bin_true * n / points)
    noise = rng.normal(0, 20, points) + 1j * rng.normal(0, 20, points)
    capture = sat8(np.real(clean + noise)) + 1j * sat8(np.imag(clean + noise))
    replica = chips + 0j
    jobs.append(dict(kind="signal", capture=capture, replica=replica, bin_first=bin_true - 2, bin_count=5,
                     channel=17, reuse=0, abort_after=-1, capture_delay=5, replica_delay=600, capture_gap=0,
                     delay=delay, bin_true=bin_true))

    # Same capture searched again with a fresh replica build
    jobs.append(dict(kind="signal", capture=capture, replica=replica, bin_first=bin_true - 1, bin_count=3,
                     channel=31, reuse=1, abort_after=-1, capture_delay=0, replica_delay=3, capture_gap=0,
                     delay=delay, bin_true=bin_true))

    # Aborted while the replica transform runs
    jobs.append(dict(kind="random", capture=random_words(), replica=random_words(), bin_first=0, bin_count=2,
                     channel=5, reuse=0, abort_after=-1, abort_cycle=points + points // 8, capture_delay=points // 2,
                     replica_delay=0, capture_gap=0))

    # Aborted after the first bin, then a full job to show recovery
    jobs.append(dict(kind="random", capture=random_words(), replica=random_words() * 0.25, bin_first=0,
                     bin_count=4, channel=0, reuse=0, abort_after=1, capture_delay=0, replica_delay=0,
                     capture_gap=0))
    jobs.append(dict(kind="random", capture=np.round(random_words() / 16), replica=random_words(), bin_first=7,
                     bin_count=2, channel=9, reuse=0, abort_after=-1, capture_delay=1, replica_delay=1,
                     capture_gap=3))

    # Full scale at every pass: a real constant of 127 grows by exactly 4 in one word group per pass and
    # meets the block-scaling bound of 127, and a full-scale tone takes the twiddled paths at full scale.
    # The bins then saturate in their first pass.
    constant = np.full(points, 127.0) + 0j
    jobs.append(dict(kind="fullscale", capture=constant, replica=constant, bin_first=-1, bin_count=3,
                     channel=2, reuse=0, abort_after=-1, capture_delay=0, replica_delay=0, capture_gap=0))
    tone = int(rng.integers(1, points))
    phase = 2 * np.pi * tone * np.arange(points) / points
    full_tone = np.round(127 * np.cos(phase)) + 1j * np.round(127 * np.sin(phase))
    jobs.append(dict(kind="fullscale", capture=full_tone, replica=np.conj(full_tone), bin_first=-1, bin_count=2,
                     channel=4, reuse=0, abort_after=-1, capture_delay=2, replica_delay=0, capture_gap=1))
    negative = np.full(points, -128.0) - 128j
    jobs.append(dict(kind="fullscale", capture=negative, replica=full_tone, bin_first=0, bin_count=1,
                     channel=6, reuse=0, abort_after=-1, capture_delay=0, replica_delay=4, capture_gap=0))
    return jobs


def generate(args):
    out = Path(args.dir)
    out.mkdir(parents=True, exist_ok=True)
    jobs = make_jobs(args.points, args.seed)
    plan_lines = []
    meta = []
    for index, job in enumerate(jobs):
        capture_file = out / f"capture_{index}.hex"
        replica_file = out / f"replica_{index}.hex"
        write_words(capture_file, job["capture"])
        write_words(replica_file, job["replica"])
        plan_lines.append(" ".join(str(v) for v in [
            index, job["channel"], job["reuse"], job["bin_first"], job["bin_count"], capture_file, replica_file,
            job["abort_after"], job["capture_delay"], job["replica_delay"], job["capture_gap"],
            job.get("abort_cycle", -1)]))
        meta.append({k: v for k, v in job.items() if k not in ("capture", "replica")})
    (out / "plan.txt").write_text("\n".join(plan_lines) + "\n")
    (out / "meta.json").write_text(json.dumps(meta))


# REFERENCE
def words_of(path):
    return np.array([from_word(int(t, 16)) for t in Path(path).read_text().split()])


def reference_bins(capture, replica, bins):
    """Correlation of every bin by double-precision FFTs: sum_n conj(x[n] e^(-j2pi m n/N)) r[n - tau], times N."""
    points = len(capture)
    spectrum_x = np.fft.fft(capture)
    spectrum_r = np.fft.fft(replica)
    k = np.arange(points)
    return {m: np.fft.fft(np.conj(spectrum_x[(k + m) % points]) * spectrum_r) for m in bins}


def direct_correlation(capture, replica, m):
    """The same correlation summed in the time domain, used to check the FFT reference."""
    points = len(capture)
    n = np.arange(points)
    rotated = np.conj(capture * np.exp(-2j * np.pi * m * n / points))
    return np.array([points * np.sum(rotated * np.roll(replica, tau)) for tau in range(points)])


# BIT-EXACT MODEL OF THE SPECIFIED ARITHMETIC
def round_half_away(value):
    magnitude = np.floor(np.abs(value) + 0.5)
    return np.where(value < 0, -magnitude, magnitude).astype(np.int64)


def twiddle_table():
    """W(e) for every e, from the coarse and fine tables."""
    a = np.arange(256)
    coarse_re = round_half_away(16384 * np.cos(-2 * np.pi * a / 256))
    coarse_im = round_half_away(16384 * np.sin(-2 * np.pi * a / 256))
    fine_re = round_half_away(16384 * np.cos(-2 * np.pi * a / 65536))
    fine_im = round_half_away(16384 * np.sin(-2 * np.pi * a / 65536))
    e = np.arange(65536)
    cr, ci = coarse_re[e >> 8], coarse_im[e >> 8]
    fr, fi = fine_re[e & 255], fine_im[e & 255]
    return (cr * fr - ci * fi + 8192) >> 14, (cr * fi + ci * fr + 8192) >> 14


TWIDDLE_RE, TWIDDLE_IM = twiddle_table()


def round_even(product, drop):
    """Round half to even after dropping `drop` bits."""
    return (product + (1 << (drop - 1)) - 1 + ((product >> drop) & 1)) >> drop


def scale_out(v_re, v_im, exponent, shift, count):
    w_re = TWIDDLE_RE[exponent]
    w_im = TWIDDLE_IM[exponent]
    out = []
    for product in (v_re * w_re - v_im * w_im, v_re * w_im + v_im * w_re):
        value = round_even(product, 14 + shift)
        count[0] += int(np.count_nonzero((value > 127) | (value < -128)))
        out.append(np.clip(value, -128, 127))
    return out[0], out[1]


def bit_length(value):
    return int(value).bit_length()


def largest(re, im):
    """Largest |I| + |Q| of a buffer."""
    return int(np.max(np.abs(re) + np.abs(im)))


def energy(re, im):
    return int(np.sum(re.astype(np.int64) ** 2 + im.astype(np.int64) ** 2))


def first_inverse_shift(energy_x, energy_r, points):
    log2n = int(np.log2(points))
    return max(0, (bit_length(energy_x) + bit_length(energy_r) + 1 - 2 * log2n - 8) // 2)


def replica_scale(dwell, points):
    return 7 - bit_length(-(-dwell // points))


def model_passes(re, im, exponent, first_shift=None, count=None):
    """Yield (pass index, block exponent, re, im) after every pass of one transform."""
    points = len(re)
    count = [0] if count is None else count
    log2n = int(np.log2(points))
    plan = ([("radix2", points)] if log2n % 2 else []) + \
        [("radix4", points >> (log2n % 2) >> (2 * j)) for j in range(log2n // 2)]
    for index, (kind, block) in enumerate(plan):
        if index == 0 and first_shift is not None:
            shift = first_shift
        else:
            shift = max(0, bit_length(largest(re, im)) + (1 if kind == "radix2" else 2) - 7)
        exponent += shift
        out_re = np.empty_like(re)
        out_im = np.empty_like(im)
        if kind == "radix2":
            k = np.arange(points // 2)
            half = points // 2
            out_re[k], out_im[k] = scale_out(re[k] + re[k + half], im[k] + im[k + half], 0 * k, shift, count)
            out_re[k + half], out_im[k + half] = scale_out(re[k] - re[k + half], im[k] - im[k + half],
                                                           k * 65536 // points, shift, count)
        else:
            quarter = block // 4
            index_all = np.arange(points)
            k = index_all % block
            base = index_all - k
            sel = k < quarter
            k = k[sel]
            base = base[sel]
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
                target = base + k + i * quarter
                out_re[target], out_im[target] = scale_out(v_re, v_im, i * step, shift, count)
        re, im = out_re, out_im
        yield index, exponent, re, im


def lag_of_position(points):
    """Frequency held at every output position, by digit reversal."""
    log2n = int(np.log2(points))
    digits = log2n // 2
    position = np.arange(points)
    low = position & ((1 << (2 * digits)) - 1)
    reversed_low = np.zeros(points, dtype=np.int64)
    for d in range(digits):
        reversed_low |= ((low >> (2 * d)) & 3) << (2 * (digits - 1 - d))
    if log2n % 2:
        return (reversed_low << 1) | (position >> (log2n - 1))
    return reversed_low


def model_forward(words, count=None):
    re = np.real(words).astype(np.int64)
    im = np.imag(words).astype(np.int64)
    for _, exponent, re, im in model_passes(re, im, 0, count=count):
        pass
    return exponent, re, im


def model_bins(capture, replica, bins, count=None, capture_count=None):
    """Streamed words and block exponent of every bin, indexed by lag. Saturated components of the replica
    transform and the bins add to `count`, those of the capture transform to `capture_count`."""
    points = len(capture)
    count = [0] if count is None else count
    capture_count = count if capture_count is None else capture_count
    lags = lag_of_position(points)
    position = np.empty(points, dtype=np.int64)
    position[lags] = np.arange(points)
    exp_r, r_re, r_im = model_forward(replica, count)
    exp_x, x_re, x_im = model_forward(capture, capture_count)
    first_shift = first_inverse_shift(energy(x_re, x_im), energy(r_re, r_im), points)
    k = np.arange(points)
    result = {}
    for m in bins:
        xr = x_re[position[(k + m) % points]]
        xi = x_im[position[(k + m) % points]]
        rr = r_re[position[k]]
        ri = r_im[position[k]]
        z_re = xr * rr + xi * ri
        z_im = xr * ri - xi * rr
        for _, exponent, out_re, out_im in model_passes(z_re, z_im, exp_x + exp_r, first_shift, count):
            pass
        by_lag = np.empty(points, dtype=complex)
        by_lag[lags] = out_re + 1j * out_im
        result[m] = (exponent, by_lag)
    return result


def passes_of(points):
    return (int(np.log2(points)) + 1) // 2


class Checker:
    def __init__(self, label):
        self.label = label
        self.passed = 0
        self.failed = 0

    def check(self, ok, what):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL {self.label}: {what}")


def parse_log(path):
    events = []
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        events.append((fields[0], fields[1:]))
    return events


def check(args):
    points = args.points
    passes = passes_of(points)
    quarter = points // 4
    bin_bound = passes * quarter + passes * PASS_OVERHEAD
    out = Path(args.dir)
    meta = json.loads((out / "meta.json").read_text())
    events = parse_log(args.log)
    checker = Checker(f"N={points}")

    checker.check(not any(kind == "assertion" for kind, _ in events), "no assertion fired")
    harness = [int(f[0]) for kind, f in events if kind == "harness_failures"]
    checker.check(harness == [0], f"harness protocol checks {harness}")

    # Split the log per job
    per_job = {}
    start_cycles = {}
    current = None
    for kind, fields in events:
        if kind == "job":
            current = int(fields[0])
            per_job[current] = []
            start_cycles[current] = int(fields[1])
        elif current is not None:
            per_job[current].append((kind, fields))

    worst_ratio = 0.0
    worst_peak = 0.0
    last_capture = None
    for index, job in enumerate(meta):
        log = per_job.get(index)
        checker.check(log is not None, f"job {index} accepted")
        if log is None:
            continue
        job_start_cycle = start_cycles[index]
        capture = last_capture if job["reuse"] else words_of(out / f"capture_{index}.hex")
        last_capture = capture
        replica = words_of(out / f"replica_{index}.hex")
        expected_bins = list(range(job["bin_first"], job["bin_first"] + job["bin_count"]))
        aborted = job["abort_after"] >= 0 or job.get("abort_cycle", -1) >= 0
        if job.get("abort_cycle", -1) >= 0:
            streamed_bins = []
        elif job["abort_after"] >= 0:
            streamed_bins = expected_bins[:job["abort_after"]]
        else:
            streamed_bins = expected_bins
        reference = reference_bins(capture, replica, streamed_bins)
        saturated = [0]
        exact = model_bins(capture, replica, streamed_bins, saturated, [0] if job["reuse"] else saturated)

        if index == 0 and points <= 4096 and streamed_bins:
            direct = direct_correlation(capture, replica, streamed_bins[0])
            scale = np.max(np.abs(direct))
            checker.check(np.max(np.abs(direct - reference[streamed_bins[0]])) < 1e-9 * scale,
                          "FFT reference equals the time-domain correlation")

        rows = [f for kind, f in log if kind == "pk"]
        checker.check(len(rows) == quarter * len(streamed_bins),
                      f"job {index}: {len(rows)} stream cycles, expected {quarter * len(streamed_bins)}")
        job_ids = {int(r[6]) for r in rows}
        checker.check(job_ids <= {index}, f"job {index}: stream job id {job_ids}")
        checker.check(len({(r[7], r[8]) for r in rows}) <= 1, f"job {index}: capture labels not stable")

        power = {}
        for position, m in enumerate(streamed_bins):
            bin_rows = rows[position * quarter:(position + 1) * quarter]
            if len(bin_rows) != quarter:
                break
            labels = {int(r[0]) for r in bin_rows}
            exponents = {int(r[1]) for r in bin_rows}
            checker.check(labels == {m if m < 128 else m - 256}, f"job {index}: bin label {labels} for {m}")
            checker.check(len(exponents) == 1, f"job {index} bin {m}: exponent changes {exponents}")
            exponent = exponents.pop()
            flags = np.array([[int(v) for v in r[2:6]] for r in bin_rows])
            first_bin = position == 0
            last_bin = position == len(expected_bins) - 1
            checker.check(flags[0, 1] == 1 and flags[1:, 1].sum() == 0, f"job {index} bin {m}: bin_start flags")
            checker.check(flags[-1, 2] == 1 and flags[:-1, 2].sum() == 0, f"job {index} bin {m}: bin_end flags")
            checker.check(flags[:, 0].sum() == (1 if first_bin else 0) and (flags[0, 0] == 1) == first_bin,
                          f"job {index} bin {m}: job_start flags")
            checker.check(flags[:, 3].sum() == (1 if last_bin else 0) and (flags[-1, 3] == 1) == last_bin,
                          f"job {index} bin {m}: job_end flags")

            hardware = np.zeros(points, dtype=complex)
            seen = np.zeros(points, dtype=int)
            for r in bin_rows:
                for lane in range(4):
                    word = int(r[9 + 2 * lane])
                    tau = int(r[10 + 2 * lane])
                    hardware[tau] = from_word(word)
                    seen[tau] += 1
            checker.check(np.all(seen == 1), f"job {index} bin {m}: lags are not a permutation")

            model_exponent, model_words = exact[m]
            checker.check(exponent == model_exponent, f"job {index} bin {m}: exponent {exponent}, model {model_exponent}")
            mismatches = int(np.sum(hardware != model_words))
            checker.check(mismatches == 0, f"job {index} bin {m}: {mismatches} words differ from the bit-exact model")

            power[m] = (np.abs(hardware) ** 2) * 4.0 ** exponent
            if job["kind"] == "fullscale":
                continue

            # Magnitude against the double-precision reference
            magnitude = np.abs(hardware) * 2.0 ** exponent
            expected = np.abs(reference[m])
            level = np.sqrt(np.mean(expected ** 2))
            step = 2.0 ** exponent
            rms_error = np.sqrt(np.mean((magnitude - expected) ** 2))
            allowed = args.rms_tolerance * level + args.step_tolerance * step
            worst_ratio = max(worst_ratio, rms_error / allowed)
            checker.check(rms_error <= allowed,
                          f"job {index} bin {m}: rms error {rms_error / step:.2f} steps, level {level / step:.2f} steps")
            if job["kind"] == "signal" and m == job["bin_true"]:
                peak = int(np.argmax(expected))
                peak_error = abs(magnitude[peak] - expected[peak]) / expected[peak]
                worst_peak = max(worst_peak, peak_error)
                checker.check(peak_error <= args.peak_tolerance, f"job {index} bin {m}: peak error {peak_error:.3f}")

        if job["kind"] == "signal" and len(power) == len(streamed_bins):
            hw_bin, hw_tau = max(((m, int(np.argmax(p)), np.max(p)) for m, p in power.items()),
                                 key=lambda t: t[2])[:2]
            ref_bin, ref_tau = max(((m, int(np.argmax(np.abs(r))), np.max(np.abs(r))) for m, r in reference.items()),
                                   key=lambda t: t[2])[:2]
            checker.check((hw_bin, hw_tau) == (ref_bin, ref_tau),
                          f"job {index}: peak bin/lag {hw_bin}/{hw_tau}, reference {ref_bin}/{ref_tau}")
            checker.check((ref_bin, ref_tau) == (job["bin_true"], job["delay"]),
                          f"job {index}: reference peak {ref_bin}/{ref_tau}, injected {job['bin_true']}/{job['delay']}")

        ends = [f for kind, f in log if kind == "job_end"]
        if aborted:
            checker.check(len(ends) == 1 and ends[0][1:] == ["0", "1"], f"job {index}: aborted end {ends}")
        else:
            checker.check(len(ends) == 1 and ends[0][1:] == ["1", "0"], f"job {index}: job end {ends}")
            counts = [int(f[0]) for kind, f in log if kind == "saturated"]
            checker.check(counts == [saturated[0]], f"job {index}: saturation count {counts}, model {saturated[0]}")
            if job["kind"] == "fullscale":
                print(f"N={points} job {index}: {saturated[0]} saturated components")
            done = [f for kind, f in log if kind == "done"]
            bin_cycles = int(done[0][1])
            search_cycles = int(done[0][2])
            checker.check(passes * quarter <= bin_cycles <= bin_bound,
                          f"job {index}: bin cycles {bin_cycles}, bound {bin_bound}")
            gaps = np.diff([int(f[0]) for kind, f in log if kind == "bin_end"])
            checker.check(np.all(gaps <= bin_bound), f"job {index}: bin spacing {gaps}")
            job_end_cycle = int(ends[0][0])
            if job["reuse"]:
                search_start = int(job_start_cycle)
            else:
                search_start = int([f for kind, f in log if kind == "cap_done"][0][0])
            checker.check(search_cycles == job_end_cycle - search_start,
                          f"job {index}: search cycles {search_cycles}, seen {job_end_cycle - search_start}")
            print(f"N={points} job {index}: bin cycles {bin_cycles} (bound {bin_bound}), search cycles {search_cycles}")

    print(f"N={points}: worst rms error {worst_ratio:.3f} of its allowance, "
          f"worst peak error {worst_peak:.3f} (tolerance {args.peak_tolerance})")
    print(f"{checker.passed} passed, {checker.failed} failed")
    return 0 if checker.failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description="Stimulus and NumPy checks of the mls_fft testbench.")
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("gen")
    gen.add_argument("--points", type=int, required=True)
    gen.add_argument("--dir", required=True)
    gen.add_argument("--seed", type=int, default=1)
    chk = sub.add_parser("check")
    chk.add_argument("--points", type=int, required=True)
    chk.add_argument("--dir", required=True)
    chk.add_argument("--log", required=True)
    chk.add_argument("--rms-tolerance", type=float, default=0.75, help="share of the bin's rms level")
    chk.add_argument("--step-tolerance", type=float, default=1.0, help="output steps 2^E")
    chk.add_argument("--peak-tolerance", type=float, default=0.25, help="share of the peak magnitude")
    args = parser.parse_args()
    if args.command == "gen":
        generate(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
