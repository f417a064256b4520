#!/usr/bin/env python3
"""Hold job slots while a command runs.

make ci runs its targets side by side and gives them one folder of slot files
(FLO_SLOTS), one file for each job the machine can run at once. Every
simulation, build, proof and lint job takes a slot first, so the targets
together never run more jobs than that, and a job's wall-clock limit counts
from the moment it holds its slot. Without FLO_SLOTS a job starts at once.

As a command: slots.py [--count N] COMMAND [ARG ...]
"""

import contextlib
import fcntl
import glob
import os
import subprocess
import sys
import time

POLL_S = 0.5


@contextlib.contextmanager
def held(count=1):
    folder = os.environ.get("FLO_SLOTS")
    if not folder:
        yield
        return
    paths = sorted(glob.glob(os.path.join(folder, "slot.*")))
    if not paths:
        sys.exit(f"no slot files in {folder}")
    count = max(1, min(count, len(paths)))

    # A job that needs several slots keeps those it has while it waits. Two
    # such jobs could then each hold part of what the other waits for, so
    # they gather their slots one job at a time, under a gate file.
    taken = {}
    gate = open(os.path.join(folder, "gate"), "a") if count > 1 else None
    try:
        if gate:
            fcntl.flock(gate, fcntl.LOCK_EX)
        while len(taken) < count:
            for path in paths:
                if len(taken) == count:
                    break
                if path in taken:
                    continue
                handle = open(path, "a")
                try:
                    fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                except BlockingIOError:
                    handle.close()
                    continue
                taken[path] = handle
            if len(taken) < count:
                time.sleep(POLL_S)
        if gate:
            gate.close()
            gate = None
        yield
    finally:
        if gate:
            gate.close()
        for handle in taken.values():
            handle.close()


def main():
    args = sys.argv[1:]
    count = 1
    if args[:1] == ["--count"]:
        count, args = int(args[1]), args[2:]
    if not args:
        sys.exit("usage: slots.py [--count N] COMMAND [ARG ...]")
    with held(count):
        sys.exit(subprocess.run(args).returncode)


if __name__ == "__main__":
    main()
