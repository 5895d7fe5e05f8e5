#!/usr/bin/env python3
"""Judge one finished layout from its reports and print one summary line."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")
# Required clock periods in ns, and the step of the report's rounding
PERIODS = {"clk": 1000.0 / 96.0, "wrck": 40.0}
PERIOD_STEP = 0.001


def read_sections(path):
    sections = {}
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        heading = re.fullmatch(r"== (.+) ==", line)
        if heading:
            current = heading.group(1)
            sections[current] = {}
            continue
        field = re.fullmatch(r"(.+?) (-?\d+(?:\.\d+)?)", line)
        if current is None or field is None:
            raise ValueError(f"{path}:{number}: line not understood: {line}")
        sections[current][field.group(1)] = float(field.group(2))
    return sections


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("reports", type=Path, help="the flow's report folder of the block")
    args = parser.parse_args()

    faults = []

    def need(section, key):
        value = sections.get(section, {}).get(key)
        if value is None:
            faults.append(f"missing '{key}' in section '{section}'")
        return value

    # The router's own violation report is written even when it is empty.
    route_drc = args.reports / "5_route_drc.rpt"
    if not route_drc.is_file():
        faults.append(f"missing {route_drc.name}")
        router_violations = None
    else:
        router_violations = sum(
            1 for line in route_drc.read_text().splitlines() if line.strip().startswith("violation type")
        )

    signoff = args.reports / "6_signoff.rpt"
    try:
        sections = read_sections(signoff)
    except (OSError, ValueError) as error:
        print(f"FAIL layout {args.top}: {error}")
        return 1

    cells = need("cells", "cells")
    macros = need("cells", "macros")
    nets = need("routing", "signal nets")
    unrouted = need("routing", "unrouted nets")
    wiring = need("wiring", "wiring faults")
    drc = need("routing", "drc violations")
    for name, value in (("unrouted nets", unrouted), ("wiring faults", wiring),
                        ("drc violations", drc), ("router violations", router_violations)):
        if value is not None and value != 0:
            faults.append(f"{name}: {value:g}")
    if not cells:
        faults.append("no cells")

    clocks = {key.split()[1]: value for key, value in sections.get("clocks", {}).items()
              if re.fullmatch(r"clock \S+ period", key)}
    for name, required in PERIODS.items():
        period = clocks.get(name)
        if period is None:
            faults.append(f"clock {name} is not defined")
        elif abs(period - required) > PERIOD_STEP / 2:
            faults.append(f"clock {name} period {period:.3f} ns, required {required:.3f} ns")

    timing = []
    for corner in CORNERS:
        section = f"timing {corner}"
        if section not in sections:
            faults.append(f"missing section '{section}'")
            continue
        figures = []
        for check in CHECKS:
            endpoints = need(section, f"{check} endpoints")
            if not endpoints:
                faults.append(f"{corner} {check}: no timed endpoint")
                continue
            worst = need(section, f"{check} worst slack")
            total = need(section, f"{check} total negative slack")
            failing = need(section, f"{check} failing endpoints")
            if None in (worst, total, failing):
                continue
            if worst < 0 or failing > 0:
                faults.append(f"{corner} {check} slack {worst:.3f} ns at {failing:g} endpoints")
            figures.append(f"{check} WNS {worst:.3f} TNS {total:.3f}")
        timing.append(f"{corner} " + ", ".join(figures))

    periods = ", ".join(f"{name} {period:.3f} ns" for name, period in clocks.items())
    def count(value):
        return "?" if value is None else f"{value:.0f}"

    summary = (f"{args.top}: {count(cells)} cells and {count(macros)} macros, "
               f"{count(nets)} nets with {count(unrouted)} unrouted, "
               f"{count(drc)} DRC violations; {periods}; " + "; ".join(timing))
    if faults:
        print(f"FAIL layout {summary}")
        for fault in faults:
            print(f"  {fault}")
        return 1
    print(f"PASS layout {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
