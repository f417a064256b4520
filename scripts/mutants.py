#!/usr/bin/env python3
"""Deliberate test bugs: draw RTL lines once, then run each fault on a copy.

draw   picks lines with shuf across the units listed in dv/mutants/units.txt,
       so that half of the table is in control logic, applies an operator of a
       fixed list that fits each line, and appends the rows to
       dv/mutants/mutants.tsv. Rows already in the table are kept.
run    first runs every named test on the unmodified RTL, which must pass and
       gives the test's length in simulated time. Then, for each row of a unit
       that has joined CI, it copies the RTL, applies the fault to the copy,
       reads the copy with synthesis's reader as make elab does, and runs the
       row's test with a cycle watchdog at one and a half times the clean
       length. A failing test, or the watchdog, kills the row. A row that does not build, or
       whose line is gone, leaves the count and is reported so. A wall-clock
       time-out of a row or proof is no kill and fails the run. Rows in dv/mutants/equivalent.txt run their proof
       from dv/mutants/proofs/ instead of a test.
"""

import argparse
import concurrent.futures
import os
import random
import re
import shlex
import shutil
import subprocess
import sys
import tempfile
import time

import run_tests
import slots

TABLE = "dv/mutants/mutants.tsv"
UNITS = "dv/mutants/units.txt"
WAIVED = "dv/mutants/waived.txt"
OPEN = "dv/mutants/open.txt"
PROVED = "dv/mutants/equivalent.txt"
PROOF_DIR = "dv/mutants/proofs"
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]
# limits count from the moment a job holds its slot, so they are wall time of
# a job that has a core to itself, with a wide margin for a slower machine.
# The target has no limit of its own, because beside other targets it may
# wait long for its slots.
ROW_LIMIT_S = 600
PROOF_LIMIT_S = 900
WATCHDOG_MARGIN = 1000
ELAB_SIZE = {"MOD_PORTS": 2, "CENTERS": 2, "MODULES": 2, "CLASSES": 2}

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
    with tempfile.NamedTemporaryFile(prefix="flo-mutant-seed-") as source:
        source.write(random.Random(seed).randbytes(1 << 16))
        source.flush()
        proc = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source.name}"],
            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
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
    # keep half of the whole table in control logic
    have = sum(1 for r in rows if r["kind"] == "control")
    half = min(args.count, max(0, (len(rows) + args.count) // 2 - have))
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
    os.symlink(os.path.abspath("dv"), os.path.join(folder, "dv"))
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


def elaborates(folder):
    words = shlex.split(os.environ["FLO_ELAB"])
    words += [os.environ["FLO_ELAB_PARAM"] + f"{key}={value}" for key, value in ELAB_SIZE.items()]
    with slots.held(), open(os.path.join(folder, "elab.log"), "w") as out:
        proc = subprocess.run(words, cwd=folder, stdout=out, stderr=subprocess.STDOUT)
    return proc.returncode == 0


def simulate(test, folder, limit, seconds):
    """Run one test in folder; return (passed, end time, watchdog fired)."""
    words = run_tests.command(test, folder)
    status = os.path.join(folder, "status.txt")
    words += shlex.split(os.environ["FLO_SIM_STATUS"]) + ["status.txt"]
    if limit:
        words += [os.environ["FLO_SIM_LIMIT"], str(limit)]
    log = os.path.join(folder, "sim.log")
    if os.path.exists(status):
        os.remove(status)
    with open(log, "w") as out:
        proc = subprocess.run(words, cwd=folder, stdout=out, stderr=subprocess.STDOUT,
                              timeout=seconds)
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = proc.returncode == 0 and run_tests.passed_in(text, test["name"], test["top"])
    end, fired = None, False
    if os.path.exists(status):
        with open(status) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 2 and words[1].isdigit():
                    if words[0] == os.environ["FLO_SIM_END"]:
                        end = int(words[1])
                    elif limit and int(words[1]) >= limit:
                        fired = True
    return passed, end, fired


def clean_run(test, build):
    folder = os.path.join(build, "clean", test["name"])
    os.makedirs(folder, exist_ok=True)
    for name in ("rtl", "dv"):
        if not os.path.exists(os.path.join(folder, name)):
            os.symlink(os.path.abspath(name), os.path.join(folder, name))
    try:
        with slots.held():
            passed, end, _ = simulate(test, folder, None, ROW_LIMIT_S)
    except subprocess.TimeoutExpired:
        return test["name"], None, "wall-clock limit reached"
    if not passed:
        return test["name"], None, f"fails on the unmodified RTL ({folder}/sim.log)"
    if end is None:
        return test["name"], None, "the simulator gave no end time"
    return test["name"], end, None


def run_row(row, build, tests, ends):
    folder, problem = build_copy(row, build)
    if problem:
        return row, "gone", problem
    if not elaborates(folder):
        return row, "gone", "does not build (synthesis reader, see elab.log)"
    test = tests.get(row["test"])
    if test is None:
        return row, "FAIL", "test not in any list"
    # cycle watchdog: one and a half times the simulated time of the clean run
    limit = ends[row["test"]] * 3 // 2 + WATCHDOG_MARGIN
    with slots.held():
        try:
            passed, _, fired = simulate(test, folder, limit, ROW_LIMIT_S)
        except subprocess.TimeoutExpired:
            return row, "FAIL", "wall-clock time-out, not a kill"
    if fired:
        return row, "killed", f"killed by the cycle watchdog at {limit}"
    return row, ("survived" if passed else "killed"), "survived" if passed else "killed"


def read_proofs():
    proofs = {}
    for key, reason in read_notes(PROVED).items():
        matches = [os.path.join(PROOF_DIR, f"{key}.{ext}") for ext in ("eqy", "sby")]
        proofs[key] = next((path for path in matches if os.path.exists(path)), None)
    return proofs


def prove(row, build, proof):
    folder, problem = build_copy(row, build)
    if problem:
        return row, "gone", problem
    if proof is None:
        return row, "FAIL", "listed as equivalent, but its proof file is missing"
    work = os.path.join(folder, "proof")
    gold = os.path.join(work, "gold")
    os.makedirs(work)
    shutil.copytree("rtl", os.path.join(gold, "rtl"))
    with open(proof) as handle:
        text = handle.read()

    # a mask line hides an output while its valid bit is low, in both designs alike
    for line in text.split("\n"):
        if not line.startswith("# mask\t"):
            continue
        _, path, old, new = line.split("\t")
        for root in (gold, folder):
            if not replace_line(os.path.join(root, path), old, new):
                return row, "FAIL", f"mask line not found in {path}: {old}"
    text = text.replace("@GOLD@", os.path.abspath(gold)).replace("@GATE@", os.path.abspath(folder))
    name = os.path.basename(proof)
    with open(os.path.join(work, name), "w") as handle:
        handle.write(text)
    tool = "eqy" if name.endswith(".eqy") else "sby"
    with slots.held():
        try:
            with open(os.path.join(work, "proof.log"), "w") as out:
                proc = subprocess.run([tool, "-f", name], cwd=work, stdout=out,
                                      stderr=subprocess.STDOUT, timeout=PROOF_LIMIT_S)
        except subprocess.TimeoutExpired:
            return row, "FAIL", f"{tool} proof cut by the wall-clock limit, undecided"
    with open(os.path.join(work, "proof.log"), errors="replace") as handle:
        log = handle.read()
    done = "Successfully proved designs equivalent" if tool == "eqy" else "DONE (PASS, rc=0)"
    if proc.returncode == 0 and done in log:
        return row, "equivalent", f"proved equivalent by {tool} ({proof})"
    return row, "FAIL", f"{tool} proof did not pass ({work}/proof.log)"


def replace_line(path, old, new):
    with open(path) as handle:
        lines = handle.read().split("\n")
    places = [i for i, text in enumerate(lines) if text.strip() == old]
    if len(places) != 1:
        return False
    indent = lines[places[0]][: len(lines[places[0]]) - len(lines[places[0]].lstrip())]
    lines[places[0]] = indent + new
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def read_notes(path):
    notes = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    key, _, text = line.strip().partition(" ")
                    notes[key] = text
    return notes


def run(args):
    start = time.time()
    units = read_units()
    rows = [r for r in read_rows() if units.get(r["unit"], {}).get("joined")]
    if args.only:
        rows = [r for r in rows if r["id"] in args.only.split(",")]
    if not rows:
        sys.exit("no mutant rows for units that have joined")
    for key in ("FLO_SIM", "FLO_SIM_STATUS", "FLO_SIM_LIMIT", "FLO_SIM_END", "FLO_ELAB", "FLO_ELAB_PARAM"):
        if key not in os.environ:
            sys.exit(f"{key} is not set; run through make")
    tests = {}
    # a unit test wins over a top-level test of the same name
    for path in ("dv/tests/tests.txt", "dv/unit/tests.txt"):
        for group in ("ci", "mutant"):
            for test in run_tests.parse_list(path, group):
                tests[test["name"]] = test
    waived = read_notes(WAIVED)
    still_open = read_notes(OPEN)
    proved = read_proofs()
    os.makedirs(args.build, exist_ok=True)

    # clean runs give each test's length for the watchdog
    ends, bad = {}, 0
    needed = sorted({r["test"] for r in rows if r["test"] in tests and r["id"] not in proved})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, end, problem in pool.map(lambda t: clean_run(tests[t], args.build), needed):
            if problem:
                print(f"FAIL clean run of {name}: {problem}", flush=True)
                bad += 1
            else:
                ends[name] = end
    # the unmodified RTL must pass the reader, or no copy can be judged by it
    baseline = os.path.join(args.build, "clean")
    os.makedirs(baseline, exist_ok=True)
    if not os.path.exists(os.path.join(baseline, "rtl")):
        os.symlink(os.path.abspath("rtl"), os.path.join(baseline, "rtl"))
    if not elaborates(baseline):
        print(f"FAIL the unmodified RTL does not pass synthesis's reader ({baseline}/elab.log)")
        bad += 1
    if bad:
        print(f"{bad} checks of the unmodified RTL failed")
        sys.exit(1)

    def one(row):
        began = time.time()
        if row["id"] in proved:
            result = prove(row, args.build, proved[row["id"]])
        else:
            result = run_row(row, args.build, tests, ends)
        return result + (time.time() - began,)

    counts = {}
    kinds = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # proofs take longest, so they start first
        order = sorted(rows, key=lambda r: r["id"] not in proved)
        futures = [pool.submit(one, row) for row in order]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, text, seconds = future.result()
            if verdict == "survived" and row["id"] in waived:
                status, text = "pass", f"survived, waived: {waived[row['id']]}"
            elif verdict == "survived" and row["id"] in still_open:
                status, text = "open", f"survived, listed as open: {still_open[row['id']]}"
            elif verdict in ("killed", "equivalent"):
                status = "pass"
            elif verdict == "gone":
                status = "gone"
            else:
                status = "FAIL"
            counts[status] = counts.get(status, 0) + 1
            if status != "gone":
                kinds[row["kind"]] = kinds.get(row["kind"], 0) + 1
            print(f"{status:4} {row['id']} {row['kind']:7} {row['file']}:{row['line']} "
                  f"{row['operator']} [{row['test']}]: {text} ({seconds:.0f} s)", flush=True)

    counted = sum(v for k, v in counts.items() if k != "gone")
    print(f"{counted} rows, {kinds.get('control', 0)} in control logic and {kinds.get('data', 0)} in data")
    if counts.get("gone"):
        print(f"{counts['gone']} rows do not build or lost their line, so they leave the count")
    if counts.get("open"):
        print(f"{counts['open']} rows survive and are listed as open")
    print(f"{counts.get('pass', 0)} passed, {counts.get('FAIL', 0)} failed "
          f"({time.time() - start:.0f} s)")
    sys.exit(1 if counts.get("FAIL") else 0)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="action", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=2026)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", required=True)
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--only", help="comma-separated row ids")
    args = parser.parse_args()
    draw(args) if args.action == "draw" else run(args)


if __name__ == "__main__":
    main()
