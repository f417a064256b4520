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
    """Slack, start and end of the latest estimated path of each kind in the
    section of the unit itself: from a port or a register, to a port or a
    register."""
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
            if kind not in worst or slack < worst[kind][0]:
                worst[kind] = (slack, start, end)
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


def bus_of(name):
    return re.sub(r"\[\d+\]$", "", name)


def read_buses(path, names):
    """Input buses that reach each output without a register."""
    pattern = re.compile(r"^Endpoint (\S+), slack ([-0-9.]+), from (\S+)$")
    reached = defaultdict(set)
    bus = None
    direction = None
    seen = set()
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            found = re.fullmatch(r"Bus (\S+) (input|output)", line)
            if found:
                bus, direction = found.group(1), found.group(2)
                seen.add(bus)
                continue
            found = pattern.match(line)
            if found:
                if bus is None:
                    sys.exit(f"{path}: endpoint before any bus")
                end = found.group(1)
                if direction != "input" or end not in names:
                    sys.exit(f"{path}: not an output of an input bus in '{line}'")
                reached[end].add(bus)
            elif line and line != "no path is found":
                sys.exit(f"{path}: cannot read '{line}'")
    if not seen:
        sys.exit(f"{path}: no bus")
    return reached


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
    parser.add_argument("buses")
    parser.add_argument("summary")
    parser.add_argument("--cell", required=True)
    parser.add_argument("--period", type=float, required=True)
    parser.add_argument("--io-delay", type=float, required=True)
    parser.add_argument("--uncertainty", type=float, required=True)
    parser.add_argument("--input-delay", action="append", default=[], metavar="BUS=PS",
                        help="an input bus whose delay differs from --io-delay")
    parser.add_argument("--output-delay", action="append", default=[], metavar="BUS=PS",
                        help="an output bus whose delay differs from --io-delay")
    parser.add_argument("--clock", default="clk")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    ports = read_ports(args.ports)
    names = {name for _, name in ports}
    worst = read_estimate(args.estimate, names, args.cell)
    through = read_through(args.through, names)
    reached = read_buses(args.buses, names)
    area = read_summary(args.summary)

    def delays(items):
        table = {}
        for item in items:
            bus, _, value = item.partition("=")
            try:
                table[bus] = float(value)
            except ValueError:
                sys.exit(f"cannot read the bus delay '{item}'")
        return table

    input_delays = delays(args.input_delay)
    output_delays = delays(args.output_delay)

    def input_delay(name):
        return input_delays.get(bus_of(name), args.io_delay)

    def output_delay(name):
        return output_delays.get(bus_of(name), args.io_delay)

    # Each pin is given the latest path of its kind from the estimate, less the
    # delay that the constraints put outside the unit at that pin. Every path
    # of the kind has at least that slack, so no pin's own path is later.
    cycle = args.period - args.uncertainty
    kind_slack = {kind: value[0] for kind, value in worst.items()}

    def setup(name):
        if ("port", "register") not in kind_slack:
            return None
        return cycle - input_delay(name) - kind_slack[("port", "register")]

    # The estimate keeps one time for each pin and files it under the kind of
    # its latest start, so an output that an input reaches without a register
    # is filed under paths from ports. Its paths from registers arrive no later
    # than that time.
    def launch(name):
        times = []
        if ("register", "port") in kind_slack:
            times.append(max(cycle - output_delay(name) - kind_slack[("register", "port")], 0.0))
        if name in arcs and ("port", "port") in kind_slack:
            times.append(cycle - output_delay(name) - kind_slack[("port", "port")])
        return max(times) if times else None

    # Each output that an input reaches without a register gets one arc from
    # every bit of every bus that reaches it, bounded in the same way by the
    # earliest of those inputs. The timer only tells which pins are joined,
    # because it times the netlist without the buffers left to layout.
    bits = defaultdict(list)
    for direction, name in ports:
        if direction == "input":
            bits[bus_of(name)].append(name)
    arcs = {}
    for end in set(through) | set(reached):
        related = set()
        if end in through:
            start, slack = through[end]
            related.add(start)
        for bus in reached.get(end, ()):
            related.update(bits[bus])
        if ("port", "port") in kind_slack:
            slack = kind_slack[("port", "port")]
        elif end not in through:
            sys.exit(f"{args.estimate}: no path from input to output, while {end} is reached from one")
        earliest = min(input_delay(name) for name in related)
        arcs[end] = (" ".join(sorted(related)), cycle - earliest - output_delay(end) - slack)

    buses = defaultdict(dict)
    scalars = {}
    for direction, name in ports:
        delay = setup(name) if direction == "input" else launch(name)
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
