#!/usr/bin/env python3
# ============================================================================
# unit_budgets.py : unit port budgets from the timing of the top
# ============================================================================
"""Split the cycle at every port between two units of jl2_top.

Reads the synthesized netlist of jl2_top with its units kept as modules
(1_2_yosys.v) and the slow-corner timing of its top-level nets written by
syn/unit_boundaries.tcl, and writes the unit port budgets that
syn/jl2_top.sdc reads.

    unit_budgets.py <netlist> <boundary report> <budget file>
"""

import re
import sys
from collections import defaultdict

UNITS = ("core_if", "req_pipe", "tag_array", "data_ctrl", "mshr",
         "victim_buf", "snoop", "inv_queue", "fabric_if", "regs")

WORST_LISTED = 20
WIRE_ALLOWANCE = 100.0


def fail(message):
    sys.exit("unit_budgets: " + message)


# ============================================================================
# Netlist
# ============================================================================
IDENT = r"(?:\\\S+\s|[A-Za-z_][A-Za-z0-9_$]*)"


def clean(name):
    name = name.strip()
    return name[1:] if name.startswith("\\") else name


def split_modules(text):
    modules = {}
    for match in re.finditer(r"^module\s+(" + IDENT + r")\s*\((.*?)^endmodule",
                             text, re.S | re.M):
        modules[clean(match.group(1))] = match.group(2)
    return modules


def declarations(body):
    """Width and direction of every port and wire of a module"""
    signals = {}
    for match in re.finditer(r"^\s*(input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s+)?("
                             + IDENT + r")\s*;", body, re.M):
        kind, msb, lsb, name = match.groups()
        name = clean(name)
        bits = None if msb is None else (int(msb), int(lsb))
        if name in signals and kind == "wire":
            continue
        signals[name] = (kind, bits)
    return signals


def bit_names(name, bits):
    if bits is None:
        return [name]
    msb, lsb = bits
    step = -1 if msb >= lsb else 1
    return ["%s[%d]" % (name, i) for i in range(msb, lsb + step, step)]


def expand(expression, signals):
    """Bits of a connection, most significant first, None for a constant"""
    expression = expression.strip()
    if not expression:
        return []
    if expression.startswith("{"):
        if not expression.endswith("}"):
            fail("cannot parse connection " + expression)
        result = []
        for part in split_top(expression[1:-1], ","):
            result.extend(expand(part, signals))
        return result
    constant = re.fullmatch(r"(\d+)'[bhdo][0-9a-fA-FxzXZ_]+", expression)
    if constant:
        return [None] * int(constant.group(1))
    match = re.fullmatch(r"(" + IDENT + r")\s*(?:\[(\d+)(?::(\d+))?\])?", expression + " ")
    if not match:
        match = re.fullmatch(r"(" + IDENT + r")\s*(?:\[(\d+)(?::(\d+))?\])?\s*", expression + " ")
    if not match:
        fail("cannot parse connection " + expression)
    name, msb, lsb = match.groups()
    name = clean(name)
    if msb is None:
        if name not in signals:
            return [name]
        return bit_names(name, signals[name][1])
    if lsb is None:
        return ["%s[%s]" % (name, msb)]
    return bit_names(name, (int(msb), int(lsb)))


def split_top(text, separator):
    parts, depth, current = [], 0, ""
    index = 0
    while index < len(text):
        char = text[index]
        if char == "\\":
            end = re.search(r"\s", text[index:])
            stop = len(text) if end is None else index + end.start()
            current += text[index:stop] + " "
            index = stop
            continue
        if char in "({":
            depth += 1
        elif char in ")}":
            depth -= 1
        if char == separator and depth == 0:
            parts.append(current)
            current = ""
        else:
            current += char
        index += 1
    if current.strip():
        parts.append(current)
    return parts


def connections(netlist):
    """Top-level net of every bit of every unit port"""
    with open(netlist) as handle:
        text = handle.read()
    modules = split_modules(text)
    if "jl2_top" not in modules:
        fail("no module jl2_top in " + netlist)
    top = modules["jl2_top"]
    top_signals = declarations(top)
    ports = defaultdict(list)
    found = set()
    instances = r"^[ \t]*(" + IDENT + r")[ \t]*(" + IDENT + r")[ \t]*\((?!\*)(.*?)\);"
    for match in re.finditer(instances, top, re.S | re.M):
        cell, instance, body = clean(match.group(1)), clean(match.group(2)), match.group(3)
        unit = cell.split("$")[0]
        if unit[len("jl2_"):] not in UNITS or instance != "u_" + unit[len("jl2_"):]:
            continue
        unit_signals = declarations(modules[cell])
        found.add(unit)
        for connection in split_top(body, ","):
            connection = connection.strip()
            port_match = re.fullmatch(r"\.(" + IDENT + r")\s*\((.*)\)", connection, re.S)
            if not port_match:
                fail("cannot parse port connection " + connection)
            port, expression = clean(port_match.group(1)), port_match.group(2)
            if port not in unit_signals:
                fail("%s has no port %s" % (unit, port))
            direction, bits = unit_signals[port]
            port_bits = bit_names(port, bits)
            nets = expand(expression, top_signals)
            if nets and len(nets) != len(port_bits):
                fail("%s.%s: %d bits connected to %d" % (unit, port, len(nets), len(port_bits)))
            for port_bit, net in zip(port_bits, nets):
                ports[net].append((unit, port, port_bit, direction))
    missing = ["jl2_" + unit for unit in UNITS if "jl2_" + unit not in found]
    if missing:
        fail("units not kept in " + netlist + ": " + " ".join(missing))
    top_ports = {name for name, (kind, _) in top_signals.items() if kind != "wire"}
    return ports, top_ports, top_signals


# ============================================================================
# Timing
# ============================================================================
def boundary_timing(report):
    sections, section, seen = defaultdict(list), None, set()
    with open(report) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("== "):
                section = line[3:]
                seen.add(section)
            elif line and section:
                sections[section].append(line)
    if not {"clock_period", "nets", "end"} <= seen:
        fail("report %s is incomplete" % report)
    if not sections["clock_period"]:
        fail("report %s has no clock period" % report)
    period = float(sections["clock_period"][0])
    timing = {}
    for line in sections["nets"]:
        fields = line.split()
        name = fields[0].replace("\\", "")
        if fields[1] == "none":
            timing[name] = None
        else:
            timing[name] = (float(fields[1]), float(fields[2]), fields[3])
    if not timing:
        fail("report %s lists no nets" % report)
    return period, timing


# ============================================================================
# Budgets
# ============================================================================
def split_point(arrival, slack, period):
    """Point of the cycle where the port is budgeted.

    The worst path through the port is stretched to the whole period, so
    every unit along it keeps its own part of the path and gets a share of
    the slack in proportion to that part. A unit in the middle of a path
    through several units then gets its own share too. A port driven
    straight from a flop, or straight into one, still leaves its neighbour
    WIRE_ALLOWANCE ps, or half the slack where that is less, for the wire.
    """
    delay = period - slack
    if delay <= 0.0:
        fail("path of %.1f ps through a port" % delay)
    allowance = min(WIRE_ALLOWANCE, max(slack, 0.0) / 2.0)
    point = arrival * period / delay
    point = min(max(point, arrival + allowance), arrival + slack - allowance)
    return min(max(point, 0.0), period)


def budgets(ports, top_ports, timing, period):
    outputs = defaultdict(dict)
    inputs = defaultdict(dict)
    boundaries = []
    untimed = []

    # Point of every driving bit
    for net, ends in ports.items():
        if net is None or net in top_ports:
            continue
        drivers = [end for end in ends if end[3] == "output"]
        receivers = [end for end in ends if end[3] == "input"]
        if len(drivers) != 1 or not receivers or timing.get(net) is None:
            if receivers:
                untimed.append(net)
            continue
        arrival, slack, driver_pin = timing[net]
        point = round(split_point(arrival, slack, period), 1)
        boundaries.append((slack, arrival, net, drivers[0], receivers, driver_pin))
        outputs[drivers[0][0]][drivers[0][2]] = (drivers[0][1], round(period - point, 1))
        for receiver in receivers:
            inputs[receiver[0]][receiver[2]] = (receiver[1], point)
    if untimed:
        print("unit_budgets: %d unit nets with no timed path keep the fixed budgets: %s"
              % (len(untimed), " ".join(sorted(untimed))))
    return outputs, inputs, sorted(boundaries, key=lambda item: item[0])


def port_groups(bits, widths):
    """Ports of one delay, a whole bus as name[*] where every bit shares it"""
    by_bus = defaultdict(dict)
    for bit, (bus, delay) in bits.items():
        by_bus[bus][bit] = delay
    groups = defaultdict(list)
    for bus in sorted(by_bus):
        delays = by_bus[bus]
        width = widths[bus]
        if len(set(delays.values())) == 1 and len(delays) == width:
            name = bus if width == 1 and bus in delays else bus + "[*]"
            groups[next(iter(delays.values()))].append(name)
        else:
            for bit in sorted(delays, key=bit_order):
                groups[delays[bit]].append(bit)
    return groups


def bit_order(name):
    match = re.fullmatch(r"(.*)\[(\d+)\]", name)
    return (match.group(1), int(match.group(2))) if match else (name, -1)


def write_budgets(path, outputs, inputs, widths, period):
    lines = [
        "# " + "=" * 76,
        "# jl2_unit_budgets.sdc : unit port budgets, generated",
        "# " + "=" * 76,
        "# Written by syn/unit_budgets.py (make synth-budgets) from the slow-corner",
        "# timing of the layout build of jl2_top with its units kept. Do not edit.",
        "# Each list pairs a maximum delay in ps with the ports given it. The",
        "# output delay of a driving port and the input delay of the ports it",
        "# drives add up to the period of %.1f ps." % period,
    ]
    for unit in ("jl2_" + name for name in UNITS):
        for kind, table in (("input", inputs), ("output", outputs)):
            lines.append("")
            lines.append("set unit_%s_budgets(%s) {" % (kind, unit))
            groups = port_groups(table.get(unit, {}), widths[unit])
            for delay in sorted(groups):
                lines.append("  %.1f {%s}" % (delay, " ".join(groups[delay])))
            lines.append("}")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    if len(sys.argv) != 4:
        fail("usage: unit_budgets.py <netlist> <boundary report> <budget file>")
    netlist, report, budget_file = sys.argv[1:]
    ports, top_ports, _ = connections(netlist)
    period, timing = boundary_timing(report)

    widths = defaultdict(lambda: defaultdict(int))
    for ends in ports.values():
        for unit, port, _, _ in ends:
            widths[unit][port] += 1
    for net in ports:
        if net is not None and net not in top_ports and net not in timing:
            fail("net %s is not in %s" % (net, report))

    outputs, inputs, boundaries = budgets(ports, top_ports, timing, period)
    write_budgets(budget_file, outputs, inputs, widths, period)

    print("unit budgets: %d boundary bits, %d unit output bits, %d unit input bits"
          % (len(boundaries), sum(len(v) for v in outputs.values()),
             sum(len(v) for v in inputs.values())))
    print("worst boundaries (slack, arrival, driver port, output delay, "
          "receiver ports, input delay)")
    for slack, arrival, net, driver, receivers, driver_pin in boundaries[:WORST_LISTED]:
        output_delay = outputs[driver[0]][driver[2]][1]
        input_delay = round(period - output_delay, 1)
        print("%8.1f %8.1f %s.%s %.1f -> %s %.1f" % (
            slack, arrival, driver[0], driver[2], output_delay,
            " ".join("%s.%s" % (unit, bit) for unit, _, bit, _ in receivers), input_delay))
    print("budgets written to " + budget_file)


if __name__ == "__main__":
    main()
