#!/usr/bin/env python3
"""Deliberate test bugs: draw RTL lines once, then run each fault on a copy.

draw   picks lines with shuf across the units listed in dv/mutants/units.txt,
       half of them in control logic, applies the first operator of a fixed
       list that fits each line, and appends the rows to dv/mutants/mutants.tsv.
       Rows already in the table are kept; later draws only add rows.
run    copies the RTL for each row of a unit that has joined CI, applies the
       fault to the copy, checks that the copy still builds, and runs the row's
       test. The row is killed when the test fails in the simulator, including
       by the testbench's cycle watchdog. A build error or a wall-clock
       time-out is not a kill.
"""

import argparse
import concurrent.futures
import os
import random
import re
import shutil
import subprocess
import sys

import run_tests

TABLE = "dv/mutants/mutants.tsv"
UNITS = "dv/mutants/units.txt"
WAIVED = "dv/mutants/waived.txt"
OPEN = "dv/mutants/open.txt"
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]
TIMEOUT_S = 300

# fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<=\s)<(?=\s)", "<="),
    ("gt_to_ge", r"(?<=\s)>(?=\s)", ">="),
    ("plus_to_minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus_to_plus", r"(?<=\s)-(?=\s)", "+"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?=[a-z_(])", ""),
    ("drop_invert", r"~(?=[a-z_(])", ""),
    ("bitand_to_bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor_to_bitand", r"(?<=\s)\|(?=\s)", "&"),
]

CONTROL = re.compile(r"\b(if|case)\b|==|!=|&&|\|\||<(?!=)|>(?!=)|\bstate|_vld|_valid|_ok|phase|count|credit|ptr|full|empty")
SKIP = re.compile(r"^\s*(//|module|input|output|parameter|localparam|wire|reg|integer|genvar|endmodule|end|begin|for\b|`|\)|\()")


def read_rows():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for raw in handle:
                if raw.startswith("#") or raw.startswith("id\t") or not raw.strip():
                    continue
                rows.append(dict(zip(COLUMNS, raw.rstrip("\n").split("\t"))))
    return rows


def read_units():
    units = {}
    with open(UNITS) as handle:
        for raw in handle:
            line = raw.split("#", 1)[0].strip()
            if line:
                unit, joined, test = line.split()[:3]
                units[unit] = {"joined": joined == "yes", "test": test}
    return units


def candidates(unit):
    lines = []
    folder = os.path.join("rtl", unit)
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".v"):
            continue
        path = os.path.join(folder, name)
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split("//", 1)[0]
                if not code.strip() or SKIP.match(code):
                    continue
                if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                    kind = "control" if CONTROL.search(code) else "data"
                    lines.append(f"{path}:{number}:{kind}")
    return lines


def shuf(items, count, seed):
    if not items or count <= 0:
        return []
    source = f"/tmp/flo-mutant-seed-{seed}"
    with open(source, "wb") as handle:
        handle.write(random.Random(seed).randbytes(1 << 16))
    proc = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    os.remove(source)
    return proc.stdout.split()


def apply_operator(text, seed):
    order = list(OPERATORS)
    random.Random(seed).shuffle(order)
    code, sep, comment = text.partition("//")
    for name, pattern, replacement in order:
        match = re.search(pattern, code)
        if match:
            new = code[:match.start()] + replacement + code[match.end():] + sep + comment
            return name, new
    return None, None


def draw(args):
    rows = read_rows()
    units = read_units()
    taken = {(r["file"], r["line"]) for r in rows}
    control, data = [], []
    for unit in [u for u in units if units[u]["joined"]]:
        for item in candidates(unit):
            path, number, kind = item.split(":")
            if (path, number) in taken:
                continue
            (control if kind == "control" else data).append(item)
    half = args.count // 2
    picked = shuf(control, half, args.seed) + shuf(data, args.count - half, args.seed + 1)
    next_id = max([int(r["id"][1:]) for r in rows] + [0]) + 1
    for item in picked:
        path, number, kind = item.split(":")
        with open(path) as handle:
            text = handle.read().split("\n")[int(number) - 1]
        operator, new = apply_operator(text, args.seed + next_id)
        if operator is None:
            continue
        unit = path.split("/")[1]
        rows.append({
            "id": f"M{next_id:02d}", "unit": unit, "file": path, "line": number,
            "kind": kind, "operator": operator, "old": text.strip(), "new": new.strip(),
            "test": units[unit]["test"],
        })
        next_id += 1
    write_rows(rows)
    print(f"{len(picked)} rows drawn, {len(rows)} in the table")


def write_rows(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs. Each row is applied to a copy of the RTL by\n")
        handle.write("# scripts/mutants.py, never to the product. Drawn by scripts/mutants.py draw.\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")


def build_copy(row, build):
    folder = os.path.join(build, row["id"])
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    shutil.copytree("rtl", os.path.join(folder, "rtl"))
    for name in ("dv",):
        os.symlink(os.path.abspath(name), os.path.join(folder, name))
    path = os.path.join(folder, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # edits above the line move it; take the nearest line with the same text
        places = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if not places:
            return folder, "line gone"
        index = min(places, key=lambda i: abs(i - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return folder, None


def run_row(row, build, tests):
    folder, problem = build_copy(row, build)
    if problem:
        return row, problem
    unit_list = os.path.join("rtl", row["unit"], "files.f")
    lint = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "+incdir+rtl/include",
         "-f", "rtl/common/files.f", "-f", unit_list],
        cwd=folder, capture_output=True, text=True)
    if lint.returncode != 0:
        return row, "does not build"
    test = tests.get(row["test"])
    if test is None:
        return row, "test not in any list"
    words = run_tests.command(test, folder)
    log = os.path.join(folder, "sim.log")
    try:
        with open(log, "w") as out:
            proc = subprocess.run(words, cwd=folder, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return row, "time-out, not a kill"
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = proc.returncode == 0 and run_tests.passed_in(text, test["name"], test["top"])
    return row, "survived" if passed else "killed"


def read_ids(path):
    if not os.path.exists(path):
        return set()
    with open(path) as handle:
        return {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}


def run(args):
    units = read_units()
    rows = [r for r in read_rows() if units.get(r["unit"], {}).get("joined")]
    if not rows:
        sys.exit("no mutant rows for units that have joined")
    tests = {}
    # a unit test wins over a top-level test of the same name
    for path in ("dv/tests/tests.txt", "dv/unit/tests.txt"):
        for group in ("ci", "mutant"):
            for test in run_tests.parse_list(path, group):
                tests[test["name"]] = test
    waived = read_ids(WAIVED)
    still_open = read_ids(OPEN)
    os.makedirs(args.build, exist_ok=True)
    bad, listed = 0, []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict in pool.map(lambda r: run_row(r, args.build, tests), rows):
            killed = verdict == "killed"
            if killed:
                status = "pass"
            elif row["id"] in waived:
                status, verdict = "pass", verdict + " (waived)"
            elif row["id"] in still_open:
                status, verdict = "open", verdict + " (listed as open)"
                listed.append(row["id"])
            else:
                status = "FAIL"
                bad += 1
            print(f"{status:4} {row['id']} {row['file']}:{row['line']} {row['operator']}: {verdict}", flush=True)
    if listed:
        print(f"mutants not killed and listed as open: {' '.join(listed)}")
    print(f"{len(rows) - bad - len(listed)} passed, {bad} failed")
    sys.exit(1 if bad else 0)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="action", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=2026)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", required=True)
    run_parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    draw(args) if args.action == "draw" else run(args)


if __name__ == "__main__":
    main()
