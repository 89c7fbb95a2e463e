"""Random job streams for the peak search and the comparison against the model."""

import argparse
import random
import subprocess
import sys

from peak_model import run_job


def lag_of_position(position, log_points):
    """Lag held at a last-pass output position (digit reversal)."""
    if log_points % 2 == 0:
        digits = log_points // 2
        low = position
        top = None
    else:
        digits = (log_points - 1) // 2
        low = position & ((1 << (log_points - 1)) - 1)
        top = position >> (log_points - 1)
    reversed_digits = 0
    for _ in range(digits):
        reversed_digits = (reversed_digits << 2) | (low & 3)
        low >>= 2
    if top is None:
        return reversed_digits
    return (reversed_digits << 1) | top


def amplitude_profile(rng, points, style):
    profile = [rng.choice([0, 1, 2, 3, 4, 5, 6]) for _ in range(points)]
    if style == "flat":
        return profile
    half = points // 2
    if style == "split":
        # One peak of an E1C job across the wrap of its lags, lag 0 and N/2 - 1, with strong points
        # at and above N/2 that the job must not see.
        height = rng.choice([60, 90, 127])
        for lag in (0, 1, half - 1, half - 2):
            profile[lag] = height - rng.randint(0, 30)
        for lag in (half, half + 1, points - 1, rng.randrange(half, points)):
            profile[lag] = 127
        return profile
    centres = [0, points - 1, 1, points - 2]
    if style == "half":
        centres = [0, 1, half - 1, half - 2, half, half + 1, points - 1]
    for _ in range(rng.randint(1, 5)):
        centre = rng.choice([rng.randrange(points)] + centres)
        height = rng.choice([20, 40, 60, 90, 127, 40])
        spread = rng.randint(0, 4)
        for offset in range(-spread, spread + 1):
            level = height - abs(offset) * rng.choice([5, 10, 20])
            if rng.random() < 0.2:
                level = height
            index = (centre + offset) % points
            profile[index] = max(profile[index], max(level, 0))
    return profile


def point_iq(rng, amplitude):
    pick = rng.random()
    if pick < 0.6:
        i_val, q_val = amplitude, 0
    elif pick < 0.8:
        i_val, q_val = 0, amplitude
    else:
        i_val = rng.randint(-amplitude, amplitude)
        q_val = rng.randint(-amplitude, amplitude)
    if rng.random() < 0.5:
        i_val = -i_val
    if rng.random() < 0.5:
        q_val = -q_val
    if amplitude >= 127 and rng.random() < 0.3:
        i_val, q_val = -128, -128
    return max(-128, min(127, i_val)), max(-128, min(127, q_val))


def make_job(rng, job_id, points, log_points, signal=0, styles=("flat", "peaks", "peaks", "peaks")):
    bins = rng.randint(1, 4)
    window_choices = [0, 1, 2, 3, 4, 8, 16, points // 2, points + 7, 65535]
    job = {
        "id": job_id & 0xFF,
        "signal": signal,
        "channel": rng.randrange(32),
        "window": rng.choice(window_choices[:7]) if rng.random() < 0.85 else rng.choice(window_choices),
        "bin_count": bins,
        "thr_floor": rng.choice([0, 256, 4096, 65535, rng.randrange(65536)]),
        "thr_second": rng.choice([0, 256, 512, 1024, 65535, rng.randrange(65536)]),
        "confirm": rng.randint(0, 1),
        "start": rng.randrange(1 << 40),
        "capture_bad": rng.randint(0, 1),
        "aborted": 0,
        "saturated": rng.choice([0, 1, rng.randrange(1 << 32), (1 << 32) - 1]),
    }
    first_bin = rng.randint(-80, 70)
    exponents = [rng.randint(0, 6) for _ in range(bins)]
    if rng.random() < 0.1:
        exponents = [0] + [rng.choice([20, 31, 40]) for _ in range(bins - 1)]
    if rng.random() < 0.1:
        exponents = [40] + [rng.choice([0, 3, 30]) for _ in range(bins - 1)]
    abort_at = None
    if rng.random() < 0.08:
        job["aborted"] = 1
        abort_at = rng.randrange(bins * points // 4 + 1)

    beats = []
    cycles = []
    style = rng.choice(styles)
    for b in range(bins):
        profile = amplitude_profile(rng, points, style)
        for butterfly in range(points // 4):
            if abort_at is not None and len(beats) == abort_at:
                break
            quad = []
            for lane in range(4):
                lag = lag_of_position(4 * butterfly + lane, log_points)
                i_val, q_val = point_iq(rng, profile[lag])
                quad.append((i_val, q_val, lag))
            bin_start = butterfly == 0
            bin_end = butterfly == points // 4 - 1
            beats.append((first_bin + b, exponents[b], quad, bin_start, bin_end))
            job_end = bin_end and b == bins - 1
            if rng.random() < 0.05:
                for _ in range(rng.randint(1, 3)):
                    cycles.append("C 0 0 0 0 0 0 0 0 0 0 0 0 0 0 0 0")
            words = [((i & 0xFF) << 8) | (q & 0xFF) for i, q, _ in quad]
            fields = [1, int(len(beats) == 1), int(bin_start), int(bin_end), int(job_end), 0,
                      first_bin + b, exponents[b]] + words + [lag for _, _, lag in quad]
            cycles.append("C " + " ".join(str(x) for x in fields))
        if abort_at is not None and len(beats) == abort_at:
            break
    if abort_at is not None:
        cycles.append("C 0 0 0 0 1 1 0 0 0 0 0 0 0 0 0 0")
    head = ("J {id} {channel} {window} {bin_count} {thr_floor} {thr_second} {confirm} {start} {capture_bad} "
            "{saturated} {signal}")
    lines = [head.format(**job)] + cycles + ["W %d" % rng.randint(0, 20)]
    return job, beats, lines


def result_line(tag, job_id, r):
    fields = [job_id, r["id"], r["channel"], r["start"], r["capture_bad"], r["aborted"],
              r["pass_floor"], r["pass_second"], r["count"], r["floor_sum"], r["floor_exponent"], r["saturated"]]
    return " ".join([tag] + [str(x) for x in fields + r["cands"]])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--points", type=int, required=True)
    parser.add_argument("--jobs", type=int, default=40)
    parser.add_argument("--e1c-jobs", type=int, default=24, help="E1C, CL and L1C jobs with peaks near N/2")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    log_points = args.points.bit_length() - 1
    stimulus = []
    expected = []
    # The E1C mix follows the original jobs from a generator of its own, so those keep their stimulus.
    e1c_rng = random.Random(1000 + args.seed)
    plan = [(rng, 0, ("flat", "peaks", "peaks", "peaks"))] * args.jobs
    for _ in range(args.e1c_jobs):
        signal = e1c_rng.choice([3, 3, 3, 2, 0])
        styles = ("split", "half", "half", "peaks") if signal == 3 else ("half", "peaks")
        plan.append((e1c_rng, signal, styles))
    for job_id, (job_rng, signal, styles) in enumerate(plan):
        job, beats, lines = make_job(job_rng, job_id, args.points, log_points, signal, styles)
        stimulus += lines
        result = run_job(job, beats, args.points)
        expected.append(result_line("R", job["id"], result))
        if job["confirm"] and not job["aborted"]:
            expected.append(result_line("K", job["id"], result))
    with open("stim.txt", "w") as handle:
        handle.write("\n".join(stimulus) + "\n")
    sim = subprocess.run([args.sim, "+seed=%d" % args.seed], capture_output=True, text=True)
    if sim.returncode != 0 or "%Error" in sim.stdout or "Assertion" in sim.stdout + sim.stderr:
        print(sim.stdout[-2000:], sim.stderr[-2000:])
        print("FAIL points=%d seed=%d: simulator error" % (args.points, args.seed))
        return 1
    with open("dut.txt") as handle:
        got = [line.strip() for line in handle if line.strip()]
    failures = 0
    for tag in ("R", "K"):
        want = [line for line in expected if line.startswith(tag)]
        have = [line for line in got if line.startswith(tag)]
        if len(want) != len(have):
            print("FAIL %s count: expected %d, got %d" % (tag, len(want), len(have)))
            failures += 1
        for want_line, have_line in zip(want, have):
            if want_line != have_line:
                failures += 1
                if failures < 5:
                    print("FAIL %s\n  expected %s\n  got      %s" % (tag, want_line, have_line))
    print("points=%d seed=%d jobs=%d: %s" % (args.points, args.seed, len(plan),
                                             "ok" if failures == 0 else "%d mismatches" % failures))
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
