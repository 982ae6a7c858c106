#!/usr/bin/env python3
"""Write a Liberty timing model of a synthesized block from the port times its own run measured."""

import argparse
import re
import sys
from pathlib import Path

ESTIMATE = re.compile(r"\[FLOW-040\] \d+ cells, \d+ of them registers, area ([\d.]+);")
PORT_GROUP = re.compile(r"^Ports (\S+) (inputs|outputs): (\d+)$")
PORT_BITS = re.compile(r"^Bits (\S+) (\S+)$")
INPUT_DELAY = re.compile(r"^\s*([-\d.]+)\s+[-\d.]+\s+input delay and latency$")
# An input delay of 0 has no line of its own; the path then starts at the port at 0
PORT_START = re.compile(r"^\s*[-\d.]+\s+([-\d.]+)\s+[v^]\s.*\(port\)")
REQUIRED = re.compile(r"^\s*([-\d.]+)\s+required$")
ARRIVAL = re.compile(r"^\s*([-\d.]+)\s+arrival at \S+ \(port\)$")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (\S+)")
BIT = re.compile(r"^(\S+)\[(\d+)\]$")
NO_PATH = "no path is found"


def read_ports(path):
    groups = []
    group = None
    for line in path.read_text().splitlines():
        if m := PORT_GROUP.match(line):
            group = {"name": m.group(1), "direction": m.group(2), "width": int(m.group(3))}
            groups.append(group)
        elif group is None:
            continue
        elif m := PORT_BITS.match(line):
            group["bits"] = (m.group(1), m.group(2))
        elif line.strip() == NO_PATH:
            group["untimed"] = True
        elif (m := ENDPOINT.match(line)) and "end" not in group:
            group["end"] = m.group(1)
            group["slack"] = float(m.group(2))
        elif (m := INPUT_DELAY.match(line)) and "delay" not in group:
            group["delay"] = float(m.group(1))
        elif (m := PORT_START.match(line)) and "delay" not in group and group["direction"] == "inputs":
            group["delay"] = float(m.group(1))
        elif (m := REQUIRED.match(line)) and "required" not in group:
            group["required"] = float(m.group(1))
        elif (m := ARRIVAL.match(line)) and "arrival" not in group:
            group["arrival"] = float(m.group(1))
    for group in groups:
        if "bits" not in group:
            raise ValueError(f"{path}: {group['name']} has no Bits line")
        if group.get("untimed"):
            continue
        if "slack" not in group:
            raise ValueError(f"{path}: {group['name']} has no slack")
        if group["direction"] == "inputs" and "delay" not in group:
            raise ValueError(f"{path}: {group['name']} has no input delay")
        if group["direction"] == "outputs" and ("required" not in group or "arrival" not in group):
            raise ValueError(f"{path}: {group['name']} has no required or arrival time")
        # An input whose worst path ends at an output would need a
        # combinational arc, which this model does not write
        if group["direction"] == "inputs" and "/" not in group.get("end", "/"):
            raise ValueError(f"{path}: {group['name']} reaches the output {group['end']}")
    return groups


def scalar(name, value):
    return f'{name} (scalar) {{ values ("{value:.1f}"); }}'


def port_times(group, margin):
    """Latest input arrival or earliest output time that the block's own run supports.

    The port report is taken before repair, and repair can add up to about
    the margin to a path, so only slack beyond the margin is given away. The
    budget the block met after repair (its input delay, or its output's
    required time) always holds.
    """
    if group["direction"] == "inputs":
        return group["delay"] + max(0.0, group["slack"] - margin)
    return min(group["required"], group["arrival"] + margin)


def pin_times(group, margin, wire):
    """Port time as seen across the route: an output arrives the route's share
    later and an input must leave that much earlier."""
    if group["direction"] == "inputs":
        return port_times(group, margin) - wire
    return port_times(group, margin) + wire


def pin_text(group, period, margin, wire, indent):
    lines = [f"direction : {'input' if group['direction'] == 'inputs' else 'output'};"]
    if group["direction"] == "inputs":
        lines.append("capacitance : 0.6;")
        if not group.get("untimed"):
            setup = period - pin_times(group, margin, wire)
            lines += [
                "timing () {",
                '  related_pin : "clk_i";',
                "  timing_type : setup_rising;",
                "  " + scalar("rise_constraint", setup),
                "  " + scalar("fall_constraint", setup),
                "}",
            ]
    elif not group.get("untimed"):
        ready = pin_times(group, margin, wire)
        lines += [
            "timing () {",
            '  related_pin : "clk_i";',
            "  timing_type : rising_edge;",
            "  " + scalar("cell_rise", ready),
            "  " + scalar("cell_fall", ready),
            "  " + scalar("rise_transition", 20.0),
            "  " + scalar("fall_transition", 20.0),
            "}",
        ]
    return [indent + line for line in lines]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cell", required=True)
    parser.add_argument("--period", type=float, required=True)
    parser.add_argument("--log", type=Path, required=True)
    parser.add_argument("--ports", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--margin", type=float, required=True,
                        help="ps that repair may add to a port path after the port report")
    parser.add_argument("--wire", type=float, default=0.0,
                        help="ps of route between blocks, added at each port of --wire-ports")
    parser.add_argument("--wire-ports", default="",
                        help="names of the ports that cross to another block, spaced")
    parser.add_argument("--table", type=Path,
                        help="also write each port's figure and budget as a text table")
    args = parser.parse_args()
    wire_ports = set(args.wire_ports.split())

    try:
        groups = read_ports(args.ports)
        unknown = wire_ports - {g["name"] for g in groups}
        if unknown:
            raise ValueError(f"{args.ports}: no port {' '.join(sorted(unknown))}")
        areas = [float(m.group(1)) for m in map(ESTIMATE.search, args.log.read_text().splitlines()) if m]
        if not areas:
            raise ValueError(f"{args.log}: no FLOW-040 line")
    except (OSError, ValueError) as error:
        print(f"block model: {error}", file=sys.stderr)
        return 1

    widths = sorted({g["width"] for g in groups if BIT.match(g["bits"][0])})
    text = [
        f"library ({args.cell}_model) {{",
        "  delay_model : table_lookup;",
        '  time_unit : "1ps";',
        '  voltage_unit : "1V";',
        '  current_unit : "1mA";',
        '  pulling_resistance_unit : "1kohm";',
        '  leakage_power_unit : "1nW";',
        "  capacitive_load_unit (1, ff);",
        "  nom_process : 1;",
        "  nom_voltage : 0.63;",
        "  nom_temperature : 100;",
    ]
    for width in widths:
        text += [
            f"  type (bus_{width}) {{",
            "    base_type : array;",
            "    data_type : bit;",
            f"    bit_width : {width};",
            f"    bit_from : {width - 1};",
            "    bit_to : 0;",
            "    downto : true;",
            "  }",
        ]
    text += [
        f"  cell ({args.cell}) {{",
        f"    area : {areas[-1]:.1f};",
        "    dont_touch : true;",
        "    pin (clk_i) {",
        "      direction : input;",
        "      clock : true;",
        "      capacitance : 1.0;",
        "    }",
        "    pin (rst_ni) {",
        "      direction : input;",
        "      capacitance : 1.0;",
        "    }",
    ]
    for group in groups:
        first = BIT.match(group["bits"][0])
        if first:
            if int(first.group(2)) != group["width"] - 1 and int(first.group(2)) != 0:
                print(f"block model: {group['name']} is not numbered from 0", file=sys.stderr)
                return 1
            text.append(f"    bus ({group['name']}) {{")
            text.append(f"      bus_type : bus_{group['width']};")
        else:
            text.append(f"    pin ({group['name']}) {{")
        wire = args.wire if group["name"] in wire_ports else 0.0
        text += pin_text(group, args.period, args.margin, wire, "      ")
        text.append("    }")
    text += ["  }", "}"]
    args.out.write_text("\n".join(text) + "\n")

    if args.table:
        rows = [f"{'port':<24} {'direction':<9} {'budget':>7} {'slice':>7} {'route':>7} {'model':>7}"]
        for group in groups:
            if group.get("untimed"):
                rows.append(f"{group['name']:<24} {group['direction']:<9} "
                            f"{'none':>7} {'none':>7} {'none':>7} {'none':>7}")
                continue
            budget = group["delay"] if group["direction"] == "inputs" else group["required"]
            wire = args.wire if group["name"] in wire_ports else 0.0
            rows.append(f"{group['name']:<24} {group['direction']:<9} {budget:7.0f} "
                        f"{port_times(group, args.margin):7.0f} {wire:7.0f} "
                        f"{pin_times(group, args.margin, wire):7.0f}")
        args.table.write_text("\n".join(rows) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
