"""Reads the reports of one finished unit layout and fails on any miss."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# Units with a sample clock, and the crossing groups that their corner reports
# must hold
CROSSING_UNITS = ("fe",)
CROSSINGS = ("read_pointer", "write_pointer", "storage_read")


def fail(unit, message):
    print(f"pnr check: {unit}: {message}")
    sys.exit(1)


def read_json(unit, path):
    if not path.is_file():
        fail(unit, f"{path} is missing")
    return json.loads(path.read_text())


def figure(unit, metrics, key):
    if key not in metrics:
        fail(unit, f"the flow reports no {key}")
    return metrics[key]


def main():
    flow, top, unit = Path(sys.argv[1]), sys.argv[2], sys.argv[3]
    logs = flow / "logs" / "asap7" / top / unit
    reports = flow / "reports" / "asap7" / top / unit
    results = flow / "results" / "asap7" / top / unit

    for name in ("6_final.v", "6_final.def", "6_final.spef", "6_final.gds"):
        if not (results / name).is_file():
            fail(unit, f"{name} is missing")

    # ROUTING
    route = read_json(unit, logs / "5_2_route.json")
    drc = figure(unit, route, "detailedroute__route__drc_errors")
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.is_file():
        fail(unit, "5_route_drc.rpt is missing")
    drc_lines = [line for line in drc_report.read_text().splitlines() if line.strip()]

    # CORNER TIMING
    # One report for each corner, each timed with that corner alone loaded
    slack = {}
    unrouted = {}
    crossing = {}
    for corner in CORNERS:
        corners_report = reports / f"6_corners_{corner}.rpt"
        if not corners_report.is_file():
            fail(unit, f"{corners_report.name} is missing")
        for line in corners_report.read_text().splitlines():
            words = line.split()
            if len(words) == 4 and words[0] == "corner" and words[1] == corner:
                slack[(words[1], words[2])] = float(words[3])
            elif len(words) == 2 and words[0] == "unrouted":
                unrouted[corner] = int(words[1])
            elif (
                len(words) == 6
                and words[0] == "crossing"
                and words[1] == corner
                and words[2] in CROSSINGS
                and words[3].isdigit()
                and words[4].isdigit()
            ):
                if words[5] == "none":
                    fail(unit, f"no bounded {words[2]} path at {corner}")
                crossing[(corner, words[2])] = (int(words[3]), int(words[4]), float(words[5]))
            else:
                fail(unit, f"unparsed line in {corners_report.name}: {line!r}")
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                fail(unit, f"no {check} slack at {corner}")
        if corner not in unrouted:
            fail(unit, f"no count of unrouted nets at {corner}")
        if unit in CROSSING_UNITS:
            for group in CROSSINGS:
                if (corner, group) not in crossing:
                    fail(unit, f"no {group} crossing at {corner}")
                covered, total, _ = crossing[(corner, group)]
                if total == 0 or covered != total:
                    fail(unit, f"{group} at {corner}: {covered} of {total} flops under the delay limit")
    unrouted = max(unrouted.values())

    # SIZE
    finish = read_json(unit, logs / "6_report.json")
    stdcells = figure(unit, finish, "finish__design__instance__count__stdcell")
    taps = finish.get("finish__design__instance__count__class:tap_cell", 0)
    macros = figure(unit, finish, "finish__design__instance__count__macros")
    area = figure(unit, finish, "finish__design__instance__area__stdcell") + figure(
        unit, finish, "finish__design__instance__area__macros"
    )
    errors = figure(unit, finish, "finish__flow__errors__count")

    row = (
        f"{unit} ({top}): cells {stdcells - taps:,} macros {macros} area {area:,.0f} um2"
        f" | setup WC {slack[('WC', 'setup')]:.1f} BC {slack[('BC', 'setup')]:.1f}"
        f" | hold WC {slack[('WC', 'hold')]:.1f} BC {slack[('BC', 'hold')]:.1f}"
        f" | DRC {drc} | unrouted {unrouted}"
    )
    for group in CROSSINGS:
        if all((corner, group) in crossing for corner in CORNERS):
            row += f" | {group} WC {crossing[('WC', group)][2]:.1f} BC {crossing[('BC', group)][2]:.1f}"
    print(f"pnr check: {row}")

    misses = []
    if drc != 0 or drc_lines:
        misses.append(f"{drc} router DRC violations")
    if unrouted != 0:
        misses.append(f"{unrouted} unrouted nets")
    if errors != 0:
        misses.append(f"{errors} flow errors")
    for (corner, check), value in sorted(slack.items()):
        if value < 0:
            misses.append(f"{check} slack {value:.1f} ps at {corner}")
    for (corner, group), (_, _, value) in sorted(crossing.items()):
        if value < 0:
            misses.append(f"{group} slack {value:.1f} ps at {corner}")
    if misses:
        fail(unit, ", ".join(misses))
    print(f"pnr check: {unit}: passed")


if __name__ == "__main__":
    main()
