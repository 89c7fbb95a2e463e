#!/usr/bin/env python3
"""Runs one replica case on the simulator and compares every point word with a NumPy model."""

import argparse
import os
import subprocess
import sys

import numpy as np

PILOT, CM, CL, E1C = 0, 1, 2, 3
JUMP_LATENCY_MAX = 512  # cycles, mls_pkg
SIGNALS = {"pilot": PILOT, "cm": CM, "cl": CL, "e1c": E1C}


def lfsr_chips(taps, init, length, count):
    """Chip sequence of the programmable LFSR, reloaded after `length` steps (0 for never)."""
    chips = np.zeros(count, dtype=np.int64)
    state = init
    steps = 0
    for k in range(count):
        chips[k] = state & 1
        state = (state >> 1) ^ (taps if state & 1 else 0)
        steps += 1
        if length != 0 and steps == length:
            state = init
            steps = 0
    return chips


def replica_values(signal, rate, dwell, code_len, code_bits, mask, taps, init, lfsr_len, cl_chip):
    n = np.arange(dwell, dtype=np.uint64)
    phase = n * np.uint64(rate)
    frac = (phase & np.uint64(0xFFFFFFFF)).astype(np.int64)
    period = code_len if signal in (PILOT, E1C) else 2 * code_len
    chip = ((phase >> np.uint64(32)) % np.uint64(period)).astype(np.int64)
    if signal == E1C:
        # One code period with BOC(1,1) only, whatever the TMBOC mask, then zeros.
        first_period = (phase >> np.uint64(32)) < np.uint64(code_len)
        values = (1 - 2 * code_bits[chip]) * np.where(frac < (1 << 31), 1, -1)
        return np.where(first_period, values, 0)
    if signal == PILOT:
        bit = 1 - 2 * code_bits[chip]
        boc11 = np.where(frac < (1 << 31), 1, -1)
        twelfths = ((frac >> 16) * 12) >> 16
        boc61 = np.where(twelfths % 2 == 0, 1, -1)
        use_boc61 = ((mask >> (chip % 33)) & 1).astype(bool)
        return bit * np.where(use_boc61, boc61, boc11)
    if signal == CM:
        chips = 1 - 2 * lfsr_chips(taps, init, lfsr_len, code_len)
        return np.where(chip % 2 == 0, chips[chip // 2], 0)
    # CL segment: the generator starts at cl_chip and runs on through the composite wrap, and the
    # second half of the dwell is zero.
    composite = (phase >> np.uint64(32)).astype(np.int64)
    position = (cl_chip + np.maximum(composite - 1, 0) // 2) % lfsr_len
    chips = 1 - 2 * lfsr_chips(taps, init, lfsr_len, lfsr_len)
    values = np.where(composite % 2 == 1, chips[position], 0)
    return np.where(n.astype(np.int64) < dwell // 2, values, 0)


def replica_scale(points, dwell):
    """Shift that puts the fullest point at the top of the word, 7 - b(ceil(L / N)).

    A negative scale shifts right and rounds down."""
    per_point = (dwell + points - 1) // points
    return 7 - per_point.bit_length()


def grid(values, points, step):
    """Point values on the capture grid, None where a point gets nothing."""
    dwell = len(values)
    out = [None] * points
    if points <= dwell:
        for n in range(dwell):
            p = (n * step) >> 32
            if p < points:
                out[p] = values[n] if out[p] is None else out[p] + values[n]
        return out
    for p in range(points):
        owner = (p << 32) // step
        out[p] = values[min(owner, dwell - 1)]
    return out


def word(value, scale):
    scaled = int(value) << scale if scale >= 0 else int(value) >> -scale
    if not -128 <= scaled <= 127:
        raise ValueError(f"replica point {value} at scale {scale} does not fit the word")
    return (scaled & 0xFF) << 8


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--signal", choices=SIGNALS, required=True)
    parser.add_argument("--points", type=int, required=True)
    parser.add_argument("--dwell", type=int, required=True)
    parser.add_argument("--rate", type=lambda text: int(text, 0), default=1 << 30)
    parser.add_argument("--code-len", type=int, default=1023)
    parser.add_argument("--lfsr-len", type=int, default=0, help="CL short cycle, CM uses the code length")
    parser.add_argument("--cl-chip", type=int, default=0, help="first CL chip of a CL job")
    parser.add_argument("--busy", type=int, default=0)
    parser.add_argument("--abort", type=int, default=0)
    parser.add_argument("--grant", type=int, default=27)
    parser.add_argument("--latency", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    signal = SIGNALS[args.signal]
    points, dwell = args.points, args.dwell
    step = ((points << 32) + dwell - 1) // dwell
    channel = int(rng.integers(0, 32))
    mask = int(rng.integers(0, 1 << 33, dtype=np.uint64))
    words = [int(x) for x in rng.integers(0, 1 << 32, size=512, dtype=np.uint64)]
    code_bits = np.array([(words[c // 32] >> (c % 32)) & 1 for c in range(args.code_len)])
    taps = int(rng.integers(1, 1 << 32, dtype=np.uint64)) | 0x80000000
    init = int(rng.integers(1, 1 << 32, dtype=np.uint64))
    cl_len = args.lfsr_len if args.lfsr_len else int(rng.integers(50, 2000))
    lfsr_len = args.code_len if signal == CM else cl_len

    values = replica_values(signal, args.rate, dwell, args.code_len, code_bits, mask, taps, init,
                            lfsr_len, args.cl_chip)
    scale = replica_scale(points, dwell)
    expected = grid(values, points, step)

    os.makedirs(args.work, exist_ok=True)
    tag = f"{args.signal}_{points}_{dwell}_{args.seed}"
    code_file = os.path.join(args.work, f"code_{tag}.hex")
    out_file = os.path.join(args.work, f"dut_{tag}.txt")
    with open(code_file, "w") as handle:
        handle.write("".join(f"{w:08x}\n" for w in words))
    lfsr = (f"+cm_taps={taps:x}", f"+cm_init={init:x}") if signal == CM else \
        (f"+cl_taps={taps:x}", f"+cl_init={init:x}")
    command = [
        args.sim, f"+verilator+seed+{args.seed}", f"+code={code_file}", f"+out={out_file}",
        f"+channel={channel}", f"+signal={signal}", f"+rate={args.rate:x}", f"+dwell={dwell}",
        f"+step={step:x}", f"+code_len={args.code_len}", f"+cl_len={cl_len}", f"+mask={mask:x}",
        f"+busy={args.busy}", f"+abort={args.abort}", f"+grant={args.grant}",
        f"+latency={args.latency}", f"+cl_chip={args.cl_chip}", *lfsr
    ]
    name = f"{args.signal} N={points} L={dwell} rate={args.rate:#x} seed={args.seed}"
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=600)
    except (OSError, subprocess.TimeoutExpired) as error:
        print(f"FAIL {name}: {error}")
        return 1
    if result.returncode != 0 or not os.path.exists(out_file):
        print(f"FAIL {name}: simulator exit {result.returncode}")
        print(result.stdout[-2000:], result.stderr[-2000:])
        return 1

    got = {}
    problems = []
    cycles = None
    finished = False
    with open(out_file) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "P":
                address, data = int(fields[1]), int(fields[2])
                if address in got:
                    problems.append(f"point {address} written twice")
                got[address] = data
            elif fields[0] == "D":
                cycles = int(fields[1])
            elif fields[0] == "E":
                problems.append(line.strip())
            elif fields[0] == "X":
                finished = True
    if not finished or cycles is None:
        problems.append("simulation did not finish")

    expected_points = [p for p in range(points) if expected[p] is not None]
    if len(got) != len(expected_points):
        problems.append(f"{len(got)} points written, {len(expected_points)} expected")
    mismatches = 0
    for p in expected_points:
        want = word(expected[p], scale)
        if got.get(p) != want:
            if mismatches < 8:
                problems.append(f"point {p}: got {got.get(p)}, expected {want:#06x}")
            mismatches += 1
    if mismatches:
        problems.append(f"{mismatches} point words differ")

    # Throughput: a cycle takes every sample up to the second chip boundary, at most four, or
    # writes one point. The margin covers the pipeline, the load wait and code word stalls.
    per_cycle = max(1, min(4, (1 << 32) // args.rate))
    jump = JUMP_LATENCY_MAX if signal == CL else 0
    bound = max((dwell + per_cycle - 1) // per_cycle, points) * 5 // 4 + args.busy + jump + 64
    if cycles is not None and cycles > bound:
        problems.append(f"{cycles} cycles, more than {bound}")

    if problems:
        print(f"FAIL {name}")
        for problem in problems[:12]:
            print("  " + problem)
        return 1
    print(f"PASS {name}: {len(got)} points, {cycles} cycles")
    return 0


if __name__ == "__main__":
    sys.exit(main())
