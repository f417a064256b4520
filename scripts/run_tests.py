#!/usr/bin/env python3
"""Run the unit and top-level test lists in the simulator, in parallel.

Unit list lines:      name top filelist seed list [+plusarg ...]
Top-level list lines: name MOD_PORTS CENTERS MODULES CLASSES seed cycles list [+plusarg ...]

The simulator command comes from the environment (FLO_SIM, FLO_SIM_SEED,
FLO_SIM_PARAM, FLO_SIM_RANDOM, and FLO_SIM_LARGE for the lines of more than
FULL_SIZE_PORTS ports), which the make include sets. A top-level line
may add parameter overrides as NAME=VALUE words, and tests named
random_start.* start the design from random register values. A test passes
only when the simulator exits 0 and prints "PASS <name>". A test named in the
known-issues file may fail without failing the run; it is still reported.

A top-level test of more than FULL_SIZE_PORTS ports needs far more memory in
the simulator than the others (8 to 16 GB at C(8,8,8)), so it runs alone: the
large ones run first, one after another, then the others, --jobs at a time and
longest first by the wall times of --times. A large line also waits for any
other runner's large line on the same machine to end. Every line holds a job
slot of scripts/slots.py while it runs, and its time limit starts then.
"""

import argparse
import concurrent.futures
import contextlib
import fcntl
import os
import re
import shlex
import subprocess
import sys
import tempfile
import time

import slots

TOP_FILELIST = "dv/tb/tb.f"
TOP_MODULE = "flo_tb"
MODEL_DIR = "dv/model"
TIMEOUT_S = 1800
# a full-size cycle takes about 18 ms under load, so its runs get time per cycle as well
FULL_SIZE_S_PER_CYCLE = 0.05
FULL_SIZE_PORTS = 16


def parse_list(path, select):
    tests = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if words[1].isdigit():
                if len(words) < 8:
                    sys.exit(f"{path}:{number}: too few fields")
                name, n, m, r, c, seed, cycles, group = words[:8]
                params = {"MOD_PORTS": n, "CENTERS": m, "MODULES": r, "CLASSES": c}
                extra = []
                for word in words[8:]:
                    if re.fullmatch(r"[A-Z_]+=\d+", word):
                        key, value = word.split("=")
                        params[key] = value
                    else:
                        extra.append(word)
                test = {
                    "name": name,
                    "top": TOP_MODULE,
                    "filelist": TOP_FILELIST,
                    "seed": seed,
                    "group": group,
                    "params": params,
                    "plusargs": [f"+test={name.split('.')[0]}", f"+seed={seed}", f"+cycles={cycles}"] + extra,
                    "model": True,
                    "random": name.startswith("random_start"),
                    "large": int(n) * int(r) > FULL_SIZE_PORTS,
                    "timeout": TIMEOUT_S
                    + (int(int(cycles) * FULL_SIZE_S_PER_CYCLE) if int(n) * int(r) > FULL_SIZE_PORTS else 0),
                }
            else:
                if len(words) < 5:
                    sys.exit(f"{path}:{number}: too few fields")
                name, top, filelist, seed, group = words[:5]
                test = {
                    "name": name,
                    "top": top,
                    "filelist": filelist,
                    "seed": seed,
                    "group": group,
                    "params": {},
                    "plusargs": [f"+seed={seed}"] + words[5:],
                    "model": False,
                    "random": False,
                    "large": False,
                }
            if group == select:
                tests.append(test)
    return tests


def read_known(path):
    known = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for raw in handle:
                line = raw.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def tally(name, ok, known, passed, failed, known_failed):
    if ok:
        passed.append(name)
        if name in known:
            print(f"      {name} is listed as a known issue but passed")
    elif name in known:
        known_failed.append(name)
    else:
        failed.append(name)


def read_times(path):
    times = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for raw in handle:
                words = raw.split("#", 1)[0].split()
                if len(words) == 2:
                    times[words[0]] = float(words[1])
    return times


def model_sources():
    return sorted(os.path.join(MODEL_DIR, f) for f in os.listdir(MODEL_DIR) if f.endswith(".c"))


def command(test, build):
    sim = shlex.split(os.environ["FLO_SIM"])
    if test["large"]:
        sim += shlex.split(os.environ.get("FLO_SIM_LARGE", ""))
    words = sim + ["-f", test["filelist"], "--top", test["top"]]
    words += [os.environ["FLO_SIM_SEED"], test["seed"]]
    if test["random"]:
        words += shlex.split(os.environ["FLO_SIM_RANDOM"].replace("SEED", test["seed"]))
    for key, value in test["params"].items():
        words += [os.environ["FLO_SIM_PARAM"] + f"{key}={value}"]
    if test["model"]:
        words += model_sources()
    words += test["plusargs"]
    return words


def passed_in(text, name, top):
    if re.search(r"^FAIL\b", text, re.M):
        return False
    for word in (name.split(".")[0], top):
        if re.search(rf"^PASS {re.escape(word)}\b", text, re.M):
            return True
    counts = re.findall(r"\b(\d+) passed, (\d+) failed", text)
    return bool(counts) and all(int(p) > 0 and int(f) == 0 for p, f in counts)


@contextlib.contextmanager
def machine_slot(large):
    # two runners on one machine (two checkouts, say) must not hold two
    # full-size simulations at once, because together they exceed its memory
    if not large:
        yield
        return
    with open(os.path.join(tempfile.gettempdir(), "flo_full_size.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        yield


def run(test, build):
    # a full-size build runs several threads, so it takes two job slots
    with machine_slot(test["large"]), slots.held(2 if test["large"] else 1):
        return run_alone(test, build)


def run_alone(test, build):
    # unit and top-level lists share names (regs), so unit lines get a folder of their own
    folder = os.path.join(build, test["name"])
    if not test["model"]:
        folder = os.path.join(build, "unit", test["name"])
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "sim.log")
    words = command(test, build)
    start = time.time()
    with open(log, "w") as out:
        out.write(" ".join(shlex.quote(w) for w in words) + "\n")
        out.flush()
        proc = subprocess.Popen(words, stdout=out, stderr=subprocess.STDOUT)
        # wait4 rather than wait, for the peak memory of this test alone
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                break
            if time.time() - start > test.get("timeout", TIMEOUT_S):
                proc.kill()
                pid, status, usage = os.wait4(proc.pid, 0)
                code = "timeout"
                break
            time.sleep(0.5)
    seconds = time.time() - start
    peak_gb = usage.ru_maxrss / 2**20
    cpu = usage.ru_utime + usage.ru_stime
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = code == 0 and passed_in(text, test["name"], test["top"])
    results = re.findall(r"^RESULT .*$", text, re.M)
    reason = ""
    if not passed:
        body = text.split("\n", 1)[1] if "\n" in text else ""
        failures = re.findall(r"^FAIL .*$", body, re.M) or re.findall(r"^.*[Ee]rror.*$", body, re.M)
        reason = failures[0][:200] if failures else f"exit {code}, no PASS line"
    return test["name"], bool(passed), reason, results, seconds, cpu, peak_gb, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--select", default="ci")
    parser.add_argument("--known")
    parser.add_argument("--times", help="wall time of each line, to start the longest first")
    args = parser.parse_args()

    for key in ("FLO_SIM", "FLO_SIM_SEED", "FLO_SIM_PARAM", "FLO_SIM_RANDOM"):
        if key not in os.environ:
            sys.exit(f"{key} is not set; run through make")

    tests = []
    for path in args.lists:
        if not os.path.exists(path):
            sys.exit(f"missing test list {path}")
        tests += parse_list(path, args.select)
    if not tests:
        sys.exit("no tests selected")
    known = read_known(args.known)

    failed, known_failed, passed = [], [], []

    def report(outcome):
        name, ok, reason, results, seconds, cpu, peak_gb, log = outcome
        status = "pass" if ok else ("known" if name in known else "FAIL")
        usage = f"{seconds:.0f} s, {cpu:.0f} s cpu, {peak_gb:.1f} GB"
        print(f"{status:5} {name} ({usage})" + ("" if ok else f": {reason}"), flush=True)
        for line in results:
            print(f"      {line}")
        tally(name, ok, known, passed, failed, known_failed)
        if not ok and name not in known:
            print(f"      log: {log}")

    # lines missing from the times file start first
    times = read_times(args.times)
    small = sorted((t for t in tests if not t["large"]), key=lambda t: -times.get(t["name"], float("inf")))
    for test in (t for t in tests if t["large"]):
        report(run(test, args.build))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, t, args.build) for t in small]
        for future in concurrent.futures.as_completed(futures):
            report(future.result())

    if known_failed:
        print(f"known issues failing as listed: {' '.join(sorted(known_failed))}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
