#!/usr/bin/env python3
"""Runs the test list and ends with a line 'N passed, N failed'."""

import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time


def parse_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) not in (3, 4):
                sys.exit(f"{path}:{number}: expected 'name | timeout | command [| known]'")
            name, timeout, command = fields[0], int(fields[1]), fields[2]
            known = len(fields) == 4 and fields[3] == "known"
            tests.append((name, timeout, command, known))
    return tests


def run_one(test, build):
    name, timeout, command, known = test
    folder = os.path.join(build, name)
    os.makedirs(folder, exist_ok=True)
    log_path = os.path.join(folder, "log.txt")
    env = dict(os.environ, TEST_BUILD=os.path.abspath(folder))
    start = time.time()
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(["bash", "-c", command], stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout, env=env)
            status = "pass" if result.returncode == 0 else f"fail (exit {result.returncode})"
        except subprocess.TimeoutExpired:
            status = f"fail (time-out after {timeout} s)"
    return name, status, known, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--only", default="")
    args = parser.parse_args()

    tests = parse_list(args.list)
    if args.only:
        tests = [test for test in tests if args.only in test[0]]
    if not tests:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    # Longest first, taking the time-out as the measure, so no long test starts last.
    order = sorted(tests, key=lambda test: test[1], reverse=True)
    os.makedirs(args.build, exist_ok=True)
    summary = open(os.path.join(args.build, "results.txt"), "w")

    passed = failed = expected = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, status, known, seconds, log_path in pool.map(lambda t: run_one(t, args.build), order):
            summary.write(f"{name}\t{'pass' if status == 'pass' else 'fail'}\t{seconds:.0f}\n")
            summary.flush()
            ok = status == "pass"
            if ok:
                passed += 1
                label = "PASS (listed as a known issue)" if known else "PASS"
            elif known:
                expected += 1
                label = f"KNOWN ISSUE, {status}"
            else:
                failed += 1
                label = f"FAIL, {status}"
            print(f"{name:40s} {label:40s} {seconds:7.1f} s")
            if not ok and not known:
                with open(log_path) as log:
                    tail = log.readlines()[-30:]
                print("".join("    " + line for line in tail))

    print(f"known issues failing as listed: {expected}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
