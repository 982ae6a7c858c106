#!/usr/bin/env python3
"""Read the layout reports of each block and print the figures of make pnr."""

import argparse
import json
import re
import sys
from pathlib import Path

STEPS = ("synthesis", "layout", "signoff", "equivalence")
STEP = re.compile(r"^(\w+) (\S+)$")
SLACK = re.compile(r"^slack (\w+) (setup|hold) (-?[\d.]+)$")
COUNT = re.compile(r"^(nets|unrouted) (\d+)$")
END = "end"
VIOLATION = re.compile(r"^\s*violation type:", re.IGNORECASE)
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text().splitlines()


def metrics(path, keys):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    data = json.loads(path.read_text())
    missing = [key for key in keys if key not in data]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return data


def only_folder(parent, pattern):
    found = sorted(parent.glob(pattern))
    if len(found) != 1:
        raise ReportError(f"{parent}: expected one {pattern}, found {len(found)}")
    return found[0]


def block_figures(folder):
    figures = {"block": folder.name, "failures": []}

    # Every step ran and ended with 0
    steps = {}
    for line in lines(folder / "steps.txt"):
        match = STEP.match(line)
        if not match:
            raise ReportError(f"{folder}/steps.txt: cannot read '{line}'")
        steps[match.group(1)] = match.group(2)
    for step in STEPS:
        if step not in steps:
            raise ReportError(f"{folder}: the {step} step did not run")
        if steps[step] != "0":
            figures["failures"].append(f"{step} ended with {steps[step]}")
    figures["equivalence"] = "proved" if steps["equivalence"] == "0" else "not proved"

    logs = only_folder(folder / "flow" / "logs", "*/*/base")
    reports = only_folder(folder / "flow" / "reports", "*/*/base")

    # Size
    final = metrics(logs / "6_report.json", [
        "finish__design__instance__count__stdcell",
        "finish__design__instance__count__macros",
        "finish__design__instance__area",
        "finish__design__instance__utilization",
        "finish__design__die__area",
    ])
    figures["cells"] = final["finish__design__instance__count__stdcell"]
    figures["macros"] = final["finish__design__instance__count__macros"]
    figures["area"] = final["finish__design__instance__area"]
    figures["utilization"] = final["finish__design__instance__utilization"]
    figures["die"] = final["finish__design__die__area"]

    # Router DRC, from the report and from the router's own count
    violations = sum(1 for line in lines(reports / "5_route_drc.rpt") if VIOLATION.match(line))
    route = metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    counted = route["detailedroute__route__drc_errors"]
    if counted != violations:
        raise ReportError(f"{folder}: the DRC report lists {violations} violations, "
                          f"the route metrics {counted}")
    figures["drc"] = violations

    # Corner slack and unrouted nets
    slack = {}
    counts = {}
    signoff = lines(folder / "signoff.txt")
    if not signoff or signoff[-1] != END:
        raise ReportError(f"{folder}/signoff.txt: cut off, no closing '{END}' line")
    for line in signoff[:-1]:
        if match := SLACK.match(line):
            slack[(match.group(1), match.group(2))] = float(match.group(3))
        elif match := COUNT.match(line):
            counts[match.group(1)] = int(match.group(2))
        else:
            raise ReportError(f"{folder}/signoff.txt: cannot read '{line}'")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                raise ReportError(f"{folder}/signoff.txt: no {check} slack at {corner}")
    for key in ("nets", "unrouted"):
        if key not in counts:
            raise ReportError(f"{folder}/signoff.txt: no {key} line")
    figures["slack"] = slack
    figures["unrouted"] = counts["unrouted"]

    for (corner, check), value in slack.items():
        if value < 0:
            figures["failures"].append(f"{check} slack {value:.2f} ps at {corner}")
    if figures["unrouted"]:
        figures["failures"].append(f"{figures['unrouted']} nets unrouted")
    if figures["drc"]:
        figures["failures"].append(f"{figures['drc']} DRC violations")
    return figures


def gate_figures(folder):
    steps = {}
    for line in lines(folder / "steps.txt"):
        match = STEP.match(line)
        if not match:
            raise ReportError(f"{folder}/steps.txt: cannot read '{line}'")
        steps[match.group(1)] = match.group(2)
    failures = []
    for step in ("synthesis", "reset", "test"):
        if step not in steps:
            raise ReportError(f"{folder}: the {step} step did not run")
        if steps[step] != "0":
            failures.append(f"{step} ended with {steps[step]}")
    return failures


def table(blocks):
    header = ("block", "cells", "macros", "area um2", "util", "WC setup", "WC hold",
              "BC setup", "BC hold", "DRC", "unrouted", "equivalence")
    rows = [header]
    for figures in blocks:
        slack = figures["slack"]
        rows.append((figures["block"], str(figures["cells"]), str(figures["macros"]),
                     f"{figures['area']:.0f}", f"{100 * figures['utilization']:.1f} %",
                     f"{slack[('WC', 'setup')]:.2f}", f"{slack[('WC', 'hold')]:.2f}",
                     f"{slack[('BC', 'setup')]:.2f}", f"{slack[('BC', 'hold')]:.2f}",
                     str(figures["drc"]), str(figures["unrouted"]), figures["equivalence"]))
    widths = [max(len(row[column]) for row in rows) for column in range(len(header))]
    return "\n".join("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip()
                     for row in rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("blocks", nargs="+", type=Path, help="build folders of the blocks")
    parser.add_argument("--gates", type=Path, help="build folder of the gate-level run")
    parser.add_argument("--out", type=Path, help="where the table is written")
    arguments = parser.parse_args()

    failures = []
    blocks = []
    for folder in arguments.blocks:
        try:
            figures = block_figures(folder)
        except (ReportError, json.JSONDecodeError) as error:
            failures.append(f"{folder.name}: {error}")
            continue
        blocks.append(figures)
        failures += [f"{figures['block']}: {text}" for text in figures["failures"]]
    if arguments.gates:
        try:
            failures += [f"gate level: {text}" for text in gate_figures(arguments.gates)]
        except ReportError as error:
            failures.append(f"gate level: {error}")

    text = table(blocks) + "\n\nSlack in ps at the WC and BC corners.\n"
    text += "".join(f"FAIL {line}\n" for line in failures) or "PASS\n"
    print(text, end="")
    if arguments.out:
        arguments.out.parent.mkdir(parents=True, exist_ok=True)
        arguments.out.write_text(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
