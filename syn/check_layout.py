#!/usr/bin/env python3
"""Layout check: reads the flow's logs, metrics and reports of each unit."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")

# The reset synchronizer's own reset input is the chip's asynchronous reset, so
# its flops have no timed release.
UNTIMED_RELEASE = {"reset_sync"}

LOGS = ("1_2_yosys", "2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_1_grt", "5_2_route", "6_report")

NETS = re.compile(r"nets routed (\d+) unrouted (\d+)")
SLACK = re.compile(r"corner (\w+) (setup|hold|recovery|removal) worst (-?[\d.]+) total (-?[\d.]+) failing (\d+)")
NO_PATHS = re.compile(r"corner (\w+) (setup|hold|recovery|removal) no paths")
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)")


def metric(path, name):
    value = json.loads(path.read_text()).get(name)
    if not isinstance(value, (int, float)):
        raise ValueError(f"{path.name} has no {name}")
    return value


def check_unit(work, unit):
    base = ("asap7", "hyd_llc", unit)
    logs = work.joinpath("logs", *base)
    reports = work.joinpath("reports", *base)
    problems = []

    # Run time of every step
    for name in LOGS:
        if not (logs / f"{name}.log").is_file():
            raise ValueError(f"no log {logs / name}.log")
    seconds = 0.0
    for log in sorted(logs.glob("*.log")):
        times = ELAPSED.findall(log.read_text(errors="replace"))
        if not times:
            raise ValueError(f"no elapsed time in {log}")
        for hours, minutes, secs in times:
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)

    cells = metric(logs / "6_report.json", "finish__design__instance__count__stdcell")
    violations = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    if violations != 0:
        problems.append(f"{violations} router DRC violations")

    # Routed nets and slack at each corner
    lines = (reports / "6_corner_slack.rpt").read_text().splitlines()
    routed = None
    slacks = {}
    untimed = set()
    for line in lines:
        if match := NETS.fullmatch(line):
            routed, unrouted = int(match[1]), int(match[2])
            if routed == 0 or unrouted != 0:
                problems.append(f"{unrouted} nets unrouted, {routed} routed")
        elif match := SLACK.fullmatch(line):
            worst, total = float(match[3]), float(match[4])
            slacks[match[1], match[2]] = (worst, total, int(match[5]))
            if worst < 0:
                problems.append(f"{match[1]} {match[2]} slack {worst} ps")
        elif match := NO_PATHS.fullmatch(line):
            untimed.add((match[1], match[2]))
            if match[2] in ("setup", "hold") or unit not in UNTIMED_RELEASE:
                problems.append(f"{match[1]} {match[2]} has no timed path")
        else:
            raise ValueError(f"unparsed line in 6_corner_slack.rpt: {line!r}")
    missing = [f"{c} {k}" for c in CORNERS for k in CHECKS if (c, k) not in slacks.keys() | untimed]
    if routed is None or missing:
        raise ValueError(f"6_corner_slack.rpt lacks {', '.join(missing) or 'the routed nets'}")

    figures = ", ".join(f"{c} {k} {slacks[c, k][0]:+.1f} ps (TNS {slacks[c, k][1]:.1f}, "
                        f"{slacks[c, k][2]} failing)" if (c, k) in slacks else f"{c} {k} untimed"
                        for c in CORNERS for k in CHECKS)
    print(f"{unit}: {int(cells)} cells, {routed} nets routed, DRC {int(violations)}, {figures}, "
          f"{seconds / 60:.1f} min")
    return problems


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: check_layout.py WORK_HOME UNIT...")
    work = Path(sys.argv[1])
    failed = False
    for unit in sys.argv[2:]:
        try:
            problems = check_unit(work, unit)
        except (OSError, ValueError) as error:
            problems = [str(error)]
        for problem in problems:
            print(f"  FAIL  {unit}: {problem}")
        failed |= bool(problems)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
