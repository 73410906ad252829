#!/usr/bin/env python3
"""Draw, apply and run one-line RTL mutants (deliberate test bugs).

  mutants.py draw UNIT COUNT TEST   append COUNT rows for rtl/UNIT, half in control logic
  mutants.py ids                     print the id of every row
  mutants.py run ID RESULT           apply one row to a copy of the tree, run its tests
                                     and write the verdict to RESULT
"""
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


# A row is applied at its listed line, or else at the one line of the file
# that holds its old text, so rows survive edits above them.
def find_line(lines, row):
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number - 1, None
    found = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not found:
        return None, "ERROR old text not found"
    if len(found) > 1:
        lines_text = ", ".join(str(index + 1) for index in found)
        return None, f"ERROR old text not unique (lines {lines_text})"
    return found[0], None


def copy_tree(copy):
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in ("rtl", "dv", "Makefile", "scripts"):
        source = os.path.join(ROOT, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(copy, item))
        else:
            shutil.copy2(source, copy)


def run_one(row, copy):
    copy_tree(copy)
    target = os.path.join(copy, row["file"])
    if not os.path.isfile(target):
        return "ERROR file not found", False, row["line"]
    with open(target) as handle:
        lines = handle.readlines()
    index, error = find_line(lines, row)
    if error:
        return error, False, row["line"]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)

    # The copy builds on its own, one test after another, outside the
    # caller's job server.
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    result = subprocess.run(["make", "-C", copy, "-j", "1", "test", f"TESTS={row['test']}",
                             "SEEDS=1", f"VERILATOR_JOBS={os.environ.get('VERILATOR_JOBS', '2')}"],
                            capture_output=True, text=True, env=environment)
    log = result.stdout + result.stderr
    with open(os.path.join(copy, "mutant.log"), "w") as handle:
        handle.write(log)
    line = str(index + 1)
    if "failed (build" in log:
        return "ERROR build failed (no kill)", False, line
    if "failed (timeout" in log:
        return "ERROR wall-clock time-out (no kill)", False, line
    if re.search(r"^\S+ seed \d+: failed \(", log, re.MULTILINE):
        return "killed", True, line
    if result.returncode != 0:
        return "ERROR run failed without a failing test (no kill)", False, line
    if row["waiver"]:
        return f"survived, waived: {row['waiver']}", True, line
    return "SURVIVED", False, line


def run(identifier, result_path):
    rows = [row for row in read_table() if row["id"] == identifier]
    if len(rows) != 1:
        verdict, passed, line = f"ERROR {len(rows)} rows with this id", False, "?"
        rows = [{"id": identifier, "unit": "?", "kind": "?", "file": "?"}]
    else:
        copy = os.path.join(os.path.dirname(os.path.abspath(result_path)), identifier)
        verdict, passed, line = run_one(rows[0], copy)
    row = rows[0]
    text = f"{row['id']} {row['unit']} {row['kind']} {row['file']}:{line}: {verdict}"
    with open(result_path, "w") as handle:
        handle.write(("pass " if passed else "fail ") + text + "\n")
    if not passed:
        print(text)


if __name__ == "__main__":
    if len(sys.argv) >= 5 and sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]), sys.argv[4])
    elif len(sys.argv) == 2 and sys.argv[1] == "ids":
        print("\n".join(row["id"] for row in read_table()))
    elif len(sys.argv) == 4 and sys.argv[1] == "run":
        run(sys.argv[2], sys.argv[3])
    else:
        print(__doc__)
        sys.exit(2)
