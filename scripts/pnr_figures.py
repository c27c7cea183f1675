#!/usr/bin/env python3
"""Print the layout's sign-off figures and fail on a missing report, figure or line."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
GROUPS = ("in2reg", "reg2reg", "reg2out", "in2out", "macro")
GROUP_NAMES = {"in2reg": "input to register", "reg2reg": "register to register",
               "reg2out": "register to output", "in2out": "input to output",
               "macro": "into or out of a macro"}
PORT_GROUPS = ("in2reg", "reg2out", "in2out")
LIMITS = ("max_slew_violations", "max_capacitance_violations", "max_fanout_violations")
HOLD_LOGS = ("4_1_cts.log", "5_1_grt.log")
HOLD_INSERTED = re.compile(r"Inserted (\d+) hold buffers")
HOLD_NONE = re.compile(r"No hold violations found")
HOLD_GROUPS_SHOWN = 8
FIGURE_LINE = re.compile(r"^([A-Za-z0-9_]+) (\S+)$")
DRC_KEY = "detailedroute__route__drc_errors"
SDC_TREE_LATENCY = re.compile(r"^set tree_latency ([0-9.]+)\s*$", re.MULTILINE)
LATENCY_DRIFT_MAX_PS = 50.0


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


def read_tree_latency(path):
    """The port clock's latency that the constraints assume, in ps."""
    if not path.is_file():
        raise ReportError(f"missing constraints {path}")
    found = SDC_TREE_LATENCY.findall(path.read_text())
    if len(found) != 1:
        raise ReportError(f"{path} sets tree_latency {len(found)} times, not once")
    return float(found[0])


def read_group(figures, prefix):
    """Ends, worst slack (None where the group has no path), total negative slack and failing ends."""
    ends = number(figures, f"{prefix}_ends", int)
    worst_text = figures.get(f"{prefix}_worst_ps")
    if worst_text is None:
        raise ReportError(f"the sign-off report has no {prefix}_worst_ps")
    if worst_text == "none":
        if ends:
            raise ReportError(f"{prefix}: {ends} ends but no worst slack")
        worst = None
    else:
        worst = number(figures, f"{prefix}_worst_ps")
    return ends, worst, number(figures, f"{prefix}_tns_ps"), number(figures, f"{prefix}_failing", int)


def read_groups(figures):
    groups = {}
    for kind in ("setup", "hold"):
        for corner in CORNERS:
            for group in GROUPS:
                groups[corner, kind, group] = read_group(figures, f"{corner}_{kind}_{group}")
        for group in PORT_GROUPS:
            groups["BCport", kind, group] = read_group(figures, f"BCport_{kind}_{group}")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if groups[corner, kind, "reg2reg"][0] == 0 or groups[corner, kind, "macro"][0] == 0:
                raise ReportError(f"{corner} {kind}: no register or macro paths were found")
    return groups


def read_hold_buffers(logs):
    """Hold buffers inserted by each repair step, in the order of HOLD_LOGS."""
    inserted = []
    for name in HOLD_LOGS:
        path = logs / name
        if not path.is_file():
            raise ReportError(f"missing log {path}")
        text = path.read_text(errors="replace")
        counts = [int(value) for value in HOLD_INSERTED.findall(text)]
        if not counts and not HOLD_NONE.search(text):
            raise ReportError(f"{path} tells neither a hold buffer count nor that none was needed")
        inserted.append(sum(counts))
    return inserted


def read_hold_groups(path):
    """Hold buffers of the routed netlist, and how many go to each register group."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    total = None
    groups = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 2 or not fields[1].isdigit():
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        name, count = fields[0], int(fields[1])
        if name == "total":
            total = count
        elif name in groups:
            raise ReportError(f"{path}:{number}: {name} given twice")
        else:
            groups[name] = count
    if total is None:
        raise ReportError(f"{path} has no total")
    if sum(groups.values()) != total:
        raise ReportError(f"{path}: the groups hold {sum(groups.values())} buffers, not the total of {total}")
    return total, groups


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", required=True, type=Path, help="the flow's reports folder")
    parser.add_argument("--logs", required=True, type=Path, help="the flow's logs folder")
    parser.add_argument("--sdc", required=True, type=Path, help="the constraints the layout used")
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
        groups = read_groups(figures)
        limits = {name: number(figures, name, int) for name in LIMITS}
        tree = {name: number(figures, name) for name in (
            "clock_latency_min_ps", "clock_latency_mean_ps", "clock_latency_max_ps",
            "clock_skew_setup_ps", "clock_skew_hold_ps", "clock_latency_early_mean_ps")}
        sinks = number(figures, "clock_sinks", int)
        hold_inserted = read_hold_buffers(args.logs)
        hold_kept, hold_groups = read_hold_groups(args.reports / "6_hold_buffers.rpt")
        drc = read_drc_count(args.logs / "5_2_route.json")
        assumed_latency = read_tree_latency(args.sdc)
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
    print("Path groups             ends  worst ps  total negative ps  failing ends")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            for group in GROUPS:
                ends, worst, total, failing = groups[corner, kind, group]
                worst_text = "no path" if worst is None else f"{worst:.1f}"
                print(f"  {corner} {kind:5} {group:8} {ends:8d}  {worst_text:>8}  {total:17.1f}  {failing:12d}")
    print(f"Ports at BC with the port clock at the BC tree's mean latency "
          f"({tree['clock_latency_early_mean_ps']:.1f} ps)")
    for kind in ("setup", "hold"):
        for group in PORT_GROUPS:
            ends, worst, total, failing = groups["BCport", kind, group]
            worst_text = "no path" if worst is None else f"{worst:.1f}"
            print(f"  BC {kind:5} {group:8} {ends:8d}  {worst_text:>8}  {total:17.1f}  {failing:12d}")
    print(f"Clock tree              {sinks} sinks, latency {tree['clock_latency_min_ps']:.1f} to "
          f"{tree['clock_latency_max_ps']:.1f} ps (mean {tree['clock_latency_mean_ps']:.1f}) at the slow corner, "
          f"worst skew {tree['clock_skew_setup_ps']:.1f} ps setup, {tree['clock_skew_hold_ps']:.1f} ps hold")
    drift = tree["clock_latency_mean_ps"] - assumed_latency
    print(f"Port clock latency      {assumed_latency:.1f} ps in the constraints, {drift:+.1f} ps to the tree's mean "
          f"(at most {LATENCY_DRIFT_MAX_PS:.0f} ps either way)")
    print(f"Hold buffers inserted   {sum(hold_inserted)} ({hold_inserted[0]} after the clock tree, "
          f"{hold_inserted[1]} after global routing)")
    print(f"Hold buffers routed     {hold_kept}, by the register group of their final loads")
    shown = sorted(hold_groups.items(), key=lambda item: (-item[1], item[0]))[:HOLD_GROUPS_SHOWN]
    for name, count in shown:
        print(f"  {name:30} {count:6d}")
    others = hold_kept - sum(count for _, count in shown)
    if len(hold_groups) > len(shown):
        print(f"  {f'{len(hold_groups) - len(shown)} other groups':30} {others:6d}")
    for name, count in limits.items():
        print(f"{name.replace('_', ' ').capitalize():23} {count}")
    print(f"Router DRC violations   {drc}")
    print(f"Unrouted nets           {unrouted}")

    failures = []
    for (corner, kind), (worst, _) in slacks.items():
        if worst < 0:
            failures.append(f"negative {kind} slack at {corner}")
    for kind in ("setup", "hold"):
        for group in PORT_GROUPS:
            worst = groups["BCport", kind, group][1]
            if worst is not None and worst < 0:
                failures.append(f"negative {kind} slack at BC on {group} with the port clock at the BC tree")
    for name, count in limits.items():
        if count:
            failures.append(f"{count} {name.replace('_', ' ')}")
    if abs(drift) > LATENCY_DRIFT_MAX_PS:
        failures.append(f"the constraints' tree latency is {abs(drift):.1f} ps off the tree's mean")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    for failure in failures:
        print(f"FAIL {failure}")
    if not failures:
        print("PASS every net routed, no DRC violation, no negative slack at either corner, no limit violated")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
