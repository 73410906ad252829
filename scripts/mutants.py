#!/usr/bin/env python3
"""Draw, apply and run one-line RTL mutants (deliberate test bugs).

  mutants.py draw UNIT COUNT TEST   append COUNT rows for rtl/UNIT, half in control logic
  mutants.py run [ID ...]            apply each row to a copy of the tree and run its test
"""
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]

# Fixed operator list, tried in this order; the first that fits the line is used.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" < ", " >= "),
    (r" > ", " <= "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL = re.compile(
    r"\b(if|case)\b|valid|ready|enable|state|count|full|empty|pointer|accept|grant|credit|kill|last")
SKIP = re.compile(r"^\s*(//|module\b|endmodule|import\b|input\b|output\b|localparam\b|parameter\b|typedef\b|`)")


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def mutate(text):
    code = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + replacement + code[match.end():] + text[len(code):]
    return None


def candidates(unit):
    tracked = subprocess.run(["git", "-C", ROOT, "ls-files", f"rtl/{unit}"],
                             capture_output=True, text=True, check=True).stdout.split()
    found = []
    for path in sorted(tracked):
        if not path.endswith(".sv") or path.endswith("_checker.sv"):
            continue
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, start=1):
                if SKIP.match(text) or mutate(text) is None:
                    continue
                found.append((path, number, text.rstrip("\n")))
    return found


def shuf(lines, count):
    if count <= 0 or not lines:
        return []
    result = subprocess.run(["shuf", "-n", str(count)], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def draw(unit, count, test):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [c for c in candidates(unit) if (c[0], str(c[1])) not in taken]
    control = [c for c in pool if CONTROL.search(c[2].split("//")[0])]
    data = [c for c in pool if not CONTROL.search(c[2].split("//")[0])]
    keys = {f"{c[0]}:{c[1]}": c for c in pool}
    wanted_control = (count + 1) // 2
    picked = shuf([f"{c[0]}:{c[1]}" for c in control], wanted_control)
    picked += shuf([f"{c[0]}:{c[1]}" for c in data], count - len(picked))
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for key in picked:
        path, number, text = keys[key]
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": path, "line": str(number),
                     "kind": "control" if CONTROL.search(text.split("//")[0]) else "data",
                     "old": text.strip(), "new": mutate(text).strip(), "test": test, "waiver": ""})
        next_id += 1
    write_table(rows)


def run(ids):
    rows = [row for row in read_table() if not ids or row["id"] in ids]
    if not rows:
        print("no mutants in the table")
        return 1
    jobs = int(os.environ.get("MUTANT_JOBS", "4"))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        verdicts = list(pool.map(run_one, rows))
    survivors = 0
    for row, (verdict, counted) in zip(rows, verdicts):
        survivors += counted
        print(f"{row['id']} {row['unit']} {row['kind']} {row['file']}:{row['line']} {verdict}")
    print(f"{len(rows) - survivors} passed, {survivors} failed")
    return 1 if survivors else 0


def run_one(row):
    copy = os.path.join(ROOT, "build", "mutants", row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in ("rtl", "dv", "Makefile", "scripts"):
        source = os.path.join(ROOT, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(copy, item))
        else:
            shutil.copy(source, copy)
    target = os.path.join(copy, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return "ERROR line gone", 1
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)
    result = subprocess.run(["make", "-C", copy, "test", f"TESTS={row['test']}", "SEEDS=1"],
                            capture_output=True, text=True)
    log = result.stdout + result.stderr
    with open(os.path.join(copy, "mutant.log"), "w") as handle:
        handle.write(log)
    if "failed (build" in log:
        return "ERROR build failed (no kill)", 1
    if "failed (timeout" in log:
        return "ERROR wall-clock time-out (no kill)", 1
    if result.returncode != 0:
        return "killed", 0
    if row["waiver"]:
        return f"survived, waived: {row['waiver']}", 0
    return "SURVIVED", 1


if __name__ == "__main__":
    if len(sys.argv) >= 5 and sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]), sys.argv[4])
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(run(sys.argv[2:]))
    else:
        print(__doc__)
        sys.exit(2)
