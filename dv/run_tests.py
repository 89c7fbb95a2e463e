#!/usr/bin/env python3
"""Runs the test list and ends with a line 'N passed, N failed'."""

import argparse
import os
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
TOP_RUN = os.path.join(ROOT, "dv", "tb", "top", "run.sh")

# Seconds assumed for a top-level test or build that times.txt does not list. The builds took about
# the same time each.
TYPICAL_TEST = {"default": 600, "r16k": 400, "c32": 400, "l10k": 300, "c12": 200, "r4k": 200, "r2k": 150,
                "r1k": 120}
TYPICAL_BUILD = 192


class Task:
    def __init__(self, name, command, timeout, env=None, slots=1, seconds=60.0, known=False, counted=True):
        self.name = name
        self.command = command
        self.timeout = timeout
        self.env = env or {}
        self.slots = slots
        self.seconds = seconds
        self.known = known
        self.counted = counted
        self.needs = []
        self.followers = []
        self.rank = None
        self.status = None
        self.folder = None
        # Build folders whose compiler intermediates are removed once this task and every task that
        # waits for it have ended, and whether those waiting tasks only run what was built.
        self.prune = []
        self.prune_early = False
        self.ended = False


def parse_list(path):
    """Lines 'name | time-out | command [| flags]'.

    The flags are 'known', 'slots=N', 'needs=NAME' for an entry that waits until NAME has passed, and
    'build' for an entry that only prepares others and is not counted as a test.
    """
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) not in (3, 4):
                sys.exit(f"{path}:{number}: expected 'name | timeout | command [| flags]'")
            flags = fields[3].split() if len(fields) == 4 else []
            slots = 1
            needs = []
            for flag in flags:
                if flag.startswith("slots="):
                    slots = int(flag.split("=", 1)[1])
                elif flag.startswith("needs="):
                    needs.append(flag.split("=", 1)[1])
                elif flag not in ("known", "build"):
                    sys.exit(f"{path}:{number}: unknown flag '{flag}'")
            tests.append((fields[0], int(fields[1]), fields[2], "known" in flags, slots, needs, "build" in flags))
    return tests


def read_times(path):
    """Seconds by (test, seed, build). A unit test has '-' for seed and build, a build is 'build - NAME'."""
    seconds = {}
    if path and os.path.exists(path):
        for line in open(path):
            fields = line.split()
            if line.startswith("#") or len(fields) < 4:
                continue
            seconds[tuple(fields[:3])] = float(fields[3])
    return seconds


def save_times(path, top_list, out):
    """Rewrites the top-level rows of times.txt with the CPU seconds that a run wrote to OUT/times.txt.

    Rows of the unit tests and builds stay, and a listed test that the run did not measure keeps its
    old row.
    """
    measured = {}
    for line in open(os.path.join(out, "times.txt")):
        fields = line.split()
        if len(fields) >= 5:
            measured[tuple(fields[:3])] = fields[4]
    head, kept, old = [], [], {}
    for line in open(path):
        fields = line.split()
        if line.startswith("#") and not kept and not old:
            head.append(line)
        elif len(fields) >= 4 and fields[1:3] == ["-", "-"] or fields[:1] == ["build"]:
            kept.append(line)
        elif len(fields) >= 4:
            old[tuple(fields[:3])] = fields[3]
    rows = []
    for line in open(top_list):
        fields = line.split()
        if line.startswith("#") or len(fields) < 3:
            continue
        key = tuple(fields[:3])
        if key in measured or key in old:
            rows.append(" ".join(key) + " " + measured.get(key, old.get(key)) + "\n")
    with open(path, "w") as handle:
        handle.writelines(head + kept + rows)
    print(f"{path}: {sum(key in measured for key in map(lambda row: tuple(row.split()[:3]), rows))} of "
          f"{len(rows)} top-level rows from {out}")


def top_tasks(path, out, timeout, times, build_jobs):
    """The scenario cases, the model checks, one build per build name and one task per listed test."""
    env = {"DV_OUT": out}
    cases = Task("top_cases", ["bash", TOP_RUN, "--cases"], timeout, env, slots=2, seconds=30, counted=False)
    model = Task("top_model", ["bash", TOP_RUN, "--model"], timeout, env, seconds=120)
    model.needs.append(cases)
    tasks = [cases, model]
    for task in tasks:
        task.folder = os.path.join(out, "runs", task.name)
    builds = {}
    for line in open(path):
        fields = line.split()
        if line.startswith("#") or len(fields) < 3:
            continue
        test, seed, build = fields[:3]
        if build not in builds:
            builds[build] = Task(f"build_{build}", ["bash", TOP_RUN, "--build", build], timeout,
                                 dict(env, DV_JOBS=str(build_jobs)), slots=build_jobs,
                                 seconds=times.get(("build", "-", build), TYPICAL_BUILD),
                                 counted=False)
            builds[build].folder = os.path.join(out, "runs", f"build_{build}")
            builds[build].prune = [os.path.join(out, f"build_{build}")]
            builds[build].prune_early = True
            # A profile-guided build runs one of its tests for training, on the cases.
            builds[build].needs.append(cases)
            tasks.append(builds[build])
        task = Task(f"top:{test}:{seed}:{build}", ["bash", TOP_RUN, "--run", test, seed, build], timeout, env,
                    seconds=times.get((test, seed, build), TYPICAL_TEST.get(build, 300)),
                    known=len(fields) > 3 and fields[3] == "known")
        task.needs += [cases, builds[build]]
        task.folder = os.path.join(out, "runs", f"{test}_{build}_{seed}")
        tasks.append(task)
    return tasks


def rank(task):
    """Seconds from the task's start to the end of the longest chain of tasks that wait for it."""
    if task.rank is None:
        task.rank = task.seconds + max((rank(follower) for follower in task.followers), default=0.0)
    return task.rank


def plan(waiting, jobs):
    """Start and end second of every task on idle cores if each takes its estimate, by the same rule as a run."""
    waiting = list(waiting)
    free = jobs
    now = 0.0
    running = []
    ends = {}
    while waiting or running:
        for task in list(waiting):
            if not all(need.name in ends and ends[need.name][1] <= now for need in task.needs):
                continue
            if task.slots > free:
                break
            waiting.remove(task)
            free -= task.slots
            running.append((now + task.seconds, task))
            ends[task.name] = (now, now + task.seconds)
        running.sort(key=lambda item: item[0])
        now, task = running.pop(0)
        free += task.slots
    return ends


# COMPILER INTERMEDIATES
# Precompiled headers, objects and archives are most of a build folder and are not read once the
# executable is linked. A disk that fills is a failed run, so they are removed as soon as no task
# can compile in that folder again.
INTERMEDIATES = (".gch", ".o", ".a", ".d")


def prune(folder):
    for base, _, names in os.walk(folder):
        for name in names:
            if name.endswith(INTERMEDIATES):
                try:
                    os.remove(os.path.join(base, name))
                except OSError:
                    pass


def prune_ended(task):
    """Prunes the folders of the tasks that have now ended with every task that waits for them."""
    for candidate in [task] + task.needs:
        if not candidate.ended:
            continue
        if candidate.prune_early and candidate.status == "pass" or all(f.ended for f in candidate.followers):
            for folder in candidate.prune + ([candidate.folder] if candidate.folder else []):
                prune(folder)


def run_task(task, build):
    folder = task.folder or os.path.join(build, task.name)
    os.makedirs(folder, exist_ok=True)
    log_path = os.path.join(folder, "log.txt")
    env = dict(os.environ, TEST_BUILD=os.path.abspath(folder), **task.env)
    # JOBS of the caller sets the size of the peak bench's search, so no test sees it.
    env.pop("JOBS", None)
    command = task.command if isinstance(task.command, list) else ["bash", "-c", task.command]
    start = time.time()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, env=env, cwd=ROOT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=task.timeout)
            status = "pass" if code == 0 else f"fail (exit {code})"
        except subprocess.TimeoutExpired:
            # The whole group, since a build or a simulator outlives its shell.
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = f"fail (time-out after {task.timeout} s)"
    return status, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="", help="unit tests, 'name | time-out | command [| flags]'")
    parser.add_argument("--top", default="", help="top-level test list, 'test seed build [known]'")
    parser.add_argument("--top-out", default="", help="folder of the top-level builds and runs")
    parser.add_argument("--top-timeout", type=int, default=3600, help="seconds for each top-level build or test")
    parser.add_argument("--times", default=os.path.join(ROOT, "dv", "tb", "top", "times.txt"))
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build-jobs", type=int, default=2, help="compiler jobs of each top-level build")
    parser.add_argument("--only", default="")
    parser.add_argument("--plan", action="store_true", help="print the schedule that the estimates give, run nothing")
    parser.add_argument("--save-times", action="store_true",
                        help="write the CPU seconds of the top-level tests of the last run into --times, run nothing")
    args = parser.parse_args()
    if args.save_times:
        save_times(args.times, args.top, os.path.abspath(args.top_out or os.path.join(args.build, "top")))
        return 0
    jobs = max(1, args.jobs)
    times = read_times(args.times)

    tasks = []
    if args.list:
        entries = parse_list(args.list)
        by_name = {}
        for name, timeout, command, known, slots, _, build in entries:
            seconds = times.get((name, "-", "-"), timeout / 3)
            by_name[name] = Task(name, command, timeout, slots=min(slots, jobs), seconds=seconds, known=known,
                                 counted=not build)
            by_name[name].folder = os.path.join(os.path.abspath(args.build), name)
            tasks.append(by_name[name])
        for name, _, _, _, _, needs, _ in entries:
            for need in needs:
                if need not in by_name:
                    sys.exit(f"{args.list}: {name} needs '{need}', which is not listed")
                by_name[name].needs.append(by_name[need])
    if args.top:
        out = os.path.abspath(args.top_out or os.path.join(args.build, "top"))
        tasks += top_tasks(args.top, out, args.top_timeout, times, min(args.build_jobs, jobs))
    if args.only:
        wanted = [task for task in tasks if args.only in task.name]
        keep = set()
        stack = list(wanted)
        while stack:
            task = stack.pop()
            if task.name not in keep:
                keep.add(task.name)
                stack += task.needs
        tasks = [task for task in tasks if task.name in keep]
    if not any(task.counted for task in tasks):
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    # LONGEST CHAIN FIRST
    # Every task starts as soon as what it needs has passed and enough slots are free, the one
    # with the longest chain behind it first, so a build starts ahead of the tests that wait for it.
    for task in tasks:
        for need in task.needs:
            need.followers.append(task)
    waiting = sorted(tasks, key=rank, reverse=True)
    if args.plan:
        ends = plan(waiting, jobs)
        for task in sorted(waiting, key=lambda task: ends[task.name][0]):
            start, end = ends[task.name]
            print(f"{task.name:40s} {task.slots:2d} {start:7.0f} {end:7.0f}")
        total = sum(task.seconds * task.slots for task in tasks)
        print(f"expected: {max(end for _, end in ends.values()):.0f} s on {jobs} cores, "
              f"{total:.0f} core-seconds, longest chain {max(rank(task) for task in tasks):.0f} s")
        return 0
    os.makedirs(args.build, exist_ok=True)
    summary = open(os.path.join(args.build, "results.txt"), "w")
    lock = threading.Condition()
    state = {"free": jobs, "done": []}

    def worker(task):
        # A failure of the runner itself is the task's failure, so that the run still ends.
        try:
            status, seconds, log_path = run_task(task, args.build)
        except Exception as error:  # noqa: BLE001
            status, seconds, log_path = f"fail (runner error: {error})", 0.0, os.devnull
        with lock:
            state["free"] += task.slots
            state["done"].append((task, status, seconds, log_path))
            lock.notify()

    passed = failed = expected = 0

    def report(task, status, seconds, log_path):
        nonlocal passed, failed, expected
        task.status = "pass" if status == "pass" else "fail"
        task.ended = True
        prune_ended(task)
        if not task.counted:
            if status != "pass":
                print(f"{task.name:40s} {'FAIL, ' + status:40s} {seconds:7.1f} s")
                print_tail(log_path)
            return
        summary.write(f"{task.name}\t{task.status}\t{seconds:.0f}\n")
        summary.flush()
        if status == "pass":
            passed += 1
            label = "PASS (listed as a known issue)" if task.known else "PASS"
        elif task.known:
            expected += 1
            label = f"KNOWN ISSUE, {status}"
        else:
            failed += 1
            label = f"FAIL, {status}"
        print(f"{task.name:40s} {label:40s} {seconds:7.1f} s", flush=True)
        if status != "pass" and not task.known:
            print_tail(log_path)

    running = 0
    while waiting or running:
        with lock:
            while state["done"]:
                task, status, seconds, log_path = state["done"].pop(0)
                running -= 1
                report(task, status, seconds, log_path)
            # A task whose need failed fails without running.
            for task in [task for task in waiting if any(need.status == "fail" for need in task.needs)]:
                waiting.remove(task)
                failed_needs = ", ".join(need.name for need in task.needs if need.status == "fail")
                report(task, f"fail ({failed_needs} failed)", 0.0, os.devnull)
            # Strictly in order: a task that needs more cores than are free holds back the ones behind it.
            for task in list(waiting):
                if not all(need.status == "pass" for need in task.needs):
                    continue
                if task.slots > state["free"]:
                    break
                waiting.remove(task)
                state["free"] -= task.slots
                running += 1
                threading.Thread(target=worker, args=(task,), daemon=True).start()
            if running and not state["done"]:
                lock.wait()

    print(f"known issues failing as listed: {expected}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def print_tail(log_path):
    if os.path.exists(log_path) and log_path != os.devnull:
        with open(log_path, errors="replace") as log:
            tail = log.readlines()[-30:]
        print("".join("    " + line for line in tail))


if __name__ == "__main__":
    sys.exit(main())
