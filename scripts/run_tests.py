#!/usr/bin/env python3
"""Run the unit and top-level test lists in the simulator, in parallel.

Unit list lines:      name top filelist seed list [+plusarg ...]
Top-level list lines: name MOD_PORTS CENTERS MODULES CLASSES seed cycles list [+plusarg ...]

The simulator command comes from the environment (FLO_SIM, FLO_SIM_SEED,
FLO_SIM_PARAM, FLO_SIM_RANDOM, and FLO_SIM_LARGE for the lines of more than
FULL_SIZE_PORTS ports), which the make include sets, and so does the pattern
of the simulator's own error reports (FLO_SIM_ERROR). A top-level line
may add parameter overrides as NAME=VALUE words, and tests named
random_start.* start the design from random register values. A test passes
only when the simulator exits 0 and prints "PASS <name>".

A row of the known-issues file reads "name gate=RESULT.field[,RESULT.field]
reason". A listed line that fails is excused only when every failed check
names one of its gates, the simulator reported no error but the testbench's
FAIL line, the model counted no error and the line ended within its time
limit. A row that names no gate fails the run.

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


GATE = r"[a-z0-9_]+\.[a-z0-9_]+"
KNOWN_ROW = re.compile(rf"(\S+) gate=({GATE}(?:,{GATE})*) +(\S.*)")
CHECK_FAILED = re.compile(r"^check failed at cycle \d+(?: gate (\S+))?: (.*)$", re.M)


def read_known(path):
    known, errors = {}, []
    if not path:
        return known, errors
    if not os.path.exists(path):
        return known, [f"missing known-issues file {path}"]
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            row = KNOWN_ROW.fullmatch(line)
            if not row:
                errors.append(f"{path}:{number}: no gate=RESULT.field and reason: {line[:80]}")
            elif row.group(1) in known:
                errors.append(f"{path}:{number}: {row.group(1)} listed twice")
            else:
                known[row.group(1)] = row.group(2).split(",")
    return known, errors


def failed_gates(text, code, name):
    """The gates whose checks failed, and what else went wrong, if anything."""
    if code == "timeout":
        return set(), "time-out"
    if code < 0:
        return set(), f"ended by signal {-code}"
    test = re.escape(name.split(".")[0])
    if not re.search(rf"^FAIL {test}: ", text, re.M):
        return set(), "no FAIL line from the testbench"
    errors = re.search(r"^model errors: (\d+)$", text, re.M)
    if not errors:
        return set(), "no count of model errors"
    if int(errors.group(1)):
        return set(), f"{errors.group(1)} model errors"
    for report in re.finditer(os.environ["FLO_SIM_ERROR"] + ".*", text, re.M):
        if not re.search(rf"FAIL {test}: ", report.group(0)):
            return set(), f"error report: {report.group(0)[:160]}"
    gates = set()
    for gate, reason in CHECK_FAILED.findall(text):
        if not gate:
            return gates, f"check without a gate: {reason[:160]}"
        result, field = gate.split(".", 1)
        if not re.search(rf"^RESULT {re.escape(result)} .*\b{re.escape(field)}=", text, re.M):
            return gates, f"gate {gate} has no RESULT line"
        gates.add(gate)
    if not gates:
        return gates, "no failed check"
    return gates, ""


def verdict(outcome, known):
    """pass, known or FAIL, and for a listed line that fails otherwise, why."""
    name = outcome["name"]
    if outcome["ok"]:
        return "pass", ""
    if name not in known:
        return "FAIL", ""
    if outcome["problem"]:
        return "FAIL", outcome["problem"]
    outside = sorted(outcome["gates"] - set(known[name]))
    if outside:
        return "FAIL", f"failed gate {', '.join(outside)} is not listed"
    return "known", ""


def tally(outcome, known, passed, failed, known_failed):
    name = outcome["name"]
    status, _ = verdict(outcome, known)
    if status == "pass":
        passed.append(name)
        if name in known:
            print(f"      {name} is listed as a known issue but passed")
    elif status == "known":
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
    reason, gates, problem = "", set(), ""
    if not passed:
        body = text.split("\n", 1)[1] if "\n" in text else ""
        failures = re.findall(r"^FAIL .*$", body, re.M) or re.findall(r"^.*[Ee]rror.*$", body, re.M)
        reason = failures[0][:200] if failures else f"exit {code}, no PASS line"
        if code == "timeout":
            reason = f"time-out after {seconds:.0f} s"
        gates, problem = failed_gates(body, code, test["name"])
    return {
        "name": test["name"],
        "ok": bool(passed),
        "reason": reason,
        "gates": gates,
        "problem": problem,
        "results": results,
        "usage": f"{seconds:.0f} s, {cpu:.0f} s cpu, {peak_gb:.1f} GB",
        "log": log,
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--select", default="ci")
    parser.add_argument("--known")
    parser.add_argument("--times", help="wall time of each line, to start the longest first")
    args = parser.parse_args()

    for key in ("FLO_SIM", "FLO_SIM_SEED", "FLO_SIM_PARAM", "FLO_SIM_RANDOM", "FLO_SIM_ERROR"):
        if key not in os.environ:
            sys.exit(f"{key} is not set; run through make")

    tests = []
    for path in args.lists:
        if not os.path.exists(path):
            sys.exit(f"missing test list {path}")
        tests += parse_list(path, args.select)
    if not tests:
        sys.exit("no tests selected")
    known, errors = read_known(args.known)
    if errors:
        print("\n".join(errors))
        sys.exit("the known-issues file must name a gate on every row")

    failed, known_failed, passed = [], [], []

    def report(outcome):
        name = outcome["name"]
        status, why = verdict(outcome, known)
        line = f"{status:5} {name} ({outcome['usage']})"
        if status == "known":
            line += f": gate {', '.join(sorted(outcome['gates']))}"
        if status != "pass":
            line += f": {outcome['reason']}"
        print(line, flush=True)
        if why:
            print(f"      listed for gate {', '.join(known[name])}, but {why}")
        for line in outcome["results"]:
            print(f"      {line}")
        tally(outcome, known, passed, failed, known_failed)
        if name in failed:
            print(f"      log: {outcome['log']}")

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
