#!/usr/bin/env python3
"""Merges the coverage data of the test runs and checks lines, branches and cover points."""

import argparse
import fnmatch
import glob
import os
import subprocess
import sys
from collections import defaultdict


def read_exclusions(path):
    """Lines 'kind | pattern | reason'; kind is file, line, point, gap or region."""
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 3 or fields[0] not in ("file", "line", "point", "gap", "region") or not fields[2]:
                sys.exit(f"{path}:{number}: expected 'file|line|point|gap|region | pattern | reason'")
            rules.append(tuple(fields))
    return rules


def region_lines(path, opening):
    """Lines from each directive that reads 'opening' to its own `endif, nested directives counted."""
    lines = set()
    depth = 0
    start = None
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = " ".join(text.split())
            if start is None and text.startswith(opening):
                start, depth = number, 0
            if start is None:
                continue
            if text.startswith(("`ifdef", "`ifndef")):
                depth += 1
            elif text.startswith("`endif"):
                depth -= 1
                if depth == 0:
                    lines.update(range(start, number + 1))
                    start = None
    return lines


def parse_point(key):
    """Fields of one Verilator coverage key, separated by \\x01 and \\x02."""
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            end = line.rindex("'")
            points.append((parse_point(line[3:end]), int(line[end + 1:].strip())))
    return points


def counted_points(path, root, excluded):
    """Lines, branches and cover points that one data file reaches and that count in the figures."""
    rtl = os.path.join(os.path.abspath(root), "rtl") + os.sep
    reached = set()
    for fields, count in read_points(path):
        if count == 0:
            continue
        source = os.path.abspath(fields.get("f", ""))
        page = fields.get("page", "")
        if page.startswith("v_user") or page.startswith("v_covergroup"):
            hierarchy = fields.get("h", "")
            if ".u_cover_" in hierarchy:
                hierarchy = hierarchy[hierarchy.find(".u_cover_") + 1:].split(".", 1)[-1]
            reached.add((os.path.basename(source), hierarchy))
            continue
        relative = os.path.relpath(source, root)
        line = fields.get("l", "0")
        if not source.startswith(rtl) or excluded("file", relative) or excluded("line", f"{relative}:{line}"):
            continue
        reached.add((relative, line, page.split("/")[0], fields.get("o", ""), fields.get("n", "")))
    return reached


def spare_seeds(files, root, excluded):
    """Top-level runs (TEST_BUILD_SEED.dat) of a test with several seeds whose counted points every
    other run still reaches once the runs listed before them are taken out, the longest first."""
    reached = {path: counted_points(path, root, excluded) for path in files}
    seconds = {}
    for times in glob.glob(os.path.join(os.path.dirname(files[0]), "..", "times.txt")):
        for line in open(times):
            fields = line.split()
            if len(fields) >= 5:
                seconds[f"{fields[0]}_{fields[2]}_{fields[1]}"] = float(fields[4])
    runs = {}
    for path in files:
        name = os.path.basename(path)[:-4]
        test = name.rsplit("_", 1)[0]
        if os.path.basename(os.path.dirname(path)) == "coverage" and name.rsplit("_", 1)[-1].isdigit():
            runs.setdefault(test, []).append(path)
    spare = []
    for test, paths in sorted(runs.items()):
        if len(paths) < 2:
            continue
        for path in sorted(paths, key=lambda path: -seconds.get(os.path.basename(path)[:-4], 0))[:-1]:
            others = set().union(*(reached[other] for other in files if other != path and other not in spare))
            if reached[path] <= others:
                spare.append(path)
    return [os.path.basename(path)[:-4] for path in spare]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder searched for *.dat files")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--root", default=os.getcwd())
    parser.add_argument("--line-goal", type=float, default=90.0)
    parser.add_argument("--branch-goal", type=float, default=90.0)
    parser.add_argument("--spare", action="store_true",
                        help="also list the top-level seeds that add no counted line, branch or cover point")
    args = parser.parse_args()

    # A simulator's own coverage.dat may have been written by several runs at once, so only the
    # files that the testbenches name themselves are read.
    files = sorted(path for path in glob.glob(os.path.join(args.data, "**", "*.dat"), recursive=True)
                   if os.path.basename(path) != "coverage.dat")
    if not files:
        print(f"coverage: no coverage data under {args.data}")
        return 1
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + files)
    if result.returncode != 0 or not os.path.exists(merged):
        print("coverage: merging failed")
        return 1
    rules = read_exclusions(args.exclusions)

    # LINES AND BRANCHES OF THE RTL
    rtl = os.path.join(os.path.abspath(args.root), "rtl") + os.sep
    lines = defaultdict(int)
    branches = defaultdict(int)
    cover_points = defaultdict(int)
    for fields, count in read_points(merged):
        source = os.path.abspath(fields.get("f", ""))
        page = fields.get("page", "")
        line = int(fields.get("l", "0"))
        if page.startswith("v_user") or page.startswith("v_covergroup"):
            # A point bound into several instances is one point of the plan.
            hierarchy = fields.get("h", "")
            if ".u_cover_" in hierarchy:
                hierarchy = hierarchy[hierarchy.find(".u_cover_") + 1:].split(".", 1)[-1]
            cover_points[(os.path.basename(source), 0, hierarchy)] += count
            continue
        if not source.startswith(rtl):
            continue
        relative = os.path.relpath(source, args.root)
        if page.startswith("v_line"):
            lines[(relative, line)] += count
        elif page.startswith("v_branch"):
            branches[(relative, line, fields.get("o", ""), fields.get("n", ""))] += count

    regions = {}

    def in_region(relative, line):
        if relative not in regions:
            regions[relative] = set()
            for rule_kind, pattern, _ in rules:
                if rule_kind == "region":
                    regions[relative] |= region_lines(os.path.join(args.root, relative), pattern)
        return line in regions[relative]

    def excluded(kind, name):
        if kind == "line":
            relative, line = name.rsplit(":", 1)
            if in_region(relative, int(line)):
                return True
        for rule_kind, pattern, _ in rules:
            if rule_kind == kind and fnmatch.fnmatch(name, pattern):
                return True
        return False

    def measure(table):
        total = hit = 0
        for key, count in table.items():
            relative, line = key[0], key[1]
            if excluded("file", relative) or excluded("line", f"{relative}:{line}"):
                continue
            total += 1
            hit += count > 0
        return total, hit

    line_total, line_hit = measure(lines)
    branch_total, branch_hit = measure(branches)
    line_pct = 100.0 * line_hit / line_total if line_total else 0.0
    branch_pct = 100.0 * branch_hit / branch_total if branch_total else 0.0

    # PER-FILE TABLE
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (relative, line), count in lines.items():
        if not excluded("line", f"{relative}:{line}"):
            per_file[relative][0] += 1
            per_file[relative][1] += count > 0
    for key, count in branches.items():
        if not excluded("line", f"{key[0]}:{key[1]}"):
            per_file[key[0]][2] += 1
            per_file[key[0]][3] += count > 0

    def missed_in(relative):
        total, hit, btotal, bhit = per_file[relative]
        return total - hit + btotal - bhit

    with open(os.path.join(args.out, "files.txt"), "w") as report:
        for relative in sorted(per_file):
            total, hit, btotal, bhit = per_file[relative]
            note = " (excluded)" if excluded("file", relative) else ""
            report.write(f"{relative:48s} lines {hit:5d}/{total:5d}  branches {bhit:5d}/{btotal:5d}{note}\n")
        for key, count in sorted(lines.items()):
            if count == 0 and not excluded("file", key[0]) and not excluded("line", f"{key[0]}:{key[1]}"):
                report.write(f"missed line {key[0]}:{key[1]}\n")

    # COVER POINTS OF THE TEST PLAN
    missed = []
    unlisted = []
    reached = []
    gaps = []
    closed = []
    with open(os.path.join(args.out, "points.txt"), "w") as report:
        for (source, line, label), count in sorted(cover_points.items()):
            name = f"{source}:{label}"
            listed = excluded("point", name)
            gap = excluded("gap", name)
            report.write(f"{count:10d}  {name}{'  (listed)' if listed else ''}{'  (gap)' if gap else ''}\n")
            if count == 0:
                (missed if listed else gaps if gap else unlisted).append(name)
            elif listed:
                reached.append(name)
            elif gap:
                closed.append(name)

    print(f"coverage data: {len(files)} runs merged into {merged}")
    print(f"lines:    {line_hit} of {line_total} ({line_pct:.1f} %), goal {args.line_goal:.0f} %")
    print(f"branches: {branch_hit} of {branch_total} ({branch_pct:.1f} %), goal {args.branch_goal:.0f} %")
    print(f"cover points: {len(cover_points) - len(missed) - len(gaps) - len(unlisted)} of {len(cover_points)} hit, "
          f"{len(missed)} out of reach with a listed reason, {len(gaps)} missed as listed gaps of the tests, "
          f"{len(unlisted)} missed without a reason")
    for name in gaps:
        print(f"  gap of the tests: {name}")
    for name in closed:
        print(f"  listed as a gap but hit, take it off the list: {name}")
    for name in unlisted:
        print(f"  missed: {name}")
    for name in reached:
        print(f"  listed as out of reach but hit: {name}")
    print("files with the most missed lines and branches:")
    for relative in sorted((name for name in per_file if not excluded("file", name)), key=missed_in,
                           reverse=True)[:10]:
        total, hit, btotal, bhit = per_file[relative]
        print(f"  {relative:48s} lines {hit:5d}/{total:5d}  branches {bhit:5d}/{btotal:5d}")
    if args.spare:
        spare = spare_seeds(files, os.path.abspath(args.root), excluded)
        print(f"seeds whose lines, branches and cover points the other runs all reach: {len(spare)}")
        for name in spare:
            print(f"  spare: {name}")
    print(f"per-file figures in {os.path.join(args.out, 'files.txt')}, "
          f"cover points in {os.path.join(args.out, 'points.txt')}")
    if not cover_points:
        print("coverage: no cover point in the data")
        return 1
    ok = line_pct >= args.line_goal and branch_pct >= args.branch_goal and not unlisted and not reached and not closed
    print("coverage: pass" if ok else "coverage: FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
