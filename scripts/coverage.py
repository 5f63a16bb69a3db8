#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
CASES = ROOT / "dv/tests/cases"
EXCLUSIONS = CASES / "coverage_exclusions.txt"
PLAN = ROOT / "doc/test_plan.rst"
TARGET = 90.0

errors = []


def error(message):
    errors.append(message)


def list_keys():
    """Every row key of the unit and top-level test lists."""
    keys = []
    for kind, name in (("unit", "unit_tests.txt"), ("top", "top_tests.txt")):
        for line in (CASES / name).read_text().splitlines():
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if kind == "unit":
                keys.append(f"unit:{fields[0]}:{fields[1]}")
            else:
                keys.append(f"top:{fields[0]}:{fields[1]}:{fields[2]}")
    return keys


def read_results(test_dir):
    """Rows whose coverage counts; a failed row or a missing file is an error."""
    results = test_dir / "results.tsv"
    if not results.exists():
        error(f"{results} is missing; make test writes it")
        return []
    rows = {}
    for line in results.read_text().splitlines():
        fields = line.split("\t")
        if len(fields) != 9:
            error(f"cannot parse result line: {line}")
            continue
        rows[fields[0]] = fields
    counted = []
    for key in list_keys():
        if key not in rows:
            error(f"{key} has no result; coverage needs every listed test")
            continue
        expect, status, reason = rows[key][5], rows[key][6], rows[key][8]
        if status != "PASS":
            if expect == "known":
                print(f"coverage: {key} not counted, known issue ({status}): {reason}")
            else:
                error(f"{key} {status}, and coverage needs it to pass")
            continue
        data = test_dir / "coverage" / f"{key}.dat"
        if not data.exists():
            error(f"{data} is missing")
            continue
        counted.append(key)
    return counted


def checking_lines(path):
    """Lines of the assertion and simulation-only code under `ifndef SYNTHESIS."""
    lines = set()
    depth = 0
    for number, text in enumerate(path.read_text().splitlines(), 1):
        stripped = text.strip()
        if depth == 0:
            if stripped.startswith("`ifndef SYNTHESIS"):
                depth = 1
                lines.add(number)
            continue
        lines.add(number)
        if stripped.startswith(("`ifdef", "`ifndef")):
            depth += 1
        elif stripped.startswith("`endif") or (depth == 1 and stripped.startswith("`else")):
            depth -= 1
    return lines


def return_arms(path):
    """Lines of an if whose taken arm is a return, which Verilator 5.052 never counts as hit."""
    lines = path.read_text().splitlines()
    found = set()
    for number, text in enumerate(lines, 1):
        if re.match(r"\s*(end\s+)?(else\s+)?if\s*\(.*\)\s*return\b", text):
            found.add(number)
    return found


def read_exclusions():
    """(file, line, kind) -> reason; kind is None for every point of the line."""
    found = {}
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        m = re.match(r"(rtl/\S+\.sv):(\d+)(?::(\w+))?\s+(\S.*)$", line)
        if not m:
            error(f"{EXCLUSIONS.name}:{number}: cannot parse: {line}")
            continue
        found[(m.group(1), int(m.group(2)), m.group(3))] = m.group(4)
    return found


def expand_lines(spec, first):
    lines = set()
    for part in spec.split(",") if spec else [str(first)]:
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(merged):
    """Line and branch points of rtl/, merged over instances."""
    lines = {}
    branches = {}
    text = merged.read_text(errors="replace").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        error(f"{merged} is not a coverage file")
        return lines, branches
    for line in text[1:]:
        m = re.match(r"C '(.*)' (\d+)$", line)
        if not m:
            error(f"cannot parse coverage line: {line[:120]!r}")
            continue
        fields = dict(f.split("\x02", 1) for f in m.group(1).split("\x01") if f)
        count = int(m.group(2))
        file = fields.get("f", "")
        if not file.startswith("rtl/"):
            continue
        kind = fields.get("t")
        first = int(fields["l"])
        if kind == "line":
            for number in expand_lines(fields.get("S"), first):
                point = (file, number, "line")
                lines[point] = lines.get(point, 0) + count
        elif kind == "branch":
            point = (file, first, fields["o"], int(fields["n"]))
            branches[point] = branches.get(point, 0) + count
        else:
            error(f"unknown point type {kind} in {line[:120]!r}")
    return lines, branches


def code_table(merged, report):
    lines, branches = read_points(merged)
    excluded = read_exclusions()
    used = set()
    checking = {}
    returns = {}
    unmeasured = []

    def counted(file, number, kind):
        if file not in checking:
            checking[file] = checking_lines(ROOT / file)
            returns[file] = return_arms(ROOT / file)
        if number in checking[file]:
            return False
        if kind == "if" and number in returns[file]:
            unmeasured.append(f"{file}:{number}")
            return False
        for ex in ((file, number, None), (file, number, kind)):
            if ex in excluded:
                used.add(ex)
                return False
        return True

    table = {}
    missed = []
    for (file, number, _), count in lines.items():
        if counted(file, number, "line"):
            row = table.setdefault(file, [0, 0, 0, 0])
            row[0] += count > 0
            row[1] += 1
            if not count:
                missed.append(f"{file}:{number} line")
    for (file, number, kind, _), count in branches.items():
        if counted(file, number, kind):
            row = table.setdefault(file, [0, 0, 0, 0])
            row[2] += count > 0
            row[3] += 1
            if not count:
                missed.append(f"{file}:{number} {kind}")
    for ex in excluded:
        if ex not in used:
            error(f"exclusion {ex[0]}:{ex[1]} matches no point")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    def row_text(name, row):
        line_pc, branch_pc = percent(row[0], row[1]), percent(row[2], row[3])
        low = [what for what, pc in (("lines", line_pc), ("branches", branch_pc)) if pc < TARGET]
        if low:
            error(f"{name}: {' and '.join(low)} below {TARGET:.0f}%")
        return (f"{name:28} {row[0]:6}/{row[1]:<6} {line_pc:6.1f}% {row[2]:6}/{row[3]:<6} "
                f"{branch_pc:6.1f}%  {'below target' if low else ''}")

    report.append(f"{'unit':28} {'lines':>21} {'branches':>21}")
    total = [0, 0, 0, 0]
    for file in sorted(table):
        report.append(row_text(Path(file).stem, table[file]))
        total = [a + b for a, b in zip(total, table[file])]
    report.append(row_text("total", total))
    report.append(f"{len(excluded)} exclusions listed in {EXCLUSIONS.relative_to(ROOT)}")
    report.append(f"{len(unmeasured)} taken arms of an if that returns left out, because Verilator "
                  f"never counts them: {' '.join(sorted(set(unmeasured)))}")
    report.append("")
    report.append(f"missed points: {len(missed)}")
    report += sorted(missed, key=lambda m: (m.split(":")[0], int(m.split(":")[1].split()[0])))


def list_table(lines, start):
    """Rows of the list-table that begins at or after line start, as lists of cell text."""
    rows = []
    i = start
    while i < len(lines) and ".. list-table::" not in lines[i]:
        i += 1
    for text in lines[i + 1:]:
        stripped = text.strip()
        if stripped.startswith("* - "):
            rows.append([stripped[4:]])
        elif stripped.startswith("- ") and rows:
            rows[-1].append(stripped[2:])
        elif stripped and rows and text.startswith("       "):
            rows[-1][-1] += " " + stripped
        elif stripped and rows:
            break
    return rows


def plan_points():
    lines = PLAN.read_text().splitlines()
    try:
        start = lines.index("Cover points")
        commands_at = lines.index("Command points", start)
    except ValueError:
        error(f"{PLAN.relative_to(ROOT)} lacks the sections Cover points and Command points")
        return []
    commands = []
    for opcodes, statuses in list_table(lines, commands_at)[1:]:
        for opcode in re.findall(r"0x[0-9a-f]{2}", opcodes):
            commands += [f"command.{opcode}.{s}" for s in re.findall(r"[A-Z_]{2,}", statuses)]
    points = []
    for row in list_table(lines, start)[1:]:
        cell = row[1]
        values = {}
        for name, listed in re.findall(r"<(\w+)> one of ([\d, and]+\d)", cell):
            values[name] = re.findall(r"\d+", listed)
        for name, low, high in re.findall(r"<(\w+)> from (\d+) to (\d+)", cell):
            values[name] = [str(v) for v in range(int(low), int(high) + 1)]
        ranges = re.finditer(r"``([\w.]*?)(\d+)`` to ``\1(\d+)``", cell)
        spans = []
        for m in ranges:
            points += [f"{m.group(1)}{v}" for v in range(int(m.group(2)), int(m.group(3)) + 1)]
            spans.append(m.span())
        for m in re.finditer(r"``([^`]+)``", cell):
            if any(low <= m.start() < high for low, high in spans):
                continue
            name = m.group(1)
            if name == "command.<opcode>.<status>":
                points += commands
                continue
            expanded = [name]
            for field in re.findall(r"<(\w+)>", name):
                if field not in values:
                    error(f"cover point {name}: no values given for <{field}>")
                    expanded = []
                expanded = [p.replace(f"<{field}>", v) for p in expanded for v in values[field]]
            points += expanded
    if not commands:
        error("no command points found in the Command points table")
    return points


def cover_table(test_dir, keys, report):
    counts = {}
    for key in keys:
        if not key.startswith("top:"):
            continue
        for line in (test_dir / "logs" / f"{key}.log").read_text(errors="replace").splitlines():
            if not line.startswith("cover "):
                continue
            m = re.match(r"cover (\S+) (\d+)$", line)
            if not m:
                error(f"{key}: cannot parse cover line: {line}")
                continue
            counts[m.group(1)] = counts.get(m.group(1), 0) + int(m.group(2))
    points = plan_points()
    missed = [p for p in points if not counts.get(p)]
    report.append("")
    report.append(f"{'cover point':36} {'count':>10}")
    for point in points:
        state = "hit" if counts.get(point) else "MISSED"
        report.append(f"{point:36} {counts.get(point, 0):10}  {state}")
    report.append(f"cover points: {len(points) - len(missed)} of {len(points)} hit")
    for point in missed:
        error(f"cover point {point} missed")


def main():
    parser = argparse.ArgumentParser(description="code coverage and cover points of make test")
    parser.add_argument("test_dir", help="folder of make test, run with coverage")
    parser.add_argument("merged", help="coverage file merged by verilator_coverage")
    parser.add_argument("report", help="report file to write")
    args = parser.parse_args()
    test_dir = Path(args.test_dir)
    merged = Path(args.merged)
    keys = read_results(test_dir)
    report = []
    if not merged.exists():
        error(f"{merged} is missing")
    else:
        code_table(merged, report)
    cover_table(test_dir, keys, report)
    Path(args.report).write_text("\n".join(report) + "\n")
    print("\n".join(report))
    for message in errors:
        print(f"coverage: {message}")
    if errors:
        print(f"coverage: FAIL, {len(errors)} problems")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
