import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
STAGE_LOGS = (
    "1_2_yosys",
    "2_1_floorplan",
    "3_3_place_gp",
    "3_5_place_dp",
    "4_1_cts",
    "5_1_grt",
    "5_2_route",
    "6_report",
)
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*"
                     r"Peak memory: (\d+)KB\.$")


class ReportError(Exception):
    pass


def read_layout(path):
    if not path.is_file():
        raise ReportError(f"{path.name} is missing")
    fields = {}
    slack = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) == 2 and words[0] in ("cells", "macros", "unrouted"):
            fields[words[0]] = int(words[1])
        elif len(words) == 2 and words[0] == "area":
            fields["area"] = float(words[1])
        elif (len(words) == 10 and words[0] == "slack" and words[1] in CORNERS
              and words[2] in CHECKS and words[4] == "depth" and words[6] == "from"
              and words[8] == "to"):
            slack[(words[1], words[2])] = (float(words[3]), int(words[5]), words[7], words[9])
        else:
            raise ReportError(f"{path.name}:{number}: cannot parse '{line}'")
    for name in ("cells", "macros", "area", "unrouted"):
        if name not in fields:
            raise ReportError(f"{path.name}: no {name} line")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"{path.name}: no {check} slack at {corner}")
    fields["slack"] = slack
    return fields


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"{path.name} is missing")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif not line.startswith((" ", "\t", "  ")) and line.strip():
            raise ReportError(f"{path.name}:{number}: cannot parse '{line}'")
    return count


def read_runtime(log_dir):
    seconds = 0.0
    peak_kb = 0
    for stage in STAGE_LOGS:
        log = log_dir / f"{stage}.log"
        if not log.is_file():
            raise ReportError(f"{log.name} is missing")
        times = [ELAPSED.match(line) for line in log.read_text().splitlines()
                 if line.startswith("Elapsed time:")]
        if not times or None in times:
            raise ReportError(f"{log.name}: no parsable elapsed time line")
    for log in sorted(log_dir.glob("*.log")):
        for line in log.read_text().splitlines():
            if not line.startswith("Elapsed time:"):
                continue
            match = ELAPSED.match(line)
            if not match:
                raise ReportError(f"{log.name}: cannot parse '{line}'")
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak_kb = max(peak_kb, int(memory))
    return seconds, peak_kb


def last_step(log_dir):
    steps = [stage for stage in STAGE_LOGS if (log_dir / f"{stage}.log").is_file()]
    return steps[-1] if steps else "none"


def report_unit(home, unit):
    base = Path("asap7") / unit / "base"
    report = home / unit / "reports" / base / "6_layout.rpt"
    if not report.is_file():
        raise ReportError(f"{report.name} is missing, last step log "
                          f"{last_step(home / unit / 'logs' / base)}")
    layout = read_layout(report)
    layout["drc"] = count_drc(home / unit / "reports" / base / "5_route_drc.rpt")
    layout["seconds"], layout["peak_kb"] = read_runtime(home / unit / "logs" / base)
    return layout


def main():
    parser = argparse.ArgumentParser(description="summarize the layout of every unit")
    parser.add_argument("home", type=Path, help="folder holding one flow folder per unit")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    columns = ["unit", "cells", "macros", "area um2"]
    columns += [f"{check} {corner}" for corner in CORNERS for check in CHECKS]
    columns += ["drc", "unrouted", "time min", "peak GB", "result"]
    print(" | ".join(columns))

    status = 0
    paths = []
    for unit in args.units:
        try:
            layout = report_unit(args.home, unit)
        except ReportError as error:
            print(f"{unit} | report error: {error}")
            status = 1
            continue
        slacks = [layout["slack"][(corner, check)][0] for corner in CORNERS for check in CHECKS]
        passed = layout["drc"] == 0 and layout["unrouted"] == 0 and min(slacks) >= 0
        row = [unit, str(layout["cells"]), str(layout["macros"]), f"{layout['area']:.0f}"]
        row += [f"{slack:.1f}" for slack in slacks]
        row += [str(layout["drc"]), str(layout["unrouted"]), f"{layout['seconds'] / 60:.0f}",
                f"{layout['peak_kb'] / 1024 / 1024:.1f}", "pass" if passed else "miss"]
        print(" | ".join(row))
        if not passed:
            status = 1
        for (corner, check), (slack, depth, start, end) in sorted(layout["slack"].items()):
            if slack < 0:
                paths.append(f"{unit} {check} {corner} {slack:.1f} ps, depth {depth}: "
                             f"{start} -> {end}")

    if paths:
        print("\nfailing paths (worst per corner and check)")
        print("\n".join(paths))
    return status


if __name__ == "__main__":
    sys.exit(main())
