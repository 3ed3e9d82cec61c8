#!/usr/bin/env python3
"""Sign-off checks of a routed build: routing, design rules, port delays and slack."""

import argparse
import os
import re
import sys

PORT_DELAY = re.compile(r"^set_(input|output)_delay\s.*?(?:-(min|max)\s.*)?"
                        r"\[get_ports (?:\{([^}]+)\}|(\S+))\]\s*$")
SLACK_LINE = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)\s*$", re.M)


def read(path):
    with open(path, errors="replace") as handle:
        return handle.read()


def worst_slack(path):
    """Worst slack of a report_checks report, None where no path reaches the clock."""
    text = read(path)
    slacks = [float(value) for value, _ in SLACK_LINE.findall(text)]
    if slacks:
        return min(slacks)
    if re.search(r"^No paths found\.?\s*$", text, re.M):
        return None
    raise ValueError(f"{path}: neither a slack nor 'No paths found'")


def drc_count(path):
    """Violations in a report of the router's design rule check."""
    text = read(path)
    return len(re.findall(r"^\s*violation type:", text, re.M))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--signoff", required=True, help="folder of report.tcl's output")
    parser.add_argument("--route-drc", required=True, help="the router's report after routing")
    parser.add_argument("--corners", required=True)
    parser.add_argument("--clocks", required=True)
    parser.add_argument("--crossings", required=True, help="bounded clock pairs, as launch:capture")
    parser.add_argument("--summary", required=True, help="file that the figures are written to")
    options = parser.parse_args()

    failures = []
    figures = []

    # Figures of the final design
    signoff_path = os.path.join(options.signoff, "signoff.txt")
    try:
        signoff = read(signoff_path)
    except OSError as error:
        print(f"check: {error}")
        return 1
    values = dict(re.findall(r"^(cells|cell_area|unrouted) (\S+)$", signoff, re.M))
    for key in ("cells", "cell_area", "unrouted"):
        if key not in values:
            failures.append(f"{signoff_path} has no {key} line")
    if "cells" in values:
        figures.append(f"cells {values['cells']}")
    if "cell_area" in values:
        figures.append(f"cell area {float(values['cell_area']):,.0f} um2")
    die = re.search(r"^die (\S+) (\S+)$", signoff, re.M)
    if die:
        figures.append(f"die {float(die.group(1)):.0f} x {float(die.group(2)):.0f} um")
    else:
        failures.append(f"{signoff_path} has no die line")

    # Routing
    if "unrouted" in values:
        figures.append(f"unrouted nets {values['unrouted']}")
        if values["unrouted"] != "0":
            failures.append(f"{values['unrouted']} nets are not routed")

    # Design rules, as the router reported them and as checked on the final design
    for label, path in (("router", options.route_drc),
                        ("final", os.path.join(options.signoff, "drc.rpt"))):
        try:
            count = drc_count(path)
        except OSError as error:
            failures.append(f"{label} design rule report: {error}")
            continue
        figures.append(f"DRC violations ({label}) {count}")
        if count:
            failures.append(f"{count} design rule violations in {path}")

    # Port delays and unconstrained ends
    try:
        setup_text = read(os.path.join(options.signoff, "check_setup.txt"))
        gaps = [line for line in setup_text.splitlines()
                if re.search(r"^Warning|no (input|output) delay|unconstrained", line, re.I)]
        figures.append(f"constraint gaps {len(gaps)}")
        if gaps:
            failures.append("constraint gaps: " + "; ".join(gaps[:5]))
    except OSError as error:
        failures.append(f"port constraint report: {error}")

    # Early and late delay on every port that has one
    sdc_path = os.path.join(options.signoff, "constraints.sdc")
    try:
        kinds = {}
        for line in read(sdc_path).replace("\\\n", " ").splitlines():
            match = PORT_DELAY.match(line)
            if match:
                sides = {match.group(2)} if match.group(2) else {"min", "max"}
                kinds.setdefault(match.group(3) or match.group(4), set()).update(sides)
        one_sided = sorted(port for port, sides in kinds.items() if len(sides) < 2)
        figures.append(f"ports with an early and a late delay {len(kinds) - len(one_sided)} "
                       f"of {len(kinds)}")
        if not kinds:
            failures.append(f"{sdc_path} sets no port delay")
        if one_sided:
            failures.append("ports with one delay only: " + ", ".join(one_sided[:5]))
    except OSError as error:
        failures.append(f"written constraints: {error}")

    # Slack at every corner for every clock, its port paths and the crossings
    def slack_line(title, label, names, kind, corner, where=""):
        parts = []
        for name in names:
            path = os.path.join(options.signoff, f"{kind}_{corner}_{name}.txt")
            shown = name.replace("_", " to ") if kind == "crossing" else name.split("_")[0]
            try:
                slack = worst_slack(path)
            except (OSError, ValueError) as error:
                failures.append(str(error))
                parts.append(f"{shown} unread")
                continue
            if slack is None:
                failures.append(f"no {label} path of {shown} at the {corner} corner")
                parts.append(f"{shown} no path")
                continue
            parts.append(f"{shown} {slack:+.3f}")
            if slack < 0:
                failures.append(f"{label} slack {slack:+.3f} ns of {shown} at the {corner} corner")
        figures.append(f"{title} {corner}{where}, ns: " + ", ".join(parts))

    clocks = options.clocks.split()
    crossings = [pair.replace(":", "_") for pair in options.crossings.split()]
    for corner in options.corners.split():
        for kind in ("setup", "hold"):
            slack_line(f"worst {kind} slack", kind, clocks, kind, corner)
            slack_line(f"worst {kind} slack", f"{kind} input",
                       [f"{clock}_in" for clock in clocks], kind, corner, ", inputs to registers")
            slack_line(f"worst {kind} slack", f"{kind} output",
                       [f"{clock}_out" for clock in clocks], kind, corner, ", registers to outputs")
        slack_line("worst crossing bound slack", "crossing", crossings, "crossing", corner)
    slack_line("worst hold slack", "hold memory pin", ["clk_mem"], "hold", "slow",
               ", memory pins against the macros' slow-corner hold")

    with open(options.summary, "a") as handle:
        for line in figures:
            handle.write(line + "\n")
    for line in figures:
        print(f"check: {line}")
    for line in failures:
        print(f"check: FAIL {line}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
