#!/usr/bin/env python3
"""Print the layout's sign-off figures and fail on a missing report, figure or line."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURE_LINE = re.compile(r"^([A-Za-z0-9_]+) (\S+)$")
DRC_KEY = "detailedroute__route__drc_errors"


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        match = FIGURE_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        name, value = match.groups()
        if name in figures:
            raise ReportError(f"{path}:{number}: {name} given twice")
        figures[name] = value
    return figures


def number(figures, name, kind=float):
    if name not in figures:
        raise ReportError(f"the sign-off report has no {name}")
    try:
        return kind(figures[name])
    except ValueError as error:
        raise ReportError(f"{name}: cannot read '{figures[name]}'") from error


def read_drc_count(path):
    if not path.is_file():
        raise ReportError(f"missing route metrics {path}")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    if DRC_KEY not in metrics:
        raise ReportError(f"{path} has no {DRC_KEY}")
    value = metrics[DRC_KEY]
    if not isinstance(value, int) or value < 0:
        raise ReportError(f"{path}: {DRC_KEY} is '{value}'")
    return value


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", required=True, type=Path, help="the flow's reports folder")
    parser.add_argument("--logs", required=True, type=Path, help="the flow's logs folder")
    args = parser.parse_args()

    try:
        figures = read_signoff(args.reports / "6_signoff.rpt")
        period = number(figures, "period_ps")
        cells = number(figures, "cells", int)
        macros = number(figures, "macros", int)
        area = number(figures, "cell_area_um2")
        core = number(figures, "core_area_um2")
        utilization = number(figures, "utilization_percent")
        die = figures.get("die_um")
        if die is None or not re.fullmatch(r"[0-9.]+x[0-9.]+", die):
            raise ReportError("the sign-off report has no readable die_um")
        slacks = {}
        for corner in CORNERS:
            for kind in ("setup", "hold"):
                slacks[corner, kind] = (
                    number(figures, f"{corner}_{kind}_worst_ps"),
                    number(figures, f"{corner}_{kind}_tns_ps"),
                )
        unrouted = number(figures, "unrouted_nets", int)
        drc = read_drc_count(args.logs / "5_2_route.json")
    except ReportError as error:
        print(f"pnr figures: {error}", file=sys.stderr)
        return 1

    print(f"Clock period            {period:.0f} ps")
    print(f"Cells                   {cells} and {macros} macros")
    print(f"Area                    {area:.1f} um2 of {core:.1f} um2 core, die {die} um")
    print(f"Utilization             {utilization:.1f}%")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            worst, total = slacks[corner, kind]
            print(f"{corner} {kind:5}                {worst:.1f} ps worst, {total:.1f} ps total negative")
    print(f"Router DRC violations   {drc}")
    print(f"Unrouted nets           {unrouted}")

    failures = []
    for (corner, kind), (worst, _) in slacks.items():
        if worst < 0:
            failures.append(f"negative {kind} slack at {corner}")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    for failure in failures:
        print(f"FAIL {failure}")
    if not failures:
        print("PASS every net routed, no DRC violation, no negative slack at either corner")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
