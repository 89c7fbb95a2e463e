#!/usr/bin/env python3
"""Applies each mutant row to a copy of the tree and runs the row's test; a killed mutant passes."""

import argparse
import concurrent.futures
import ctypes
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
BUILD_VARIABLES = ["BUILD_DIR", "TEST_BUILD", "VERIFY_BUILD", "DV_OUT", "TMPDIR"]
MAX_JOBS = 8
MAKE_ERROR = re.compile(r"^g?make(\[\d+\])?: \*\*\* ")


def read_table(path):
    rows = []
    header = None
    with open(path) as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if header is None:
                header = fields
                continue
            rows.append(dict(zip(header, fields)))
    return rows


def listed_tests(tree):
    """Tests of dv/tests.txt by name, as (command, time-out)."""
    tests = {}
    path = os.path.join(tree, "dv", "tests.txt")
    if os.path.exists(path):
        for line in open(path):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) >= 3:
                tests[fields[0]] = (fields[2], int(fields[1]))
    return tests


def resolve(test, tree, listed, unlisted):
    if test in listed:
        return listed[test]
    script = os.path.join("dv", "tb", test.removesuffix("_unit"), "run.sh")
    if unlisted and os.path.exists(os.path.join(tree, script)):
        return "bash " + script, None
    return None, None


def copy_tree(source, target):
    if os.path.exists(target):
        shutil.rmtree(target)
    shutil.copytree(source, target, symlinks=True, ignore=lambda folder, names: [
        name for name in names if folder == source and name in (".git", "build")])


def build_failed(folder):
    for base, _, files in os.walk(folder):
        for name in files:
            if name == "build.log":
                with open(os.path.join(base, name), errors="replace") as log:
                    # Verilator's own errors, and a C++ compile or link that failed under its make
                    if any(line.startswith("%Error") or MAKE_ERROR.match(line) for line in log):
                        return True
    return False


def adopt_orphans():
    """Makes this process the reaper of the processes whose parent dies before them.

    A test that is stopped leaves its simulator and compiler without their shell, and only a
    process that waits for them counts their CPU time in its own and in that of the CI run.
    """
    try:
        ctypes.CDLL(None, use_errno=True).prctl(36, 1, 0, 0, 0)  # PR_SET_CHILD_SUBREAPER
    except (OSError, AttributeError):
        pass


def stop_group(process):
    """Kills the test's own group, simulators started by run.sh included, and waits for all of it."""
    os.killpg(process.pid, signal.SIGKILL)
    process.wait()
    for _ in range(100):
        try:
            pid, _ = os.waitpid(-process.pid, os.WNOHANG)
        except ChildProcessError:
            return
        if pid == 0:
            time.sleep(0.05)


def first_failure(path, offset):
    """Offset read so far and whether a line from there on reports a failed check."""
    with open(path, "rb") as log:
        log.seek(offset)
        text = log.read()
    end = text.rfind(b"\n") + 1
    failed = any(line.startswith(b"FAIL") for line in text[:end].split(b"\n"))
    return offset + end, failed


def run_test(tree, command, folder, timeout, stop_at_failure=False):
    """Returns (outcome, seconds): pass, fail, build error or time-out.

    With stop_at_failure the test is ended at the first line that starts with FAIL, which every bench
    prints for a failed check, so the rest of its checks and configurations do not run.
    """
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    env = dict(os.environ)
    env.pop("JOBS", None)
    for name in BUILD_VARIABLES:
        env[name] = folder
    start = time.time()
    log_path = os.path.join(folder, "test.log")
    stopped = False
    offset = 0
    with open(log_path, "w") as log:
        process = subprocess.Popen(["bash", "-c", command], cwd=tree, stdout=log, stderr=subprocess.STDOUT,
                                   env=env, start_new_session=True)
        while True:
            try:
                status = process.wait(timeout=2)
                break
            except subprocess.TimeoutExpired:
                pass
            if time.time() - start > timeout:
                stop_group(process)
                return "time-out", time.time() - start
            if stop_at_failure:
                offset, stopped = first_failure(log_path, offset)
                if stopped:
                    stop_group(process)
                    status = 1
                    break
    seconds = time.time() - start
    if stopped:
        with open(log_path, "a") as log:
            log.write("\nstopped at the first failed check\n")
    if build_failed(folder):
        return "build error", seconds
    return ("pass" if status == 0 else "fail"), seconds


def locate(row, tree):
    """Line number of the row's old text in the copy, nearest the drawn one, or None when it is gone.

    Runs of white space do not count, so reformatting a line does not lose its row.
    """
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return None
    lines = [" ".join(line.split()) for line in open(path).read().split("\n")]
    old = " ".join(row["old"].split())
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == old:
        return number
    matches = [index + 1 for index, line in enumerate(lines) if line == old]
    if not matches:
        return None
    return min(matches, key=lambda match: abs(match - number))


def mutate(row, base, folder):
    tree = os.path.join(folder, "tree")
    copy_tree(base, tree)
    number = locate(row, tree)
    if number is None:
        return None
    path = os.path.join(tree, row["file"])
    lines = open(path).read().split("\n")
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return tree


def read_survivors(path):
    """Rows that survive for a written reason: equivalent, waived or open."""
    listed = {}
    if not os.path.exists(path):
        return listed
    with open(path) as handle:
        for line in handle:
            if not line.strip() or line.startswith("#") or line.startswith("id\t"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 3 or fields[1] not in ("equivalent", "waived", "open"):
                sys.exit(f"{path}: bad line: {line.strip()}")
            listed[fields[0]] = (fields[1], fields[2])
    return listed


def read_baseline(path):
    """Seconds of each test that passed in a run of dv/run_tests.py on this same tree, or {}.

    The results are used only when they are newer than every file of the RTL and the testbenches.
    """
    if not path or not os.path.exists(path):
        return {}
    written = os.path.getmtime(path)
    for folder in ("rtl", os.path.join("dv", "tb"), os.path.join("dv", "model"), os.path.join("dv", "cover")):
        for base, _, names in os.walk(os.path.join(ROOT, folder)):
            if any(os.path.getmtime(os.path.join(base, name)) > written for name in names):
                print(f"baseline {path} is older than {base}, so the tests run again")
                return {}
    passed = {}
    for line in open(path):
        fields = line.split()
        if len(fields) == 3 and fields[1] == "pass":
            passed[fields[0]] = float(fields[2])
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=MAX_JOBS)
    parser.add_argument("--only", default="", help="comma-separated row ids")
    parser.add_argument("--baseline", default="",
                        help="results.txt of a test run on this tree, whose passing tests are not run again")
    parser.add_argument("--wait-for", default="",
                        help="file that marks the baseline complete; the rows run before it appears")
    parser.add_argument("--unlisted", action="store_true",
                        help="run rows whose test is not in dv/tests.txt from dv/tb/<unit>/run.sh")
    args = parser.parse_args()
    jobs = max(1, min(args.jobs, MAX_JOBS))
    build = os.path.abspath(args.build)
    adopt_orphans()

    rows = read_table(args.table)
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("no mutant selected")
        print("0 passed, 1 failed")
        return 1

    # SNAPSHOT OF THE TREE
    base = os.path.join(build, "base")
    copy_tree(ROOT, base)
    listed = listed_tests(base)

    # TESTS ON THE UNMODIFIED DESIGN
    tests = {}
    for name in sorted({row["test"] for row in rows}):
        command, timeout = resolve(name, base, listed, args.unlisted)
        tests[name] = {"command": command, "timeout": timeout, "ready": False, "why": "test not listed"}

    def prepare(name):
        """Marks the test ready when it passed on the unmodified design, in the baseline or in a run of its own."""
        test = tests[name]
        if name in earlier:
            outcome, seconds, note = "pass", earlier[name], " (from the test run)"
        else:
            clean = os.path.join(build, "clean", name)
            outcome, seconds = run_test(base, test["command"], clean, test["timeout"])
            for entry in os.listdir(clean):
                if entry != "test.log":
                    shutil.rmtree(os.path.join(clean, entry), ignore_errors=True)
                    if os.path.exists(os.path.join(clean, entry)):
                        os.remove(os.path.join(clean, entry))
            note = ""
        print(f"unmodified {name:10s} {outcome:12s} {seconds:7.1f} s{note}", flush=True)
        if outcome == "pass":
            test["ready"] = True
            test["seconds"] = seconds
            test["limit"] = max(test["timeout"] or 0, 4 * seconds, seconds + 300)
        else:
            test["why"] = f"test is '{outcome}' on the unmodified design"

    runnable = [name for name in tests if tests[name]["command"]]
    earlier = {}
    if not args.wait_for:
        earlier = read_baseline(args.baseline)
        with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
            list(pool.map(prepare, runnable))

    # MUTANTS
    # With --wait-for the rows run beside the test run, and a row's verdict counts only once its
    # test has passed on the unmodified design.
    def run_row(row):
        test = tests[row["test"]]
        if not test["command"] or (not args.wait_for and not test["ready"]):
            return row, "pending", test["why"], 0.0
        folder = os.path.join(build, row["id"])
        tree = mutate(row, base, folder)
        if tree is None:
            return row, "line gone", "old text not found in the copy", 0.0
        limit = test.get("limit") or max(test["timeout"] or 0, 1800)
        outcome, seconds = run_test(tree, test["command"], os.path.join(folder, "out"), limit, stop_at_failure=True)
        verdict = {"fail": "killed", "pass": "survived"}.get(outcome, outcome)
        # Only the log is kept, so that the rows' builds do not fill the disk.
        log = os.path.join(folder, "test.log")
        shutil.move(os.path.join(folder, "out", "test.log"), log)
        shutil.rmtree(os.path.join(folder, "out"))
        shutil.rmtree(tree)
        return row, verdict, log, seconds

    # Rows of the longest tests first, so that none of them starts last.
    rows.sort(key=lambda row: tests[row["test"]].get("seconds") or tests[row["test"]]["timeout"] or 0, reverse=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(run_row, rows))

    if args.wait_for:
        while not os.path.exists(args.wait_for):
            time.sleep(10)
        earlier = read_baseline(args.baseline)
        with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
            list(pool.map(prepare, runnable))
        results = [(row, verdict, detail, seconds)
                   if tests[row["test"]]["ready"] or verdict in ("line gone", "pending")
                   else (row, "pending", tests[row["test"]]["why"], seconds)
                   for row, verdict, detail, seconds in results]

    counts = {"passed": 0, "failed": 0, "pending": 0, "listed": 0}
    listed = read_survivors(os.path.join(os.path.dirname(os.path.abspath(__file__)), "survivors.tsv"))
    for row, verdict, detail, seconds in results:
        where = f"{row['file']}:{row['line']}"
        print(f"{row['id']:4s} {verdict:12s} {row['class']:8s} {row['test']:8s} {where:40s} {seconds:7.1f} s")
        if verdict == "killed":
            counts["passed"] += 1
        elif verdict == "pending":
            counts["pending"] += 1
            print(f"     pending: {detail}")
        elif verdict == "survived" and row["id"] in listed:
            counts["listed"] += 1
            kind, reason = listed[row["id"]]
            print(f"     survived as listed ({kind}): {reason}")
        else:
            counts["failed"] += 1
            print(f"     {row['old']}\n  -> {row['new']}\n     log: {detail}")

    print(f"pending, test not yet passing or not listed: {counts['pending']}")
    print(f"survivors listed in survivors.tsv: {counts['listed']}")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
