#!/usr/bin/env python3
"""Sums the register toggles of a toggle-coverage file by unit and by module."""
import collections
import re
import sys

UNITS = [
    ("verification task groups", re.compile(r"\.u_verify\.g_group\[[^\]]*\]")),
    ("verification, rest", re.compile(r"\.u_verify\.")),
    ("capture", re.compile(r"\.u_capture\b")),
    ("replica builder", re.compile(r"\.u_replica\b")),
    ("FFT engine", re.compile(r"\.u_fft\b")),
    ("lanes", re.compile(r"\.g_lane\[[^\]]*\]")),
]
REGISTER = re.compile(r"^([A-Za-z0-9_]+_r)(\[|\.|:|$)")


def parse(path):
    with open(path, encoding="latin-1") as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            body, count = line.rstrip("\n").rsplit("' ", 1)
            fields = {}
            for item in body[3:].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            yield fields, int(count)


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: activity.py COVERAGE.dat CYCLES")
    cycles = int(sys.argv[2])
    by_unit = collections.Counter()
    by_module = collections.Counter()
    by_register = collections.Counter()
    points = 0
    for fields, count in parse(sys.argv[1]):
        if "toggle" not in fields.get("page", ""):
            continue
        points += 1
        name = fields.get("o", "")
        match = REGISTER.match(name)
        if not match:
            continue
        hierarchy = fields.get("h", "")
        module = fields["page"].split("/", 1)[-1]
        unit = next((label for label, pattern in UNITS if pattern.search(hierarchy)), "other")
        by_unit[unit] += count
        by_module[module] += count
        by_register[(unit, module, match.group(1))] += count
    if points == 0:
        sys.exit("no toggle points in " + sys.argv[1])
    print(f"register toggles over {cycles} cycles: {sum(by_unit.values())}")
    for label, _ in UNITS + [("other", None)]:
        if label in by_unit or label != "other":
            print(f"  {label:28s} {by_unit[label]:12d}")
    print("by module")
    for module, count in by_module.most_common():
        print(f"  {module:28s} {count:12d}")
    print("busiest registers")
    for (unit, module, register), count in by_register.most_common(40):
        if count == 0:
            break
        print(f"  {unit:28s} {module:24s} {register:28s} {count:10d}")


if __name__ == "__main__":
    main()
