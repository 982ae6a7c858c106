#!/usr/bin/env python3
"""Read the synthesis reports of each block and print the figures of make synth."""

import argparse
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


class ReportError(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{path}: missing or empty")
    return path.read_text().splitlines()


def block_figures(folder):
    figures = {"block": folder.name}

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
    read(folder, "estimate.txt")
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
    figures["units"] = units
    return figures


def short(name, width=58):
    return name if len(name) <= width else "..." + name[-(width - 3):]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--period", type=float, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("blocks", type=Path, nargs="+")
    args = parser.parse_args()

    try:
        blocks = [block_figures(folder) for folder in args.blocks]
    except ReportError as error:
        print(f"synthesis reports: {error}", file=sys.stderr)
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
            f"  estimated slack after repair {block['estimated_slack']:+.0f} ps "
            f"at {block['period']:.0f} ps",
            f"  latest path {block['latest_path'][0]} -> {block['latest_path'][1]}",
            f"  worst slack before repair {block['unrepaired_slack']:+.1f} ps, "
            f"total {block['unrepaired_tns']:.0f} ps",
            f"  self-check of the synthesis steps: {block['self_check']}",
            "  worst path into each unit, before repair (ps):",
        ]
        for unit in block["units"]:
            lines.append(f"    {unit['name']:<14} {unit['slack']:+9.1f}  "
                         f"{short(unit['start'])} -> {short(unit['end'])}")
        lines.append("")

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
