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


# every listed row must pass, or be a known issue that is not counted
def counted_keys(test_dir):
    results = test_dir / "results.tsv"
    if not results.exists():
        errors.append(f"{results} is missing; make test writes it")
        return []
    rows = {}
    for line in results.read_text().splitlines():
        fields = line.split("\t")
        if len(fields) != 9:
            errors.append(f"cannot parse result line: {line}")
            continue
        rows[fields[0]] = fields
    keys = []
    for kind, width in (("unit", 2), ("top", 3)):
        for line in (CASES / f"{kind}_tests.txt").read_text().splitlines():
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            key = ":".join([kind] + fields[:width])
            if key not in rows:
                errors.append(f"{key} has no result; coverage needs every listed test")
                continue
            expect, status, reason = rows[key][5], rows[key][6], rows[key][8]
            if status != "PASS" and expect == "known":
                print(f"coverage: {key} not counted, known issue ({status}): {reason}")
            elif status != "PASS":
                errors.append(f"{key} {status}, and coverage needs it to pass")
            elif not (test_dir / "coverage" / f"{key}.dat").exists():
                errors.append(f"{test_dir / 'coverage' / f'{key}.dat'} is missing")
            else:
                keys.append(key)
    return keys


# Checking code under `ifndef SYNTHESIS is never counted. Verilator 5.052 gives no count to the
# taken arm of an if whose body is a return, so those arms are left out and listed.
def uncounted_lines(file):
    checking, returns = set(), set()
    depth = 0
    for number, text in enumerate((ROOT / file).read_text().splitlines(), 1):
        stripped = text.strip()
        if re.match(r"\s*(end\s+)?(else\s+)?if\s*\(.*\)\s*return\b", text):
            returns.add(number)
        if depth == 0 and not stripped.startswith("`ifndef SYNTHESIS"):
            continue
        checking.add(number)
        if stripped.startswith(("`ifdef", "`ifndef")):
            depth += 1
        elif stripped.startswith("`endif") or (depth == 1 and stripped.startswith("`else")):
            depth -= 1
    return checking, returns


def read_exclusions():
    found = {}
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        m = re.match(r"(rtl/\S+\.sv):(\d+)(?::(\w+))?\s+(\S.*)$", line)
        if not m:
            errors.append(f"{EXCLUSIONS.name}:{number}: cannot parse: {line}")
            continue
        found[(m[1], int(m[2]), m[3])] = m[4]
    return found


def read_points(merged):
    points = {}
    text = merged.read_text(errors="replace").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        errors.append(f"{merged} is not a coverage file")
        return points
    for line in text[1:]:
        m = re.match(r"C '(.*)' (\d+)$", line)
        if not m:
            errors.append(f"cannot parse coverage line: {line[:120]!r}")
            continue
        fields = dict(f.split("\x02", 1) for f in m[1].split("\x01") if f)
        file, kind, first = fields.get("f", ""), fields.get("t"), int(fields["l"])
        if not file.startswith("rtl/"):
            continue
        if kind == "line":
            numbers = set()
            for part in (fields.get("S") or str(first)).split(","):
                low, _, high = part.partition("-")
                numbers.update(range(int(low), int(high or low) + 1))
            keys = [(file, number, "line", 0) for number in numbers]
        elif kind == "branch":
            keys = [(file, first, fields["o"], int(fields["n"]))]
        else:
            errors.append(f"unknown point type {kind} in {line[:120]!r}")
            continue
        for key in keys:
            points[key] = points.get(key, 0) + int(m[2])
    return points


def code_table(merged, report):
    points = read_points(merged)
    excluded = read_exclusions()
    used = set()
    uncounted = {}
    unmeasured = set()
    table = {}
    missed = []
    for (file, number, kind, _), count in points.items():
        if file not in uncounted:
            uncounted[file] = uncounted_lines(file)
        checking, returns = uncounted[file]
        if number in checking:
            continue
        if kind == "if" and number in returns:
            unmeasured.add(f"{file}:{number}")
            continue
        matched = [ex for ex in ((file, number, None), (file, number, kind)) if ex in excluded]
        if matched:
            used.add(matched[0])
            continue
        row = table.setdefault(file, [0, 0, 0, 0])
        column = 0 if kind == "line" else 2
        row[column] += count > 0
        row[column + 1] += 1
        if not count:
            missed.append((file, number, kind))
    for ex in excluded:
        if ex not in used:
            errors.append(f"exclusion {ex[0]}:{ex[1]} matches no point")

    def row_text(name, row):
        line_pc, branch_pc = (100.0 * hit / total if total else 100.0
                              for hit, total in (row[:2], row[2:]))
        low = [what for what, pc in (("lines", line_pc), ("branches", branch_pc)) if pc < TARGET]
        if low:
            errors.append(f"{name}: {' and '.join(low)} below {TARGET:.0f}%")
        return (f"{name:28} {row[0]:6}/{row[1]:<6} {line_pc:6.1f}% {row[2]:6}/{row[3]:<6} "
                f"{branch_pc:6.1f}%  {'below target' if low else ''}")

    report.append(f"{'unit':28} {'lines':>21} {'branches':>21}")
    for file in sorted(table):
        report.append(row_text(Path(file).stem, table[file]))
    report.append(row_text("total", [sum(column) for column in zip(*table.values())] or [0] * 4))
    report.append(f"{len(excluded)} exclusions listed in {EXCLUSIONS.relative_to(ROOT)}")
    report.append(f"{len(unmeasured)} taken arms of an if that returns left out, because Verilator "
                  f"never counts them: {' '.join(sorted(unmeasured))}")
    report.append("")
    report.append(f"missed points: {len(missed)}")
    lines_first = sorted(missed, key=lambda m: (m[0], m[1], m[2] != "line"))
    report += [f"{file}:{number} {kind}" for file, number, kind in lines_first]


def list_table(lines, start):
    rows = []
    while start < len(lines) and ".. list-table::" not in lines[start]:
        start += 1
    for text in lines[start + 1:]:
        stripped = text.strip()
        if stripped.startswith("* - "):
            rows.append([stripped[4:]])
        elif stripped.startswith("- ") and rows:
            rows[-1].append(stripped[2:])
        elif stripped and rows and text.startswith("       "):
            rows[-1][-1] += " " + stripped
        elif stripped and rows:
            break
    return rows[1:]


def plan_points():
    lines = PLAN.read_text().splitlines()
    if "Cover points" not in lines or "Command points" not in lines:
        errors.append(f"{PLAN.relative_to(ROOT)} lacks the sections Cover points and Command points")
        return []
    commands = []
    for opcodes, statuses in list_table(lines, lines.index("Command points")):
        for opcode in re.findall(r"0x[0-9a-f]{2}", opcodes):
            commands += [f"command.{opcode}.{s}" for s in re.findall(r"[A-Z_]{2,}", statuses)]
    if not commands:
        errors.append("no command points found in the Command points table")
    points = []
    for row in list_table(lines, lines.index("Cover points")):
        cell = row[1]
        values = {name: re.findall(r"\d+", listed)
                  for name, listed in re.findall(r"<(\w+)> one of ([\d, and]+\d)", cell)}
        for name, low, high in re.findall(r"<(\w+)> from (\d+) to (\d+)", cell):
            values[name] = [str(v) for v in range(int(low), int(high) + 1)]

        # a range such as ``burst.lines1`` to ``burst.lines5``, then single names and templates
        for m in re.finditer(r"``([\w.]*?)(\d+)`` to ``\1(\d+)``", cell):
            points += [f"{m[1]}{v}" for v in range(int(m[2]), int(m[3]) + 1)]
        cell = re.sub(r"``([\w.]*?)(\d+)`` to ``\1(\d+)``", "", cell)
        for name in re.findall(r"``([^`]+)``", cell):
            if name == "command.<opcode>.<status>":
                points += commands
                continue
            expanded = [name]
            for field in re.findall(r"<(\w+)>", name):
                if field not in values:
                    errors.append(f"cover point {name}: no values given for <{field}>")
                expanded = [p.replace(f"<{field}>", v) for p in expanded
                            for v in values.get(field, [])]
            points += expanded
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
                errors.append(f"{key}: cannot parse cover line: {line}")
                continue
            counts[m[1]] = counts.get(m[1], 0) + int(m[2])
    points = plan_points()
    missed = [p for p in points if not counts.get(p)]
    report.append("")
    report.append(f"{'cover point':36} {'count':>10}")
    for point in points:
        report.append(f"{point:36} {counts.get(point, 0):10}  "
                      f"{'hit' if counts.get(point) else 'MISSED'}")
    report.append(f"cover points: {len(points) - len(missed)} of {len(points)} hit")
    errors.extend(f"cover point {point} missed" for point in missed)


def main():
    parser = argparse.ArgumentParser(description="code coverage and cover points of make test")
    parser.add_argument("test_dir", type=Path, help="folder of make test, run with coverage")
    parser.add_argument("merged", type=Path, help="coverage file merged by verilator_coverage")
    parser.add_argument("report", type=Path, help="report file to write")
    args = parser.parse_args()
    keys = counted_keys(args.test_dir)
    report = []
    if args.merged.exists():
        code_table(args.merged, report)
    else:
        errors.append(f"{args.merged} is missing")
    cover_table(args.test_dir, keys, report)
    args.report.write_text("\n".join(report) + "\n")
    print("\n".join(report))
    for message in errors:
        print(f"coverage: {message}")
    print(f"coverage: FAIL, {len(errors)} problems" if errors else "coverage: PASS")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
