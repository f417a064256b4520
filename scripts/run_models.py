#!/usr/bin/env python3
"""Model-check each Murphi file with rumur and report states and run time."""

import argparse
import os
import re
import subprocess
import sys
import time

LIMIT_S = 300


def check(model, build):
    name = os.path.splitext(os.path.basename(model))[0]
    source = os.path.join(build, name + ".c")
    binary = os.path.join(build, name)
    subprocess.run(["rumur", "--output", source, model], check=True)
    subprocess.run(["cc", "-O2", "-mcx16", "-o", binary, source, "-lpthread"], check=True)
    start = time.time()
    try:
        proc = subprocess.run([binary], capture_output=True, text=True, timeout=LIMIT_S)
    except subprocess.TimeoutExpired:
        return name, False, f"no verdict within {LIMIT_S} s"
    seconds = time.time() - start
    with open(os.path.join(build, name + ".log"), "w") as log:
        log.write(proc.stdout + proc.stderr)
    states = re.findall(r"(\d+) states, \d+ rules fired", proc.stdout)
    ok = proc.returncode == 0 and "No error found" in proc.stdout
    detail = f"{states[-1] if states else 'no state count'} states, {seconds:.1f} s"
    ok = ok and bool(states)
    return name, ok, detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("models", nargs="+")
    parser.add_argument("--build", required=True)
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)
    failed = 0
    for model in args.models:
        name, ok, detail = check(model, args.build)
        print(f"{'pass' if ok else 'FAIL'} {name}: {detail}")
        failed += 0 if ok else 1
    print(f"{len(args.models) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
