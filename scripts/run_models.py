#!/usr/bin/env python3
"""Model-check each Murphi file with rumur and report states and run time."""

import argparse
import os
import re
import resource
import subprocess
import sys
import time

import run_tests

LIMIT_S = 600
MEMORY = 3 << 30

# one thread, and a seen set sized up front to a third of the memory limit, so
# that the first expansions do not copy the set while it is small
RUMUR_OPTIONS = ["--threads", "1", "--set-capacity", str(MEMORY // 3)]


def limit_memory():
    resource.setrlimit(resource.RLIMIT_AS, (MEMORY, MEMORY))


def check(model, build):
    name = os.path.splitext(os.path.basename(model))[0]
    source = os.path.join(build, name + ".c")
    binary = os.path.join(build, name)
    log_path = os.path.join(build, name + ".log")
    subprocess.run(["rumur"] + RUMUR_OPTIONS + ["--output", source, model], check=True)
    subprocess.run(["cc", "-O2", "-mcx16", "-o", binary, source, "-lpthread"], check=True)
    start = time.time()
    with open(log_path, "w") as log:
        proc = subprocess.Popen([binary], stdout=log, stderr=subprocess.STDOUT,
                                preexec_fn=limit_memory)
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                break
            if time.time() - start > LIMIT_S:
                proc.kill()
                os.wait4(proc.pid, 0)
                return name, False, f"no verdict within {LIMIT_S} s"
            time.sleep(0.5)
    seconds = time.time() - start
    with open(log_path) as log:
        text = log.read()
    states = re.findall(r"(\d+) states, \d+ rules fired", text)
    ok = os.waitstatus_to_exitcode(status) == 0 and "No error found" in text and bool(states)
    detail = (f"{states[-1] if states else 'no state count'} states, {seconds:.1f} s, "
              f"{usage.ru_maxrss / 1024:.0f} MB")
    return name, ok, detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("models", nargs="+")
    parser.add_argument("--build", required=True)
    parser.add_argument("--known", help="models that fail as listed, one per line with its reason")
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)
    if args.known and not os.path.exists(args.known):
        sys.exit(f"no known-issue list {args.known}")
    known = run_tests.read_known(args.known)
    passed, failed, known_failed = [], [], []
    for model in args.models:
        name, ok, detail = check(model, args.build)
        status = "pass" if ok else ("known" if name in known else "FAIL")
        print(f"{status:5} {name}: {detail}", flush=True)
        run_tests.tally(name, ok, known, passed, failed, known_failed)
    if known_failed:
        print(f"known issues failing as listed: {' '.join(sorted(known_failed))}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
