#!/usr/bin/env python3
"""Write a Liberty timing model of one synthesized unit from the ports, the
layout estimate and the paths through it that tools/synth.tcl writes, so that
the level above can be timed with the unit as a black box."""

import argparse
import re
import sys
from collections import defaultdict

def read_ports(path):
    ports = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if len(words) != 2 or words[0] not in ("input", "output"):
                sys.exit(f"{path}:{number}: cannot read '{line.strip()}'")
            ports.append((words[0], words[1]))
    if not ports:
        sys.exit(f"{path}: no ports")
    return ports


def read_estimate(path, names, cell):
    """Slack of the latest estimated path of each kind in the section of the
    unit itself: from a port or a register, to a port or a register."""
    pattern = re.compile(r"^Path from (\S+) to (\S+): starts at [-0-9.]+, arrives at [-0-9.]+, "
                         r"is needed at [-0-9.]+, slack ([-0-9.]+)$")
    module = None
    sections = set()
    worst = {}
    with open(path) as handle:
        for line in handle:
            found = re.match(r"^Module (\S+):", line)
            if found:
                module = found.group(1)
                sections.add(module)
                continue
            # Sections of submodules time their paths against their own port
            # budgets, and their port names can match the unit's, so they are
            # left out.
            if module != cell:
                continue
            found = pattern.match(line.strip())
            if not found:
                if line.startswith("Path from"):
                    sys.exit(f"{path}: cannot read '{line.strip()}'")
                continue
            start, end, slack = found.group(1), found.group(2), float(found.group(3))
            kind = ("port" if start in names else "register", "port" if end in names else "register")
            worst[kind] = min(slack, worst.get(kind, slack))
    if cell not in sections:
        sys.exit(f"{path}: no section for module {cell}")
    if not worst:
        sys.exit(f"{path}: no estimated path of {cell}")
    return worst


def read_through(path, names):
    """Outputs that an input reaches without a register, with the latest
    input and the slack of that path."""
    pattern = re.compile(r"^Endpoint (\S+), slack ([-0-9.]+), from (\S+)$")
    through = {}
    with open(path) as handle:
        for line in handle:
            found = pattern.match(line.strip())
            if found:
                end, slack, start = found.group(1), float(found.group(2)), found.group(3)
                if end not in names or start not in names:
                    sys.exit(f"{path}: not a port in '{line.strip()}'")
                through[end] = (start, slack)
            elif line.startswith("Endpoint"):
                sys.exit(f"{path}: cannot read '{line.strip()}'")
    return through


def read_summary(path):
    with open(path) as handle:
        text = handle.read()
    found = re.search(r"area ([0-9.]+) um2", text)
    if not found:
        sys.exit(f"{path}: no area")
    return float(found.group(1))


def table(kind, value):
    return f'{kind}(scalar) {{ values("{value:.1f}"); }}'


def pin_text(name, direction, delay, clock, indent, through=None):
    lines = [f"pin({name}) {{", f"  direction : {direction};"]
    if direction == "input":
        lines.append("  capacitance : 1.0;")
        if delay is not None:
            for kind, value in (("setup_rising", delay), ("hold_rising", 0.0)):
                lines += [
                    "  timing() {",
                    f'    related_pin : "{clock}";',
                    f"    timing_type : {kind};",
                    f"    {table('rise_constraint', value)}",
                    f"    {table('fall_constraint', value)}",
                    "  }",
                ]
    elif delay is not None:
        lines += [
            "  timing() {",
            f'    related_pin : "{clock}";',
            "    timing_type : rising_edge;",
            f"    {table('cell_rise', delay)}",
            f"    {table('cell_fall', delay)}",
            f"    {table('rise_transition', 20.0)}",
            f"    {table('fall_transition', 20.0)}",
            "  }",
        ]
    if through is not None:
        start, value = through
        lines += [
            "  timing() {",
            f'    related_pin : "{start}";',
            "    timing_type : combinational;",
            f"    {table('cell_rise', value)}",
            f"    {table('cell_fall', value)}",
            f"    {table('rise_transition', 20.0)}",
            f"    {table('fall_transition', 20.0)}",
            "  }",
        ]
    lines.append("}")
    return "\n".join(indent + line for line in lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ports")
    parser.add_argument("estimate")
    parser.add_argument("through")
    parser.add_argument("summary")
    parser.add_argument("--cell", required=True)
    parser.add_argument("--period", type=float, required=True)
    parser.add_argument("--io-delay", type=float, required=True)
    parser.add_argument("--uncertainty", type=float, required=True)
    parser.add_argument("--clock", default="clk")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    ports = read_ports(args.ports)
    names = {name for _, name in ports}
    worst = read_estimate(args.estimate, names, args.cell)
    through = read_through(args.through, names)
    area = read_summary(args.summary)

    # Every input is given the setup of the latest path from any input, and
    # every output the delay of the latest path to any output. A slack was
    # measured against the port budgets, so the unit's own share is what is
    # left beside them.
    budget = args.period - args.uncertainty - args.io_delay
    setup = budget - worst[("port", "register")] if ("port", "register") in worst else None
    launch = budget - worst[("register", "port")] if ("register", "port") in worst else None

    # The timer's list says which outputs an input reaches without a register.
    # It times the netlist without the buffers left to layout, so each arc
    # takes the latest such path of the estimate instead, as the pins do.
    arcs = {}
    for end, (start, slack) in through.items():
        slack = worst.get(("port", "port"), slack)
        arcs[end] = (start, budget - args.io_delay - slack)

    buses = defaultdict(dict)
    scalars = {}
    for direction, name in ports:
        delay = setup if direction == "input" else launch
        found = re.fullmatch(r"(\w+)\[(\d+)\]", name)
        if found:
            buses[found.group(1)][int(found.group(2))] = (direction, delay)
        else:
            scalars[name] = (direction, delay)
    if args.clock not in scalars:
        sys.exit(f"{args.ports}: no clock port {args.clock}")

    widths = set()
    body = []
    for name, (direction, delay) in sorted(scalars.items()):
        if name == args.clock:
            body.append(f"    pin({name}) {{\n      direction : input;\n      clock : true;\n      capacitance : 1.0;\n    }}")
        else:
            body.append(pin_text(name, direction, delay, args.clock, "    ", arcs.get(name)))
    for name, bits in sorted(buses.items()):
        directions = {direction for direction, _ in bits.values()}
        if len(directions) != 1 or sorted(bits) != list(range(len(bits))):
            sys.exit(f"{args.ports}: bus {name} is not one direction from bit 0 up")
        width = len(bits)
        widths.add(width)
        body.append(f"    bus({name}) {{\n      bus_type : bus{width};\n      direction : {directions.pop()};")
        for index in range(width):
            direction, delay = bits[index]
            bit = f"{name}[{index}]"
            body.append(pin_text(bit, direction, delay, args.clock, "      ", arcs.get(bit)))
        body.append("    }")

    types = [
        f"  type(bus{width}) {{\n    base_type : array;\n    data_type : bit;\n    bit_width : {width};\n"
        f"    bit_from : {width - 1};\n    bit_to : 0;\n    downto : true;\n  }}"
        for width in sorted(widths)
    ]
    text = "\n".join([
        f"library({args.cell}_model) {{",
        "  delay_model : table_lookup;",
        '  time_unit : "1ps";',
        '  voltage_unit : "1V";',
        '  current_unit : "1mA";',
        '  leakage_power_unit : "1nW";',
        '  pulling_resistance_unit : "1kohm";',
        "  capacitive_load_unit(1, ff);",
        "  nom_process : 1;",
        "  nom_voltage : 0.63;",
        "  nom_temperature : 100;",
        *types,
        f"  cell({args.cell}) {{",
        f"    area : {area:.1f};",
        "    dont_use : true;",
        *body,
        "  }",
        "}",
        "",
    ])
    with open(args.output, "w") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
