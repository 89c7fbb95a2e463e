"""Random dwells for the capture unit and the comparison against the model."""

import argparse
import random
import subprocess
import sys

from capture_model import capture


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--points", type=int, required=True)
    parser.add_argument("--dwell", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    points, dwell = args.points, args.dwell
    step = -(-(points << 32) // dwell)
    band = rng.randint(0, 1)
    half_bin = rng.randint(0, 1)
    shift = rng.choice([0, 1, 2, 3, 5, 7]) if points <= dwell else rng.choice([0, 1, 2])
    carrier = rng.randrange(1 << 32)
    half_bin_word = rng.randrange(1 << 32)
    base_time = rng.randrange(1 << 40)
    start_tick = rng.randint(0, 3)
    frames = start_tick + 1 + dwell + 3
    bad_at = rng.randrange(frames) if rng.random() < 0.5 else None

    levels = list(range(-15, 16, 2))
    lines = ["J %d %d %d %d %d %d %d %d %d 0" % (band, half_bin, shift, carrier, half_bin_word,
                                                  dwell, step, base_time, start_tick)]
    stream = []
    for frame in range(frames):
        pair = []
        for _ in range(2):
            if rng.random() < 0.3:
                value = (rng.choice([15, -15]), rng.choice([15, -15]))
            else:
                value = (rng.choice(levels), rng.choice(levels))
            pair.append(value)
        bad = [0, 0]
        if frame == bad_at:
            which = rng.randint(0, 1)
            bad[which] = 1
            pair[which] = (0, 0)
        stream.append((pair, bad))
        lines.append("S %d %d %d %d %d %d" % (pair[0][0], pair[0][1], bad[0],
                                              pair[1][0], pair[1][1], bad[1]))
    with open("stim.txt", "w") as handle:
        handle.write("\n".join(lines) + "\n")

    first = start_tick + 1
    dwell_samples = [stream[first + n][0][band] for n in range(dwell)]
    dwell_bad = any(stream[first + n][1][band] for n in range(dwell))
    frequency = (carrier + (half_bin_word if half_bin else 0)) % (1 << 32)
    expected = capture(dwell_samples, points, dwell, step, frequency, shift)

    sim = subprocess.run([args.sim], capture_output=True, text=True)
    if sim.returncode != 0 or "%Error" in sim.stdout:
        print(sim.stdout[-2000:], sim.stderr[-2000:])
        print("FAIL points=%d dwell=%d seed=%d: simulator error" % (points, dwell, args.seed))
        return 1
    writes = {}
    order = []
    done = []
    idle = []
    with open("dut.txt") as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "P":
                writes.setdefault(int(fields[1]), []).append(int(fields[2]))
                order.append(int(fields[1]))
            elif fields[0] == "D":
                done.append((int(fields[1]), int(fields[2])))
            elif fields[0] == "B":
                idle.append((int(fields[1]), int(fields[2])))
    errors = []
    if len(order) != points:
        errors.append("%d writes for %d points" % (len(order), points))
    if sorted(writes) != list(range(points)) or any(len(v) != 1 for v in writes.values()):
        errors.append("points not written exactly once")
    for p in range(points):
        got = writes.get(p, [None])[0]
        if got != expected[p]:
            errors.append("point %d: expected %s, got %s" % (p, expected[p], got))
            if len(errors) > 5:
                break
    if idle != [(0, 0)]:
        errors.append("bad and busy after reset %s, expected [(0, 0)]" % idle)
    if done != [(base_time + first, int(dwell_bad))]:
        errors.append("done %s, expected %s" % (done, [(base_time + first, int(dwell_bad))]))
    for error in errors[:6]:
        print("FAIL", error)
    print("points=%d dwell=%d seed=%d shift=%d: %s" % (points, dwell, args.seed, shift,
                                                       "ok" if not errors else "mismatch"))
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main())
