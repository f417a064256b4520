#!/usr/bin/env python3
"""Read the reports of one finished layout and fail unless every figure was
found, read and within its limit."""

import argparse
import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# figures that syn/check_layout.tcl prints into check.log
CHECK_FIGURES = ["design", "signal_nets", "unrouted_nets", "core_cells", "macros", "end"]
CHECK_FIGURES += [f"{kind}_ws.{corner}" for corner in CORNERS for kind in ("setup", "hold")]

# counts in the final report, each alone on a line under its own heading
FINISH_COUNTS = {
    "setup_violation_count": "setup violation count",
    "hold_violation_count": "hold violation count",
    "max_slew_violation_count": "max slew violation count",
    "max_cap_violation_count": "max cap violation count",
    "max_fanout_violation_count": "max fanout violation count",
}

# commands that take paths out of timing or time them otherwise
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
              "set_disable_timing", "set_clock_groups")

ROUTE_METRICS = ["detailedroute__route__drc_errors", "detailedroute__antenna__violating__nets"]


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"no file {path}")
    return path.read_text(errors="replace")


def number(text, what):
    try:
        value = float(text)
    except ValueError:
        raise Missing(f"{what}: cannot read '{text}'") from None
    if not math.isfinite(value):
        raise Missing(f"{what}: no finite value ('{text}')")
    return value


def check_figures(log):
    figures = {}
    for line in log.splitlines():
        if line.startswith("figure "):
            words = line.split()
            if len(words) != 3:
                raise Missing(f"check.log: cannot read '{line}'")
            if words[1] in figures:
                raise Missing(f"check.log: figure {words[1]} given twice")
            figures[words[1]] = words[2]
    for name in CHECK_FIGURES:
        if name not in figures:
            raise Missing(f"check.log: no figure {name}")
    return figures


def finish_counts(report):
    counts = {}
    for name, label in FINISH_COUNTS.items():
        headings = list(re.finditer(rf"^finish {name}$", report, re.M))
        if not headings:
            raise Missing(f"6_finish.rpt: no section {name}")
        if len(headings) > 1:
            raise Missing(f"6_finish.rpt: section {name} given {len(headings)} times")
        start = headings[0].end()

        # a section ends at the next ruler or heading, whatever its name
        following = re.search(r"^(=+|finish .*)$", report[start:], re.M)
        section = report[start:start + following.start()] if following else report[start:]
        found = re.findall(rf"^{label} (.*)$", section, re.M)
        if len(found) != 1:
            raise Missing(f"6_finish.rpt: {len(found)} figures under {name}")
        if not re.fullmatch(r"\d+", found[0].strip()):
            raise Missing(f"6_finish.rpt: {name}: cannot read '{found[0]}'")
        counts[name] = int(found[0])
    return counts


def route_metrics(text):
    try:
        metrics = json.loads(text)
    except json.JSONDecodeError as error:
        raise Missing(f"5_2_route.json: {error}") from None
    values = {}
    for name in ROUTE_METRICS:
        if name not in metrics:
            raise Missing(f"5_2_route.json: no metric {name}")
        values[name] = number(str(metrics[name]), name)
    return values


def port_delays(sdc, netlist, top):
    """Ports of the routed netlist that lack a minimum or a maximum delay."""
    header = re.search(rf"module\s+{re.escape(top)}\s*\((.*?)\);", netlist, re.S)
    if not header:
        raise Missing(f"6_final.v: no module {top}")
    ports = set(re.findall(r"[\w$]+", header.group(1)))
    declared = {}
    for direction, width, names in re.findall(r"^\s*(input|output)\s+(\[\d+:\d+\])?\s*([^;]+);", netlist, re.M):
        for name in re.findall(r"[\w$]+", names):
            if name in ports:
                declared[name] = width
    if set(declared) != ports:
        raise Missing(f"6_final.v: ports without a direction: {sorted(ports - set(declared))[:5]}")
    seen = {}
    for kind, edge, target in re.findall(
            r"^set_(input|output)_delay\s+\S+\s+-clock\s+\S+\s+.*?-(min|max)\s.*?\[get_ports \{([^}]+)\}\]", sdc, re.M):
        for name in target.split():
            seen.setdefault(name, set()).add(edge)
    clocks = set(re.findall(r"^create_clock\s.*\[get_ports \{([^}]+)\}\]", sdc, re.M))
    missing = []
    for name, width in declared.items():
        if name in clocks:
            continue
        bits = [name]
        if width:
            high, low = (int(value) for value in width[1:-1].split(":"))
            bits = [f"{name}[{index}]" for index in range(min(high, low), max(high, low) + 1)]
        for bit in bits:
            if seen.get(bit, set()) != {"min", "max"}:
                missing.append(bit)
    return missing


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=Path, help="layout work folder")
    parser.add_argument("top")
    args = parser.parse_args()

    base = ("asap7", args.top, "base")
    logs = args.work.joinpath("logs", *base)
    reports = args.work.joinpath("reports", *base)
    results = args.work.joinpath("results", *base)

    failures = []
    rows = []

    def expect(name, value, ok):
        rows.append(f"  {name:<34} {value:>12}   {'ok' if ok else 'FAIL'}")
        if not ok:
            failures.append(name)

    try:
        figures = check_figures(read(logs / "check.log"))
        counts = finish_counts(read(reports / "6_finish.rpt"))
        route = route_metrics(read(logs / "5_2_route.json"))
        sdc = read(results / "6_final.sdc")
        unpaired = port_delays(sdc, read(results / "6_final.v"), args.top)
        if figures["design"] != args.top:
            raise Missing(f"check.log is of {figures['design']}")
        values = {name: number(figures[name], name) for name in CHECK_FIGURES if name != "design"}
    except Missing as error:
        print(f"layout {args.top}: FAIL ({error})")
        return 1

    expect("unrouted nets", figures["unrouted_nets"], values["unrouted_nets"] == 0)
    expect("router drc errors", int(route[ROUTE_METRICS[0]]), route[ROUTE_METRICS[0]] == 0)
    expect("antenna violating nets", int(route[ROUTE_METRICS[1]]), route[ROUTE_METRICS[1]] == 0)
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            name = f"{kind}_ws.{corner}"
            expect(f"{kind} worst slack {corner} (ps)", figures[name], values[name] >= 0)
    for name, count in counts.items():
        expect(name.replace("_", " "), count, count == 0)
    expect("ports without min and max delay", len(unpaired), not unpaired)
    exceptions = len(re.findall(rf"^({'|'.join(EXCEPTIONS)})\b", sdc, re.M))
    expect("timing exceptions after placement", exceptions, exceptions == 0)
    expect("cells, fill included", figures["core_cells"], values["core_cells"] > 0)
    expect("macros", figures["macros"], values["macros"] >= 0)

    print(f"layout {args.top}:")
    print("\n".join(rows))
    if unpaired:
        print(f"  ports without min and max delay, first ones: {' '.join(unpaired[:8])}")
    print(f"layout check: {'PASS' if not failures else 'FAIL (' + ', '.join(failures) + ')'}")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
