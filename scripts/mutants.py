#!/usr/bin/env python3
import argparse
import concurrent.futures
import hashlib
import random
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
CASES = ROOT / "dv/tests/cases"
TABLE = CASES / "mutants.tsv"
RUNNER = ROOT / "scripts/run_tests.sh"
COLUMNS = ["id", "file", "line", "unit", "test", "class", "operator", "old", "new"]
HEADER = (
    "# Deliberate test bugs. Each row plants one fault in a copy of the RTL tree under build/,\n"
    "# never in rtl/, and names the test that must catch it. Rows are drawn by make mutants-draw\n"
    "# and leave only when the row does not build or its line is gone.\n"
)
COUNT = 30
SEED = "clm-mutants-1"
MAX_WAIVED = 2
RAM_MODELS = {"clm_ram_1p", "clm_ram_1r1w"}

# testbenches that take longest to build start first
SLOW = {"clm_host_port": 3, "clm_mem_port": 2, "clm_mgmt": 2, "clm_port_arb": 1}

# lines never drawn, and lines drawn as control
SKIPPED = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|integer|genvar|localparam|parameter|"
    r"typedef|import|module|endmodule|function|endfunction|task|endtask|package|endpackage|"
    r"struct|enum|\w+_t\b|\)|\}|#\()"
    r"|\b(assert|assume|cover|property|sequence|disable|\$error|\$fatal|\$display)\b|\|->|\|=>|##"
    r"|^\s*for\s*\(|\b\w*rst_n\b"
)
CONTROL = re.compile(
    r"\bif\s*\(|==|!=|&&|\|\||(?<![<>=!])<(?![<=])|(?<![-=<>])>(?![>=])|>=|"
    r"^\s*[\w']+(\s*,\s*[\w']+)*\s*:(?!:)|1'b|"
    r"^\s*(assign\s+)?\w*(valid|ready|state|count|cnt|ptr|full|empty|busy|last|gnt|grant|req|"
    r"stop|done|pend|credit|sel|hit|match|first|en)\w*(_r|_nxt)?\b"
)
INSTANCE = re.compile(r"^\s*(clm_\w+)\s*(#|\w+\s*\()")


def sub_first(pattern, repl):
    def op(code):
        new = re.sub(pattern, repl, code, count=1)
        return new if new != code else None
    return op


def plus_one(code):
    for m in re.finditer(r"\b(\d+)'([dh])([0-9a-fA-F_]+)\b", code):
        width, base = int(m[1]), m[2]
        value = int(m[3].replace("_", ""), 10 if base == "d" else 16) + 1
        if value < 2**width:
            text = f"{width}'{base}{value if base == 'd' else format(value, 'x')}"
            return code[:m.start()] + text + code[m.end():]
    for m in re.finditer(r"([+-]\s*)(\d+)\b(?!')", code):
        if not re.match(r"\s*(:|\)')", code[m.end():]):
            return code[:m.start(2)] + str(int(m[2]) + 1) + code[m.end(2):]
    return None


def bracket_end(code, start, stops=""):
    depth = 0
    for i in range(start, len(code)):
        if code[i] in "([{":
            depth += 1
        elif code[i] in ")]}":
            if depth == 0:
                return i
            depth -= 1
        elif code[i] in stops and depth == 0:
            return i
    return -1


def invert_if(code):
    m = re.search(r"\bif\s*\(", code)
    close = bracket_end(code, m.end()) if m else -1
    if close < 0:
        return None
    return code[:m.end()] + "!(" + code[m.end():close] + "))" + code[close + 1:]


def swap_mux(code):
    q = code.find("?")
    if q < 0 or code.count("?") != 1:
        return None
    start = max(code.rfind("=", 0, q), code.rfind("(", 0, q)) + 1
    colon = bracket_end(code, q + 1, ":;,")
    end = bracket_end(code, colon + 1, ";,") if colon >= 0 and code[colon] == ":" else -1
    if start <= 0 or end < 0:
        return None
    first, second = code[q + 1:colon].strip(), code[colon + 1:end].strip()
    return f"{code[:q + 1]} {second} : {first}{code[end:]}"


# a drawn line gets one of the operators that change it, picked by the seeded generator
OPERATORS = {
    "eq_to_ne": sub_first(r"(?<![=!<>])==(?!=)", "!="),
    "ne_to_eq": sub_first(r"!=(?!=)", "=="),
    "and_to_or": sub_first(r"&&", "||"),
    "or_to_and": sub_first(r"\|\|", "&&"),
    "lt_to_le": sub_first(r"(?<![<])<(?![<=])", "<="),
    "gt_to_ge": sub_first(r"(?<![-=>])>(?![>=])", ">="),
    "ge_to_gt": sub_first(r"(?<![>])>=", ">"),
    "add_to_sub": sub_first(r"(?<= )\+(?= )", "-"),
    "sub_to_add": sub_first(r"(?<= )-(?= )", "+"),
    "and_to_or_bits": sub_first(r"(?<= )&(?= )", "|"),
    "or_to_and_bits": sub_first(r"(?<= )\|(?= )", "&"),
    "xor_to_or": sub_first(r"(?<= )\^(?= )", "|"),
    "const_plus_one": plus_one,
    "invert_if": invert_if,
    "swap_mux": swap_mux,
    "flip_bit": lambda c: sub_first(r"1'b0", "1'b1")(c) or sub_first(r"1'b1", "1'b0")(c),
}


def read_table(path):
    lines = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    if lines and lines[0].split("\t") == COLUMNS:
        lines = lines[1:]
    rows = []
    for line in lines:
        fields = line.split("\t")
        if len(fields) != len(COLUMNS) or not fields[2].isdigit():
            sys.exit(f"mutants: cannot parse table row: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_list(name, min_fields):
    entries = []
    for line in (CASES / name).read_text().splitlines():
        if line.strip() and not line.lstrip().startswith("#"):
            fields = line.split(None, min_fields - 1)
            if len(fields) < min_fields:
                sys.exit(f"mutants: cannot parse {name} line: {line}")
            entries.append(fields)
    return entries


def draw(args):
    rows = read_table(TABLE) if TABLE.exists() else []
    if rows and not args.add:
        sys.exit(f"mutants: {TABLE.relative_to(ROOT)} holds {len(rows)} rows; "
                 "a later draw only adds rows (make mutants-draw ADD=N)")
    count = args.add or COUNT
    taken = {(row["file"], int(row["line"])) for row in rows}

    # every line outside the checking code that an operator changes
    files = [path for path in sorted((ROOT / "rtl").glob("clm_*.sv")) if path.stem not in RAM_MODELS
             and not re.search(r"^\s*package\b", path.read_text(), re.M)]
    pool = []
    for path in files:
        checking = 0
        for number, text in enumerate(path.read_text().splitlines(), 1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS") or (checking and stripped.startswith("`if")):
                checking += 1
                continue
            if checking:
                checking -= stripped.startswith("`endif")
                continue
            code = text.split("//")[0]
            file = path.relative_to(ROOT).as_posix()
            if ("\t" in text or not code.strip() or code.strip().startswith("`")
                    or SKIPPED.search(code) or (file, number) in taken):
                continue
            ops = [name for name, op in OPERATORS.items() if op(code)]
            if ops:
                pool.append((file, number, stripped, ops, bool(CONTROL.search(code))))

    # half the draw from control lines, the rest from data lines, topped up from control
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    source = out / "random_source"
    with open(source, "wb") as stream:
        for counter in range(1 << 15):
            stream.write(hashlib.sha256(f"{SEED}:{len(rows)}:{counter}".encode()).digest())

    def shuf(items, number):
        if not items or number <= 0:
            return []
        picked = subprocess.run(["shuf", "-n", str(number), f"--random-source={source}"],
                                input="".join(f"{i}\n" for i in range(len(items))),
                                capture_output=True, text=True, check=True).stdout.split()
        return [items[int(i)] for i in picked]

    control = [c for c in pool if c[4]]
    picked = shuf(control, count // 2)
    picked += shuf([c for c in pool if not c[4]], count - len(picked))
    picked += shuf([c for c in control if c not in picked], count - len(picked))
    print(f"mutants: {len(control)} control and {len(pool) - len(control)} other candidates, "
          f"drew {len(picked)}")
    if len(picked) < count:
        print(f"mutants: only {len(picked)} lines could be drawn, {count} asked")

    # a module's unit is the block under clm_pmc that holds it, or common if several do
    parents = {}
    for path in files:
        for line in path.read_text().splitlines():
            if m := INSTANCE.match(line):
                parents.setdefault(m[1], set()).add(path.stem)

    def unit_of(module, seen=()):
        above = parents.get(module, set()) - set(seen)
        if not above or "clm_pmc" in above:
            return module.removeprefix("clm_")
        units = {unit_of(parent, seen + (module,)) for parent in above}
        return units.pop() if len(units) == 1 else "common"

    # the first unit test row named after the module or its unit
    unit_rows = [line.split() for line in (CASES / "unit_tests.txt").read_text().splitlines()]
    pick = random.Random(f"{SEED}:{len(rows)}")
    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1
    new_rows = []
    for file, number, old, ops, is_control in picked:
        name = pick.choice(ops)
        code, mark, comment = old.partition("//")
        new = OPERATORS[name](code).rstrip() + (" " + mark + comment if mark else "")
        module = Path(file).stem
        unit = unit_of(module)
        tests = [f"unit:{f[0]}:{f[1]}" for want in (module, "clm_" + unit)
                 for f in unit_rows if len(f) > 1 and f[0] == want]
        new_rows.append([f"m{next_id + len(new_rows):02d}", file, str(number), unit,
                         (tests or ["-"])[0], "control" if is_control else "data", name, old,
                         new.strip()])
    header = not TABLE.exists() or TABLE.stat().st_size == 0
    with open(TABLE, "a") as table:
        if header:
            table.write(HEADER + "\t".join(COLUMNS) + "\n")
        table.writelines("\t".join(row) + "\n" for row in new_rows)
    print(f"mutants: wrote {len(new_rows)} rows to {TABLE.relative_to(ROOT)}")
    untested = sum(row[4] == "-" for row in new_rows)
    if untested:
        print(f"mutants: {untested} rows name no test; fill the test column before committing")


# false when the row's text is not on its line
def plant(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


# lines that hold the row's text, for a row whose own line does not
def moved_to(row):
    lines = (ROOT / row["file"]).read_text().splitlines()
    return [str(i + 1) for i, text in enumerate(lines) if text.strip() == row["old"]]


def run_test(tree, out, key):
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    with open(out / "runner.log", "w") as log:
        subprocess.run(["bash", str(RUNNER), "-C", str(tree), "-o", str(out), "-j", "1", key],
                       stdout=log, stderr=subprocess.STDOUT)
    status = "NO-RESULT"
    if (out / "results.tsv").exists():
        for line in (out / "results.tsv").read_text().splitlines():
            fields = line.split("\t")
            if fields[0] == key:
                status = fields[6]

    # keep the logs, drop the simulator builds
    for part in ("unit", "top"):
        shutil.rmtree(out / part, ignore_errors=True)
    return status


def run_row(row, out):
    tree = out / row["id"] / "tree"
    shutil.rmtree(tree, ignore_errors=True)
    for part in ("rtl", "dv"):
        shutil.copytree(ROOT / part, tree / part)
    if not plant(row, tree):
        return "line-gone"
    status = run_test(tree, out / row["id"] / "test", row["test"])
    shutil.rmtree(tree)
    if status.startswith("BUILD"):
        return "did-not-build"
    return {"PASS": "survived", "FAIL": "killed", "TIMEOUT": "timeout"}.get(status, status.lower())


def run(args):
    out = Path(args.out).resolve()
    if not TABLE.exists():
        sys.exit(f"mutants: {TABLE.relative_to(ROOT)} is missing; draw it with make mutants-draw")
    rows = read_table(TABLE)
    enabled = {entry[0] for entry in read_list("mutants_enabled.txt", 1)}
    waived = {entry[0]: entry[1] for entry in read_list("mutants_waived.txt", 2)}
    failed = len(waived) > MAX_WAIVED
    if failed:
        print(f"mutants: {len(waived)} waivers listed, at most {MAX_WAIVED} allowed")
    active = [row for row in rows if row["unit"] in enabled]
    print(f"mutants: {len(active)} of {len(rows)} rows enabled "
          f"(units: {' '.join(sorted(enabled)) or 'none'})")
    if not active:
        print("mutants: no enabled unit, nothing run")
        return 0

    # a named test must pass on the unchanged tree, or its failure says nothing about the row
    tested = sorted((row for row in active if row["test"] != "-"),
                    key=lambda row: (-SLOW.get(row["test"].split(":")[1], 0), row["id"]))
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        baseline = {key: pool.submit(run_test, ROOT, out / "baseline" / key.replace(":", "_"), key)
                    for key in sorted({row["test"] for row in tested})}
        verdicts = {row["id"]: pool.submit(run_row, row, out) for row in tested}
        baseline = {key: future.result() for key, future in baseline.items()}
        verdicts = {key: future.result() for key, future in verdicts.items()}

    counts = {}
    print(f"\n{'id':5} {'unit':14} {'line':30} {'operator':15} {'test':28} result")
    for row in active:
        if row["test"] == "-":
            status = "no-test"
        elif baseline[row["test"]] != "PASS":
            status = "baseline-" + baseline[row["test"]].lower()
        else:
            status = verdicts[row["id"]]
        counts[status] = counts.get(status, 0) + 1
        note = ""
        if status == "survived" and row["id"] in waived:
            note = f"waived: {waived[row['id']]}"
        elif status != "killed":
            failed = True
        elif row["id"] in waived:
            note = "waiver no longer needed"
        moved = moved_to(row) if status == "line-gone" else []
        if moved:
            note = "text found on line " + ", ".join(moved) + ", move the row to its statement"
        elif status in ("line-gone", "did-not-build"):
            note = "remove this row from the table"
        elif status.endswith("no-result"):
            note = f"runner log under {out}"
        where = f"{row['file'].removeprefix('rtl/')}:{row['line']}"
        print(f"{row['id']:5} {row['unit']:14} {where:30} {row['operator']:15} {row['test']:28} "
              f"{status} {note}")
    print("\nmutants: " + ", ".join(f"{n} {s}" for s, n in sorted(counts.items())))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description="draw or run the deliberate test bugs")
    parser.add_argument("mode", choices=["draw", "run"])
    parser.add_argument("--out", default="build/mutants", help="work folder")
    parser.add_argument("--add", type=int, default=0, help="rows to add to a table that holds rows")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    args = parser.parse_args()
    if args.mode == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
