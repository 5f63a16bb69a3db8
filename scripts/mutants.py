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
ENABLED = CASES / "mutants_enabled.txt"
WAIVED = CASES / "mutants_waived.txt"
RUNNER = ROOT / "scripts/run_tests.sh"

COUNT = 30
SEED = "clm-mutants-1"
MAX_WAIVED = 2
RAM_MODELS = {"clm_ram_1p", "clm_ram_1r1w"}
# testbenches that take longest to build start first
SLOW = {"clm_host_port": 3, "clm_mem_port": 2, "clm_mgmt": 2, "clm_port_arb": 1}
COLUMNS = ["id", "file", "line", "unit", "test", "class", "operator", "old", "new"]
HEADER = (
    "# Deliberate test bugs. Each row plants one fault in a copy of the RTL tree under build/,\n"
    "# never in rtl/, and names the test that must catch it. Rows are drawn by make mutants-draw\n"
    "# and leave only when the row does not build or its line is gone.\n"
)

DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|integer|genvar|localparam|parameter|"
    r"typedef|import|module|endmodule|function|endfunction|task|endtask|package|endpackage|"
    r"struct|enum|\w+_t\b|\)|\}|#\()"
)
CHECKING = re.compile(
    r"\b(assert|assume|cover|property|sequence|disable|\$error|\$fatal|\$display)\b|\|->|\|=>|##"
)
STRUCTURE = re.compile(r"^\s*for\s*\(|\b\w*rst_n\b")
INSTANCE = re.compile(r"^\s*(clm_\w+)\s*(#|\w+\s*\()")
DECISION = re.compile(
    r"\bif\s*\(|==|!=|&&|\|\||(?<![<>=!])<(?![<=])|(?<![-=<>])>(?![>=])|>=|"
    r"^\s*[\w']+(\s*,\s*[\w']+)*\s*:(?!:)"
)
CONTROL_NAME = re.compile(
    r"^\s*(assign\s+)?\w*(valid|ready|state|count|cnt|ptr|full|empty|busy|last|gnt|grant|req|"
    r"stop|done|pend|credit|sel|hit|match|first|en)\w*(_r|_nxt)?\b"
)


def find_close(text, start):
    """Index of the bracket that closes the one at start."""
    depth = 0
    for i in range(start, len(text)):
        if text[i] in "([{":
            depth += 1
        elif text[i] in ")]}":
            depth -= 1
            if depth == 0:
                return i
    return -1


def sub_first(pattern, repl):
    def op(code):
        new = re.sub(pattern, repl, code, count=1)
        return new if new != code else None

    return op


def plus_one(code):
    for m in re.finditer(r"\b(\d+)'([dh])([0-9a-fA-F_]+)\b", code):
        width, base, digits = int(m.group(1)), m.group(2), m.group(3).replace("_", "")
        value = int(digits, 10 if base == "d" else 16) + 1
        if value < 2**width:
            text = f"{width}'{base}{value if base == 'd' else format(value, 'x')}"
            return code[: m.start()] + text + code[m.end() :]
    for m in re.finditer(r"([+-]\s*)(\d+)\b(?!')", code):
        if not re.match(r"\s*(:|\)')", code[m.end() :]):
            return code[: m.start(2)] + str(int(m.group(2)) + 1) + code[m.end(2) :]
    return None


def invert_if(code):
    m = re.search(r"\bif\s*\(", code)
    if not m:
        return None
    close = find_close(code, m.end() - 1)
    if close < 0:
        return None
    return code[: m.end()] + "!(" + code[m.end() : close] + "))" + code[close + 1 :]


def swap_mux(code):
    q = code.find("?")
    if q < 0 or code.count("?") != 1:
        return None
    start = max(code.rfind("=", 0, q), code.rfind("(", 0, q)) + 1
    depth = 0
    colon = end = -1
    for i in range(q + 1, len(code)):
        c = code[i]
        if c in "([{":
            depth += 1
        elif c in ")]}":
            if depth == 0:
                end = i
                break
            depth -= 1
        elif c == ":" and depth == 0 and colon < 0:
            colon = i
        elif c in ";," and depth == 0:
            end = i
            break
    if start <= 0 or colon < 0 or end < 0:
        return None
    first, second = code[q + 1 : colon].strip(), code[colon + 1 : end].strip()
    return f"{code[:q + 1]} {second} : {first}{code[end:]}"


# fixed operator list; a drawn line gets one of those that apply, picked by the seeded generator
OPERATORS = [
    ("eq_to_ne", sub_first(r"(?<![=!<>])==(?!=)", "!=")),
    ("ne_to_eq", sub_first(r"!=(?!=)", "==")),
    ("and_to_or", sub_first(r"&&", "||")),
    ("or_to_and", sub_first(r"\|\|", "&&")),
    ("lt_to_le", sub_first(r"(?<![<])<(?![<=])", "<=")),
    ("gt_to_ge", sub_first(r"(?<![-=>])>(?![>=])", ">=")),
    ("ge_to_gt", sub_first(r"(?<![>])>=", ">")),
    ("add_to_sub", sub_first(r"(?<= )\+(?= )", "-")),
    ("sub_to_add", sub_first(r"(?<= )-(?= )", "+")),
    ("and_to_or_bits", sub_first(r"(?<= )&(?= )", "|")),
    ("or_to_and_bits", sub_first(r"(?<= )\|(?= )", "&")),
    ("xor_to_or", sub_first(r"(?<= )\^(?= )", "|")),
    ("const_plus_one", plus_one),
    ("invert_if", invert_if),
    ("swap_mux", swap_mux),
    ("flip_bit", lambda c: sub_first(r"1'b0", "1'b1")(c) or sub_first(r"1'b1", "1'b0")(c)),
]


def split_comment(text):
    i = text.find("//")
    return (text, "") if i < 0 else (text[:i], text[i:])


def rtl_files():
    """Module files of rtl/, without packages and RAM models."""
    files = []
    for path in sorted((ROOT / "rtl").glob("clm_*.sv")):
        if path.stem not in RAM_MODELS and not re.search(r"^\s*package\b", path.read_text(), re.M):
            files.append(path)
    return files


def unit_map():
    """Unit of each module: the block under clm_pmc that holds it, or common if several do."""
    parents = {}
    for path in rtl_files():
        for line in path.read_text().splitlines():
            m = INSTANCE.match(line)
            if m:
                parents.setdefault(m.group(1), set()).add(path.stem)

    def unit(module, seen=()):
        above = parents.get(module, set()) - set(seen)
        if not above or "clm_pmc" in above:
            return module.removeprefix("clm_")
        units = {unit(p, seen + (module,)) for p in above}
        return units.pop() if len(units) == 1 else "common"

    return {path.stem: unit(path.stem) for path in rtl_files()}


def candidates():
    """Every line a listed operator can change, with its class."""
    found = []
    for path in rtl_files():
        checking = 0
        for number, text in enumerate(path.read_text().splitlines(), 1):
            stripped = text.strip()
            opens = stripped.startswith("`if")
            if stripped.startswith("`ifndef SYNTHESIS") or (checking and opens):
                checking += 1
                continue
            if checking:
                checking -= stripped.startswith("`endif")
                continue
            code, _ = split_comment(text)
            if "\t" in text or not code.strip() or code.strip().startswith("`"):
                continue
            if DECLARATION.match(code) or CHECKING.search(code) or STRUCTURE.search(code):
                continue
            ops = [name for name, op in OPERATORS if op(code)]
            if not ops:
                continue
            control = bool(DECISION.search(code) or CONTROL_NAME.match(code) or "1'b" in code)
            found.append((path.relative_to(ROOT).as_posix(), number, stripped, ops, control))
    return found


def random_source(path, seed):
    """A fixed byte stream for shuf, so the draw repeats exactly."""
    with open(path, "wb") as out:
        for counter in range(1 << 15):
            out.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())


def shuf(items, count, source):
    if not items or count <= 0:
        return []
    text = "".join(f"{i}\n" for i in range(len(items)))
    picked = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input=text, capture_output=True, text=True, check=True,
    ).stdout.split()
    return [items[int(i)] for i in picked]


def read_table(path):
    rows = []
    if not path.exists():
        return rows
    lines = [l for l in path.read_text().splitlines() if l and not l.startswith("#")]
    if lines and lines[0].split("\t") == COLUMNS:
        lines = lines[1:]
    for line in lines:
        fields = line.split("\t")
        if len(fields) != len(COLUMNS) or not fields[2].isdigit():
            sys.exit(f"mutants: cannot parse table row: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def unit_test_key(names):
    """First unit list row whose testbench is named after the module or its unit."""
    listing = CASES / "unit_tests.txt"
    rows = [l.split() for l in listing.read_text().splitlines()] if listing.exists() else []
    for name in names:
        for fields in rows:
            if len(fields) > 1 and fields[0] == name:
                return f"unit:{name}:{fields[1]}"
    return "-"


def draw(args):
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    table = ROOT / args.table
    rows = read_table(table)
    if rows and not args.add:
        sys.exit(f"mutants: {args.table} holds {len(rows)} rows; "
                 "a later draw only adds rows (make mutants-draw ADD=N)")
    count = args.add or COUNT
    taken = {(r["file"], int(r["line"])) for r in rows}
    pool = [c for c in candidates() if (c[0], c[1]) not in taken]
    control = [c for c in pool if c[4]]
    other = [c for c in pool if not c[4]]
    source = out / "random_source"
    random_source(source, f"{SEED}:{len(rows)}")
    half = count // 2
    picked = shuf(control, half, source)
    picked += shuf(other, count - len(picked), source)
    if len(picked) < count:
        rest = [c for c in control if c not in picked]
        picked += shuf(rest, count - len(picked), source)
    print(f"mutants: {len(control)} control and {len(other)} other candidates, drew {len(picked)}")
    if len(picked) < count:
        print(f"mutants: only {len(picked)} lines could be drawn, {count} asked")
    units = unit_map()
    pick_op = random.Random(f"{SEED}:{len(rows)}")
    next_id = max([int(r["id"][1:]) for r in rows], default=0) + 1
    new_rows = []
    for file, number, old, ops, is_control in picked:
        name = pick_op.choice(ops)
        code, comment = split_comment(old)
        new = (dict(OPERATORS)[name](code).rstrip() + (" " + comment if comment else "")).strip()
        module = Path(file).stem
        unit = units[module]
        new_rows.append({
            "id": f"m{next_id:02d}",
            "file": file,
            "line": str(number),
            "unit": unit,
            "test": unit_test_key([module, "clm_" + unit]),
            "class": "control" if is_control else "data",
            "operator": name,
            "old": old,
            "new": new,
        })
        next_id += 1
    write = not table.exists() or table.stat().st_size == 0
    with open(table, "a") as f:
        if write:
            f.write(HEADER + "\t".join(COLUMNS) + "\n")
        for r in new_rows:
            f.write("\t".join(r[c] for c in COLUMNS) + "\n")
    untested = sum(r["test"] == "-" for r in new_rows)
    print(f"mutants: wrote {len(new_rows)} rows to {args.table}")
    if untested:
        print(f"mutants: {untested} rows name no test; fill the test column before committing")


def read_list(path, min_fields):
    entries = []
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.lstrip().startswith("#"):
                fields = line.split(None, min_fields - 1)
                if len(fields) < min_fields:
                    sys.exit(f"mutants: cannot parse {path.name} line: {line}")
                entries.append(fields)
    return entries


def run_test(tree, out, key):
    """Status of one list row run on tree: PASS, FAIL, TIMEOUT, BUILD-*, MISSING."""
    if out.exists():
        shutil.rmtree(out)
    out.mkdir(parents=True)
    with open(out / "runner.log", "w") as log:
        command = ["bash", str(RUNNER), "-C", str(tree), "-o", str(out), "-j", "1", key]
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
    status = "NO-RESULT"
    results = out / "results.tsv"
    if results.exists():
        for line in results.read_text().splitlines():
            fields = line.split("\t")
            if fields[0] == key:
                status = fields[6]
    # keep the logs, drop the simulator builds
    for part in ("unit", "top"):
        shutil.rmtree(out / part, ignore_errors=True)
    return status


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for part in ("rtl", "dv"):
        shutil.copytree(ROOT / part, dest / part)


def plant(row, tree):
    """Apply the row to the copy under tree; False when its line is gone."""
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # edits above the line move it; a line found once elsewhere in the file is the same line
        found = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(found) != 1:
            return False
        number = found[0]
    text = lines[number - 1]
    indent = text[: len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def prove_row(row, out, proof):
    """Run the equivalence proof of a waived row: proved, not-proved or line-gone."""
    work = out / row["id"] / "eqy"
    if work.exists():
        shutil.rmtree(work)
    tree = work / "tree"
    tree.mkdir(parents=True)
    for part in ("rtl", "formal"):
        shutil.copytree(ROOT / part, tree / part)
    shutil.copytree(ROOT / "rtl", tree / "mutant/rtl")
    if not plant(row, tree / "mutant"):
        return "line-gone"
    with open(work / "eqy.log", "w") as log:
        command = ["eqy", "-f", "-j", "2", "-d", str(work / "proof"), str(proof.relative_to(ROOT))]
        done = subprocess.run(command, cwd=tree, stdout=log, stderr=subprocess.STDOUT)
    text = (work / "eqy.log").read_text(errors="replace")
    shutil.rmtree(tree)
    proved = done.returncode == 0 and "Successfully proved designs equivalent" in text
    return "proved" if proved else "not-proved"


def run_row(row, out):
    work = out / row["id"]
    tree = work / "tree"
    copy_tree(tree)
    if not plant(row, tree):
        return "line-gone"
    status = run_test(tree, work / "test", row["test"])
    shutil.rmtree(tree)
    return {"PASS": "survived", "FAIL": "killed", "TIMEOUT": "timeout"}.get(
        status, "did-not-build" if status.startswith("BUILD") else status.lower())


def run(args):
    out = Path(args.out).resolve()
    table = ROOT / args.table
    if not table.exists():
        sys.exit(f"mutants: {args.table} is missing; draw it with make mutants-draw")
    rows = read_table(table)
    enabled = {e[0] for e in read_list(ENABLED, 1)}
    waived = {e[0]: e[1] for e in read_list(WAIVED, 2)}
    failed = False
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} waivers listed, at most {MAX_WAIVED} allowed")
        failed = True
    active = [r for r in rows if r["unit"] in enabled]
    units = " ".join(sorted(enabled)) or "none"
    print(f"mutants: {len(active)} of {len(rows)} rows enabled (units: {units})")
    if not active:
        print("mutants: no enabled unit, nothing run")
        return 0

    # the named tests must pass on the unchanged tree, or a failure says nothing about the mutant;
    # the unchanged runs share the pool with the rows, the slowest testbenches first
    keys = sorted({r["test"] for r in active if r["test"] != "-"})
    todo = sorted((r for r in active if r["test"] != "-"),
                  key=lambda r: (-SLOW.get(r["test"].split(":")[1], 0), r["id"]))
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        baseline = {k: pool.submit(run_test, ROOT, out / "baseline" / k.replace(":", "_"), k)
                    for k in keys}
        rows = {r["id"]: pool.submit(run_row, r, out) for r in todo}
        # a waiver that names a proof holds only while the proof passes; the proofs take most of
        # an hour, so they run only when asked
        proofs = {}
        for r in active:
            found = sorted((ROOT / "formal/eqy").glob(f"{r['id']}_*.eqy"))
            if args.prove and r["id"] in waived and found:
                proofs[r["id"]] = pool.submit(prove_row, r, out, found[0])
        baseline = {k: f.result() for k, f in baseline.items()}
        done = {i: f.result() for i, f in rows.items()}
        proved = {i: f.result() for i, f in proofs.items()}
    results = {}
    for r in active:
        if r["test"] == "-":
            results[r["id"]] = "no-test"
        elif baseline[r["test"]] != "PASS":
            results[r["id"]] = "baseline-" + baseline[r["test"]].lower()
        else:
            results[r["id"]] = done[r["id"]]

    counts = {}
    print(f"\n{'id':5} {'unit':14} {'line':30} {'operator':15} {'test':28} result")
    for r in active:
        status = results[r["id"]]
        counts[status] = counts.get(status, 0) + 1
        note = ""
        if status == "survived" and proved.get(r["id"], "proved") != "proved":
            note = f"waiver's equivalence proof: {proved[r['id']]}, log under {out}"
            failed = True
        elif status == "survived" and r["id"] in waived:
            proof = " (eqy proof passes)" if r["id"] in proved else ""
            if args.prove and r["id"] not in proved:
                proof = " (no eqy proof)"
            note = f"waived{proof}: {waived[r['id']]}"
        elif status != "killed":
            failed = True
        elif r["id"] in waived:
            note = "waiver no longer needed"
        if status in ("line-gone", "did-not-build"):
            note = "remove this row from the table"
        elif status.endswith("no-result"):
            note = f"runner log under {out}"
        where = f"{r['file'].removeprefix('rtl/')}:{r['line']}"
        print(f"{r['id']:5} {r['unit']:14} {where:30} {r['operator']:15} {r['test']:28} "
              f"{status} {note}")
    print("\nmutants: " + ", ".join(f"{n} {s}" for s, n in sorted(counts.items())))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description="draw or run the mutants of the mutant table")
    parser.add_argument("mode", choices=["draw", "run"])
    parser.add_argument("--out", default="build/mutants", help="work folder")
    parser.add_argument("--table", default=str(TABLE.relative_to(ROOT)), help="mutant table")
    parser.add_argument("--add", type=int, default=0, help="rows to add to an existing table")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--prove", action="store_true", help="run the eqy proofs of waived rows")
    args = parser.parse_args()
    if args.mode == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
