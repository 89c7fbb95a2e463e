#!/usr/bin/env python3
import subprocess
import sys

import numpy as np


def check(binary, points, seed, path):
    subprocess.run([binary, "fft", str(points), str(seed), path], check=True)
    with open(path) as handle:
        size, exponent = (int(v) for v in handle.readline().split())
        rows = np.loadtxt(handle, dtype=np.int64)
    assert size == points
    x = rows[:, 0] + 1j * rows[:, 1]
    expected = np.fft.fft(x)
    model = np.zeros(points, dtype=complex)
    model[rows[:, 2]] = (rows[:, 3] + 1j * rows[:, 4]) * 2.0 ** exponent
    scale = np.sqrt(np.mean(np.abs(expected) ** 2))
    error = np.sqrt(np.mean(np.abs(model - expected) ** 2)) / scale
    print(f"fft {points} seed {seed}: exponent {exponent}, relative rms error {error:.4f}")
    # Eight-bit words with block scaling leave 7 to 11 percent rms error on white
    # input, while a wrong twiddle or output order gives more than 100 percent.
    return error < 0.15


def main():
    binary, folder = sys.argv[1], sys.argv[2]
    ok = True
    for points in (1024, 2048, 4096):
        for seed in (1, 2):
            ok = check(binary, points, seed, f"{folder}/fft_{points}_{seed}.txt") and ok
    print("fft check:", "PASS" if ok else "FAIL")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
