#!/usr/bin/env python3
"""Line and branch coverage of the RTL from top-level tests built in Verilator.

The runs are listed in dv/coverage/runs.txt as a test name of dv/tests/tests.txt
and the size it runs at. Each size is built once, every run writes its own
coverage file, and the merged database, less the exclusions of
dv/coverage/exclusions.txt, must reach the goal for lines and for branches.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

import run_tests
import slots

TESTS = "dv/tests/tests.txt"
FILELIST = "dv/coverage/cov.f"
TIMEOUT_S = 1200
BUILD_OPTIONS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "+incdir+rtl/include",
    "--top-module", "flo_tb", "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
]


def read_words(path):
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if line:
                yield number, line


def read_runs(path):
    tests = {}
    for _, line in read_words(TESTS):
        words = line.split()
        tests[words[0]] = words
    runs = []
    for number, line in read_words(path):
        words = line.split()
        if len(words) < 2 or words[0] not in tests:
            sys.exit(f"{path}:{number}: unknown test or missing size")
        name, size = words[0], words[1]
        sizes = re.fullmatch(r"(\d+),(\d+),(\d+),(\d+)", size)
        if not sizes:
            sys.exit(f"{path}:{number}: size must be n,m,r,c")
        row = tests[name]
        plusargs = [f"+test={name.split('.')[0]}", f"+seed={row[5]}", f"+cycles={row[6]}"]
        plusargs += [w for w in row[8:] if w.startswith("+")]
        runs.append({"name": name, "size": sizes.groups(), "plusargs": plusargs})
    return runs


def read_exclusions(path):
    """Each line: file "text" ["last text"] reason. The text names the first
    line of the excluded range and the last text, when given, its end."""
    rules = []
    for number, line in read_words(path):
        match = re.fullmatch(r'(\S+)\s+"([^"]+)"(?:\s+"([^"]+)")?\s+(\S.*)', line)
        if not match:
            sys.exit(f'{path}:{number}: expected: file "text" ["last text"] reason')
        file, first, last, _ = match.groups()
        if not os.path.exists(file):
            sys.exit(f"{path}:{number}: no file {file}")
        with open(file) as handle:
            source = handle.read().split("\n")
        lines = set()
        for index, text in enumerate(source):
            if first not in text:
                continue
            end = index
            if last:
                end = next((i for i in range(index, len(source)) if last in source[i]), None)
                if end is None:
                    sys.exit(f"{path}:{number}: end text not found in {file}")
            lines.update(range(index + 1, end + 2))
        if not lines:
            sys.exit(f"{path}:{number}: text not found in {file}")
        rules.append((file, lines))
    return rules


def build(size, folder, jobs):
    n, m, r, c = size
    words = ["verilator"] + BUILD_OPTIONS + ["-f", FILELIST] + run_tests.model_sources()
    words += [f"-GMOD_PORTS={n}", f"-GCENTERS={m}", f"-GMODULES={r}", f"-GCLASSES={c}"]
    words += ["--Mdir", os.path.join(folder, "obj"), "-o", "../sim", "-j", str(jobs)]
    log = os.path.join(folder, "build.log")
    os.makedirs(folder, exist_ok=True)
    with slots.held(jobs), open(log, "w") as out:
        code = subprocess.run(words, stdout=out, stderr=subprocess.STDOUT).returncode
    if code != 0:
        sys.exit(f"build of C({n},{m},{r}) with {c} classes failed, see {log}")


def run(test, folder):
    work = os.path.join(folder, test["name"])
    os.makedirs(work, exist_ok=True)
    data = os.path.join(work, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)
    words = [os.path.join(folder, "sim"), f"+verilator+coverage+file+{data}"] + test["plusargs"]
    with slots.held():
        return run_held(test, work, data, words)


def run_held(test, work, data, words):
    start = time.time()
    try:
        with open(os.path.join(work, "sim.log"), "w") as out:
            code = subprocess.run(words, stdout=out, stderr=subprocess.STDOUT, timeout=TIMEOUT_S).returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    with open(os.path.join(work, "sim.log"), errors="replace") as handle:
        text = handle.read()
    word = test["name"].split(".")[0]
    ok = code == 0 and re.search(rf"^PASS {re.escape(word)}\b", text, re.M) is not None
    ok = ok and not re.search(r"^FAIL\b", text, re.M) and os.path.exists(data)
    return test, ok, time.time() - start, data


def split_point(line):
    match = re.match(r"C '(.*)' (\d+)$", line)
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
    return fields, int(match.group(2))


def summarize(merged, rules):
    counts = {}
    points = {}
    with open(merged, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C "):
                continue
            fields, count = split_point(line.rstrip("\n"))
            kind = fields.get("t", "")
            file = os.path.relpath(fields.get("f", ""))
            if kind == "user" and file.startswith("dv/coverage/"):
                name = fields.get("o", "")
                points[name] = points.get(name, 0) + count
            if kind not in ("line", "branch") or not file.startswith("rtl/"):
                continue
            number = int(fields.get("l", "0"))
            if any(file == f and number in lines for f, lines in rules):
                continue
            # a point of the source is covered when any instance of it was hit
            key = (kind, file, number, fields.get("n", ""), fields.get("o", ""))
            counts[key] = counts.get(key, 0) + count
    figures = {}
    missed = []
    for kind in ("line", "branch"):
        keys = [k for k in counts if k[0] == kind]
        hit = [k for k in keys if counts[k] > 0]
        figures[kind] = (len(hit), len(keys))
        missed += [k for k in keys if counts[k] == 0]
    return figures, sorted(missed), points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--runs", default="dv/coverage/runs.txt")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--unhit", default="dv/coverage/unhit.txt")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--no-build", action="store_true", help="reuse the models of an earlier run")
    args = parser.parse_args()

    started = time.time()
    runs = read_runs(args.runs)
    rules = read_exclusions(args.exclusions)
    sizes = sorted({r["size"] for r in runs})
    folders = {s: os.path.join(args.build, "c" + "".join(s)) for s in sizes}
    # the sizes build side by side, sharing the jobs
    share = max(1, args.jobs // len(sizes))
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(sizes)) as pool:
        builds = {pool.submit(build, size, folders[size], share): size
                  for size in ([] if args.no_build else sizes)}
        for future in concurrent.futures.as_completed(builds):
            future.result()
            size = builds[future]
            print(f"built C({','.join(size[:3])}) with {size[3]} classes at {time.time() - started:.0f} s",
                  flush=True)

    failed = []
    files = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, r, folders[r["size"]]) for r in runs]
        for future in concurrent.futures.as_completed(futures):
            test, ok, seconds, data = future.result()
            print(f"{'pass' if ok else 'FAIL'}  {test['name']} at {','.join(test['size'])} ({seconds:.0f} s)",
                  flush=True)
            if ok:
                files.append(data)
            else:
                failed.append(f"{test['name']}@{','.join(test['size'])}")

    merged = os.path.join(args.build, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + sorted(files), check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.build, "annotated"), merged],
                   stdout=subprocess.DEVNULL, check=True)
    figures, missed, points = summarize(merged, rules)

    with open(os.path.join(args.build, "missed.txt"), "w") as out:
        for kind, file, number, _, comment in missed:
            out.write(f"{kind} {file}:{number} {comment}\n")
    below = not files
    for kind, (hit, total) in figures.items():
        share = 100.0 * hit / total if total else 0.0
        below = below or share < args.goal
        print(f"RESULT coverage {kind}={hit}/{total} {share:.1f}% goal={args.goal:.0f}%")

    # a cover point never hit must be listed with its reason
    listed = {line.split()[0] for _, line in read_words(args.unhit)}
    unhit = sorted(name for name, count in points.items() if count == 0)
    unlisted = [name for name in unhit if name not in listed]
    print(f"RESULT cover points hit={len(points) - len(unhit)}/{len(points)}")
    for name in unhit:
        print(f"      not hit: {name}" + ("" if name in listed else " (not listed)"))
    for name in sorted(listed - set(unhit)):
        print(f"      listed as not hit but hit or missing: {name}")
    if not points:
        print("no cover points in the database")

    print(f"RESULT coverage time={time.time() - started:.0f} s")
    if failed:
        print(f"failed runs: {' '.join(sorted(failed))}")
    bad = failed or below or unlisted or not points or (listed - set(unhit))
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
