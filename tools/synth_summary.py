#!/usr/bin/env python3
"""Read the synthesis reports of each block and print the figures of make synth."""

import argparse
import fnmatch
import re
import sys
from pathlib import Path

ESTIMATE = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of ([\d.]+) ps is (met with|missed by) ([\d.]+) ps")
SELF_CHECK = re.compile(r"\[PROOF-001\] self-check: (\S+?)[,:]")
LATEST = re.compile(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?)[,;]")
RESULT = re.compile(r"^(cells|registers|area|worst slack|total negative slack) (\S+)$")
UNIT = re.compile(r"^Unit (\S+) \((\S+)\): (\d+) cells$")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (\S+)")
STARTPOINT = re.compile(r"^Startpoint (\S+),")
MACRO = re.compile(r"^\s*(\d+)\s+([\d.]+)\s+(fake\S+)$")
EXIT = re.compile(r"^exit (\d+)$")
ESTIMATE_MODULE = re.compile(r"^Module (\S+): period ")
ESTIMATE_PATH = re.compile(r"^Path from (\S+) to (\S+): starts at .*, slack ([-\d.]+)$")
BIT = re.compile(r"\[\d+\]$")
PORT_GROUP = re.compile(r"^Ports (\S+) (inputs|outputs): (\d+)$")
CROSSING = re.compile(r"^Crossing (\S+) \((\S+)\): (\d+) (?:nets|pins)$")
INPUT_DELAY = re.compile(r"^\s*([-\d.]+)\s+[-\d.]+\s+input delay and latency$")
# An input delay of 0 has no line of its own; the path then starts at the port at 0
PORT_START = re.compile(r"^\s*[-\d.]+\s+([-\d.]+)\s+[v^]\s.*\(port\)")
PORT_BITS = re.compile(r"^Bits (\S+) (\S+)$")
NO_PATH = "no path is found"
PORT_ARRIVAL = re.compile(r"^\s*([-\d.]+)\s+arrival at \S+ \(port\)$")


class ReportError(Exception):
    pass


def read(folder, name, allow_empty=False):
    path = folder / name
    if not path.is_file() or (path.stat().st_size == 0 and not allow_empty):
        raise ReportError(f"{path}: missing or empty")
    return path.read_text().splitlines()


def setup_margin(folder):
    """The run's setup margin on paths from clk to clk, and the ports timed on clk_registers."""
    margin = None
    inner = []
    for line in read(folder, "setup_margin.txt"):
        word, _, value = line.partition(" ")
        if word == "margin":
            margin = float(value)
        elif word == "inner":
            inner.append(value)
        elif line.strip():
            raise ReportError(f"{folder}/setup_margin.txt: cannot read '{line}'")
    if margin is None:
        raise ReportError(f"{folder}/setup_margin.txt: no margin line")

    def at_inner_port(name):
        return "/" not in name and any(fnmatch.fnmatchcase(BIT.sub("", name), pattern)
                                       for pattern in inner)

    # The margin was on a path unless one end is a port between blocks
    def back(slack, start, end):
        return slack if at_inner_port(start) or at_inner_port(end) else slack + margin

    return margin, at_inner_port, back


def block_figures(folder, top):
    figures = {"block": folder.name}
    margin, at_inner_port, back = setup_margin(folder)
    figures["margin"] = margin

    log = read(folder, "synth.log")
    for line in log:
        if m := EXIT.match(line):
            figures["exit"] = int(m.group(1))
        if m := ESTIMATE.search(line):
            figures["cells"] = int(m.group(1))
            figures["registers"] = int(m.group(2))
            figures["area"] = float(m.group(3))
            figures["period"] = float(m.group(4))
            sign = 1 if m.group(5) == "met with" else -1
            figures["estimated_slack"] = sign * float(m.group(6))
        if m := SELF_CHECK.search(line):
            figures["self_check"] = m.group(1)
        if m := LATEST.search(line):
            figures["latest_path"] = (m.group(1), m.group(2))
    if figures.get("exit") != 0:
        raise ReportError(f"{folder}: synthesis ended with {figures.get('exit', 'no exit code')}")
    for key in ("estimated_slack", "self_check", "latest_path"):
        if key not in figures:
            raise ReportError(f"{folder}/synth.log: no {key.replace('_', ' ')} line")

    results = {}
    for line in read(folder, "results.txt"):
        if m := RESULT.match(line):
            results[m.group(1)] = m.group(2)
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        if key not in results:
            raise ReportError(f"{folder}/results.txt: no {key} line")
    figures["unrepaired_slack"] = float(results["worst slack"])
    figures["unrepaired_tns"] = float(results["total negative slack"])

    macros = {}
    for line in read(folder, "cells.txt"):
        if m := MACRO.match(line):
            macros[m.group(3)] = macros.get(m.group(3), 0) + int(m.group(1))
    figures["macros"] = macros

    read(folder, "memories.txt")

    # The note rounds to whole ps; a listed path of the estimate can be a
    # fraction under zero where the note says met, and the lower one counts.
    # Modules built apart get sections of their own after the top's.
    # Every slack gets the run's setup margin back where the path had it, so
    # that the figures are those at the period itself.
    listed = []
    top_listed = []
    module = None
    for line in read(folder, "estimate.txt"):
        if m := ESTIMATE_MODULE.match(line):
            module = m.group(1)
        elif m := ESTIMATE_PATH.match(line):
            path = (back(float(m.group(3)), m.group(1), m.group(2)), m.group(1), m.group(2))
            listed.append(path)
            if module == top:
                top_listed.append(path)
    if not listed:
        raise ReportError(f"{folder}/estimate.txt: no path")
    if not top_listed:
        raise ReportError(f"{folder}/estimate.txt: no path of the top module {top}")
    noted = (back(figures["estimated_slack"], *figures["latest_path"]), *figures["latest_path"])
    latest = min(listed + [noted])
    figures["estimated_slack"] = latest[0]
    figures["latest_path"] = latest[1:]
    read(folder, "paths.txt")
    read(folder, "netlist.v")

    units = []
    unit = None
    for line in read(folder, "units.txt"):
        if m := UNIT.match(line):
            unit = {"name": m.group(1), "pattern": m.group(2), "cells": int(m.group(3))}
            units.append(unit)
        elif unit is not None and (m := ENDPOINT.match(line)) and "end" not in unit:
            unit["end"] = m.group(1)
            unit["slack"] = float(m.group(2))
        elif unit is not None and (m := STARTPOINT.match(line)) and "start" not in unit:
            unit["start"] = m.group(1)
    if not units:
        raise ReportError(f"{folder}/units.txt: no unit")
    for unit in units:
        if unit["cells"] == 0 or "slack" not in unit or "start" not in unit:
            raise ReportError(f"{folder}/units.txt: unit {unit['name']} has no timed path")
        unit["slack"] = back(unit["slack"], unit["start"], unit["end"])
    figures["units"] = units
    figures["ports"] = port_figures(folder, margin, at_inner_port)

    # Paths between registers: the estimate lists the latest paths of each
    # kind, and those of the top module with neither end at a port of the
    # run are internal. A path of a module built apart may end at that
    # module's port, so it does not count. The latest path of the note is
    # timed over the whole design and can lie between registers where no
    # listed path does.
    ports = {group["pattern"] for group in figures["ports"]} | {"clk_i", "rst_ni"}
    candidates = top_listed + [noted]
    internal = [path for path in candidates
                if BIT.sub("", path[1]) not in ports and BIT.sub("", path[2]) not in ports]
    figures["internal"] = min(internal) if internal else None
    figures["crossings"] = crossing_paths(folder)
    for crossing in figures["crossings"]:
        crossing["slack"] = back(crossing["slack"], crossing["start"], crossing["end"])
    return figures


def port_figures(folder, margin, at_inner_port):
    """Worst path of each port group: what an input may arrive at, or when an output is ready."""
    groups = []
    group = None
    for line in read(folder, "ports.txt"):
        if m := PORT_GROUP.match(line):
            group = {"pattern": m.group(1), "direction": m.group(2), "ports": int(m.group(3))}
            groups.append(group)
        elif group is None:
            continue
        elif (m := PORT_BITS.match(line)) and "bits" not in group:
            group["bits"] = (m.group(1), m.group(2))
        elif line.strip() == NO_PATH and "slack" not in group:
            group["untimed"] = True
        elif (m := ENDPOINT.match(line)) and "slack" not in group:
            group["end"] = m.group(1)
            group["slack"] = float(m.group(2))
        elif (m := STARTPOINT.match(line)) and "start" not in group:
            group["start"] = m.group(1)
        elif (m := INPUT_DELAY.match(line)) and "delay" not in group:
            group["delay"] = float(m.group(1))
        elif (m := PORT_START.match(line)) and "delay" not in group and group["direction"] == "inputs":
            group["delay"] = float(m.group(1))
        elif (m := PORT_ARRIVAL.match(line)) and "arrival" not in group:
            group["arrival"] = float(m.group(1))
    for group in groups:
        if group["ports"] == 0:
            continue
        name = f"{group['pattern']} {group['direction']}"
        if "bits" not in group:
            raise ReportError(f"{folder}/ports.txt: {name} has no Bits line")
        if group.get("untimed") and "slack" not in group:
            group["figure"] = None
            continue
        if "slack" not in group or "start" not in group:
            raise ReportError(f"{folder}/ports.txt: {name} has no timed path")
        if not at_inner_port(group["bits"][0]):
            group["slack"] += margin
        if group["direction"] == "inputs":
            if "delay" not in group:
                raise ReportError(f"{folder}/ports.txt: {name} has no input delay line")
            group["figure"] = group["delay"] + group["slack"]
        else:
            if "arrival" not in group:
                raise ReportError(f"{folder}/ports.txt: {name} has no arrival at a port")
            group["figure"] = group["arrival"]
    return [g for g in groups if g["ports"] > 0]


def crossing_paths(folder):
    """Worst path through each set of border pins named for a kept hierarchy."""
    crossings = []
    crossing = None
    for line in read(folder, "crossings.txt", allow_empty=True):
        if m := CROSSING.match(line):
            crossing = {"name": m.group(1), "pattern": m.group(2), "nets": int(m.group(3))}
            crossings.append(crossing)
        elif crossing is not None and (m := ENDPOINT.match(line)) and "slack" not in crossing:
            crossing["end"] = m.group(1)
            crossing["slack"] = float(m.group(2))
        elif crossing is not None and (m := STARTPOINT.match(line)) and "start" not in crossing:
            crossing["start"] = m.group(1)
    for crossing in crossings:
        if crossing["nets"] == 0 or "slack" not in crossing or "start" not in crossing:
            raise ReportError(f"{folder}/crossings.txt: {crossing['name']} has no timed path")
    return crossings


def internal_line(path):
    if path is None:
        return "  internal slack after repair: no path between registers listed"
    slack, start, end = path
    return f"  internal slack after repair {slack:+.1f} ps, {start} -> {end}"


def short(name, width=58):
    return name if len(name) <= width else "..." + name[-(width - 3):]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--period", type=float, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--boxes", action="append", default=[],
                        help="HOLDER:BLOCK:COUNT, a run that holds COUNT black boxes of BLOCK")
    parser.add_argument("--internal-target", action="append", default=[],
                        help="BLOCK=PS, the internal slack that BLOCK should keep; reported, "
                             "never a failure")
    parser.add_argument("--top", action="append", default=[],
                        help="BLOCK=MODULE, the top module of each run")
    parser.add_argument("blocks", type=Path, nargs="+")
    args = parser.parse_args()

    targets = {}
    for target in args.internal_target:
        try:
            name, value = target.split("=")
            targets[name] = float(value)
        except ValueError:
            print(f"synthesis reports: --internal-target {target} is not BLOCK=PS", file=sys.stderr)
            return 1

    tops = dict(top.split("=", 1) for top in args.top if "=" in top)
    for folder in args.blocks:
        if folder.name not in tops:
            print(f"synthesis reports: no --top names the top module of {folder.name}",
                  file=sys.stderr)
            return 1

    try:
        blocks = [block_figures(folder, tops[folder.name]) for folder in args.blocks]
    except ReportError as error:
        print(f"synthesis reports: {error}", file=sys.stderr)
        return 1

    by_name = {b["block"]: b for b in blocks}
    for name in targets:
        if name not in by_name:
            print(f"synthesis reports: an internal target names {name}, which is no run of "
                  f"this summary", file=sys.stderr)
            return 1
        if by_name[name]["internal"] is None:
            print(f"synthesis reports: {name}/estimate.txt lists no path between registers, "
                  f"so its internal target cannot be checked", file=sys.stderr)
            return 1

    lines = []
    for block in blocks:
        if block["period"] != args.period:
            print(f"synthesis reports: {block['block']} was timed at {block['period']} ps, "
                  f"not {args.period}", file=sys.stderr)
            return 1
        macros = ", ".join(f"{count} {name}" for name, count in sorted(block["macros"].items()))
        lines += [
            f"Block {block['block']}",
            f"  cells {block['cells']}, registers {block['registers']}, "
            f"area {block['area']:.1f} um2",
            f"  macros {macros or 'none'}",
            f"  estimated slack after repair {block['estimated_slack']:+.1f} ps "
            f"at {block['period']:.0f} ps",
            f"  latest path {block['latest_path'][0]} -> {block['latest_path'][1]}",
            *([f"  setup margin {block['margin']:.0f} ps from clk to clk in synthesis, "
               f"added back to every slack but the one before repair"]
              if block["margin"] else []),
            internal_line(block["internal"]),
            f"  worst slack before repair {block['unrepaired_slack']:+.1f} ps, "
            f"total {block['unrepaired_tns']:.0f} ps"
            + (" (with the setup margin in)" if block["margin"] else ""),
            f"  self-check of the synthesis steps: {block['self_check']}",
            "  worst path into each unit, before repair (ps):",
        ]
        for unit in block["units"]:
            lines.append(f"    {unit['name']:<14} {unit['slack']:+9.1f}  "
                         f"{short(unit['start'])} -> {short(unit['end'])}")
        if block["ports"]:
            lines.append("  ports, worst path before repair (ps): inputs are due by,"
                         " outputs ready at")
            for group in block["ports"]:
                if group["figure"] is None:
                    lines.append(f"    {group['pattern']:<22} {group['direction']:<7} no path")
                else:
                    lines.append(f"    {group['pattern']:<22} {group['direction']:<7} "
                                 f"{group['figure']:7.0f}  slack {group['slack']:+8.1f}")
        if block["crossings"]:
            lines.append("  paths between blocks, before repair (ps):")
            for crossing in block["crossings"]:
                lines.append(f"    {crossing['name']:<18} {crossing['slack']:+9.1f}  "
                             f"{short(crossing['start'])} -> {short(crossing['end'])}")
        lines.append("")

    for boxes in args.boxes:
        try:
            holder, boxed, count = boxes.split(":")
            holder, boxed, count = by_name[holder], by_name[boxed], int(count)
        except (ValueError, KeyError):
            print(f"synthesis reports: --boxes {boxes} names no run of this summary", file=sys.stderr)
            return 1
        macros = dict(holder["macros"])
        for name, number in boxed["macros"].items():
            macros[name] = macros.get(name, 0) + count * number
        worst = min(holder["estimated_slack"], boxed["estimated_slack"])
        lines += [
            f"Whole {holder['block']}: the {holder['block']} run with {count} {boxed['block']} runs"
            f" in its boxes",
            f"  cells {holder['cells'] - count + count * boxed['cells']}, registers "
            f"{holder['registers'] + count * boxed['registers']}, area "
            f"{holder['area']:.1f} um2 (the boxes count with the {boxed['block']}'s own area)",
            f"  macros {', '.join(f'{n} {name}' for name, n in sorted(macros.items())) or 'none'}",
            f"  estimated slack after repair {worst:+.1f} ps at {args.period:.0f} ps",
            "",
        ]

    # Internal targets leave room for what layout adds. They are reported
    # and never fail the run, since the clock itself is the pass mark.
    for name, target in targets.items():
        slack = by_name[name]["internal"][0]
        verdict = "met" if slack >= target else f"missed by {target - slack:.1f} ps"
        lines.append(f"Internal slack target of {name}: {target:+.0f} ps, {verdict} "
                     f"({slack:+.1f} ps)")

    missed = [b["block"] for b in blocks if b["estimated_slack"] < 0]
    if missed:
        lines.append(f"Timing missed at {args.period:.0f} ps in: {', '.join(missed)}")
    else:
        lines.append(f"Timing met at {args.period:.0f} ps by the estimate in every block")

    text = "\n".join(lines) + "\n"
    args.out.write_text(text)
    print(text, end="")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
