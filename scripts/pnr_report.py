#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
STAGES = ("1_2_yosys", "2_1_floorplan", "3_3_place_gp", "3_5_place_dp", "4_1_cts", "5_1_grt",
          "5_2_route", "6_report")
NUMBER = r"-?\d+(?:\.\d+)?"
LAYOUT_LINE = re.compile(rf"(cells|macros|unrouted) (\d+)|(area) ({NUMBER})|"
                         rf"slack (WC|BC) (setup|hold) ({NUMBER}) depth (\d+) from (\S+) to (\S+)")
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*"
                     r"Peak memory: (\d+)KB\.$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path.name} is missing")
    return enumerate(path.read_text().splitlines(), 1)


def report_unit(home, unit):
    base = Path("asap7") / unit / "base"
    reports, logs = home / unit / "reports" / base, home / unit / "logs" / base
    if not (reports / "6_layout.rpt").is_file():
        steps = [stage for stage in STAGES if (logs / f"{stage}.log").is_file()] or ["none"]
        raise ReportError(f"6_layout.rpt is missing, last step log {steps[-1]}")

    # final figures
    found = {}
    for number, line in read_lines(reports / "6_layout.rpt"):
        m = LAYOUT_LINE.fullmatch(" ".join(line.split()))
        if not m:
            raise ReportError(f"6_layout.rpt:{number}: cannot parse '{line}'")
        if m[1]:
            found[m[1]] = int(m[2])
        elif m[3]:
            found["area"] = float(m[4])
        else:
            found[(m[5], m[6])] = (float(m[7]), m[8], m[9], m[10])
    for name in ("cells", "macros", "area", "unrouted"):
        if name not in found:
            raise ReportError(f"6_layout.rpt: no {name} line")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in found:
                raise ReportError(f"6_layout.rpt: no {check} slack at {corner}")

    # router violations
    found["drc"] = 0
    for number, line in read_lines(reports / "5_route_drc.rpt"):
        if line.startswith("violation type:"):
            found["drc"] += 1
        elif line.strip() and not line.startswith((" ", "\t")):
            raise ReportError(f"5_route_drc.rpt:{number}: cannot parse '{line}'")

    # run time and peak memory over every step
    for stage in STAGES:
        if not any(line.startswith("Elapsed time:") for _, line in read_lines(logs / f"{stage}.log")):
            raise ReportError(f"{stage}.log: no elapsed time line")
    found["seconds"], found["peak_kb"] = 0.0, 0
    for log in sorted(logs.glob("*.log")):
        for line in log.read_text().splitlines():
            if line.startswith("Elapsed time:"):
                m = ELAPSED.match(line)
                if not m:
                    raise ReportError(f"{log.name}: cannot parse '{line}'")
                found["seconds"] += int(m[1] or 0) * 3600 + int(m[2]) * 60 + float(m[3])
                found["peak_kb"] = max(found["peak_kb"], int(m[4]))
    return found


def main():
    parser = argparse.ArgumentParser(description="one line of layout figures per unit")
    parser.add_argument("home", type=Path, help="folder holding one flow folder per unit")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    pairs = [(corner, check) for corner in CORNERS for check in CHECKS]
    print(" | ".join(["unit", "cells", "macros", "area um2"] +
                     [f"{check} {corner}" for corner, check in pairs] +
                     ["drc", "unrouted", "time min", "peak GB", "result"]))
    status = 0
    failing = []
    for unit in args.units:
        try:
            found = report_unit(args.home, unit)
        except ReportError as error:
            print(f"{unit} | report error: {error}")
            status = 1
            continue
        slacks = [found[pair][0] for pair in pairs]
        passed = found["drc"] == 0 and found["unrouted"] == 0 and min(slacks) >= 0
        status |= not passed
        print(" | ".join([unit, str(found["cells"]), str(found["macros"]), f"{found['area']:.0f}"] +
                         [f"{slack:.1f}" for slack in slacks] +
                         [str(found["drc"]), str(found["unrouted"]),
                          f"{found['seconds'] / 60:.0f}", f"{found['peak_kb'] / 1024 / 1024:.1f}",
                          "pass" if passed else "miss"]))
        for corner, check in sorted(pairs):
            slack, depth, start, end = found[(corner, check)]
            if slack < 0:
                failing.append(f"{unit} {check} {corner} {slack:.1f} ps, depth {depth}: "
                               f"{start} -> {end}")
    if failing:
        print("\nfailing paths (worst per corner and check)")
        print("\n".join(failing))
    return status


if __name__ == "__main__":
    sys.exit(main())
