#!/usr/bin/env python3
"""Find the warm-up and window of a throughput line from its fill trace.

Run the line with +warm=0 +fill=N and a long +cycles, then pass its sim.log.
The warm-up ends at the first sample at which the cells inside the fabric
reach the median of the last third of the run. The window is the shortest
multiple of --step cycles over which their change stays below 0.2% of the
cells offered from nine in ten of the samples after the warm-up. The cells
inside a loaded fabric wander by tens of cells, so a window judged from every
start would be several times longer for a rare excursion.
"""

import argparse
import re
import statistics
import sys

LIMIT = 0.002
FILL = re.compile(r"^fill: cycle (\d+) inside_fabric=(\d+) owed_upstream=(\d+) offered=(\d+)", re.M)


def read_trace(path):
    with open(path, errors="replace") as handle:
        samples = [tuple(int(v) for v in m.groups()) for m in FILL.finditer(handle.read())]
    if len(samples) < 8:
        sys.exit(f"{path}: too few fill samples")
    # the drain after the window offers nothing and empties the fabric
    steps = sorted(b[3] - a[3] for a, b in zip(samples, samples[1:]))
    usual = steps[len(steps) // 2]
    while len(samples) > 1 and samples[-1][3] - samples[-2][3] < usual / 2:
        samples.pop()
    start = samples[0][0]
    return [(c - start, fabric, upstream, offered) for c, fabric, upstream, offered in samples]


def warm_up(samples):
    level = statistics.median(s[1] for s in samples[-len(samples) // 3:])
    for time, fabric, _, _ in samples:
        if fabric >= level:
            return time, level
    return samples[-1][0], level


def changes(samples, warm, length):
    by_time = {s[0]: s for s in samples}
    shares = []
    for time, fabric, _, offered in samples:
        if time < warm or time + length not in by_time:
            continue
        _, fabric_end, _, offered_end = by_time[time + length]
        shares.append(abs(fabric_end - fabric) / max(offered_end - offered, 1))
    shares.sort()
    return shares[(len(shares) * 9) // 10], shares[-1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("logs", nargs="+")
    parser.add_argument("--step", type=int, default=1000)
    args = parser.parse_args()

    for path in args.logs:
        samples = read_trace(path)
        warm, level = warm_up(samples)
        print(f"{path}: settles at {level:.0f} cells inside the fabric, warm-up {warm} cycles")
        length = args.step
        while warm + length <= samples[-1][0]:
            most, worst = changes(samples, warm, length)
            print(f"  window {length:6d}: change {100 * most:.3f}% of offered in nine of ten, "
                  f"{100 * worst:.3f}% at worst")
            if most < LIMIT:
                break
            length += args.step
        else:
            print("  no window in the trace meets the limit")


if __name__ == "__main__":
    main()
