#!/usr/bin/env python3
"""Summarize layout runs of the OpenROAD flow, with the power-grid check."""

import json
import math
import re
import sys
from pathlib import Path

FLOW_PATH = "asap7/ptr/base"
CORNERS = ("WC", "BC")
SUPPLY_NETS = ("VDD", "VSS")
CLOCK_PERIOD_PS = 2560.0
COUNTS = ("unrouted_nets", "open_pins", "unconstrained_ports", "unconstrained_endpoints")
LISTED_INSTANCES = 4

# OpenSTA gives a corner with no timed path a worst slack of 1e30 s, which
# the report prints as about 1e42 ps
UNTIMED_SLACK_PS = 1e30


class ReportError(Exception):
    pass


def metric(path, key):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    metrics = json.loads(path.read_text())
    if not isinstance(metrics, dict) or key not in metrics:
        raise ReportError(f"no {key} in {path}")
    value = metrics[key]
    if isinstance(value, bool) or not isinstance(value, (int, float)):
        raise ReportError(f"{key} in {path} is not a number: {value!r}")
    return value


def corner_figures(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    figures = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(\w+) (setup|hold) worst_slack (\S+) tns (\S+)", line)
        if match:
            corner, check, worst, total = match.groups()
            worst, total = float(worst), float(total)
            if not abs(worst) < UNTIMED_SLACK_PS or math.isnan(total):
                raise ReportError(f"no timed {corner} {check} path in {path}: {line!r}")
            figures[(corner, check)] = (worst, total)
            continue
        match = re.fullmatch(r"(\w+) (\d+)", line)
        if match and match.group(1) in COUNTS:
            figures[match.group(1)] = int(match.group(2))
            continue
        match = re.fullmatch(r"clock_period_ps (\S+)", line)
        if match:
            if "clock_period_ps" in figures:
                raise ReportError(f"more than one clock in {path}")
            figures["clock_period_ps"] = float(match.group(1))
            continue
        raise ReportError(f"unparsed line in {path}: {line!r}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in figures:
                raise ReportError(f"no {corner} {check} slack in {path}")
    for key in COUNTS + ("clock_period_ps",):
        if key not in figures:
            raise ReportError(f"no {key} line in {path}")
    return figures


def negative(slack):
    # Count -0.0 as negative, because the report rounds slack to 0.1 ps
    return math.copysign(1.0, slack) < 0


def error_file_instances(path):
    if not path.is_file():
        return []
    return re.findall(r"srcs: inst:(\S+)", path.read_text(errors="replace"))


def power_grid(logs, reports):
    """Result of the final report's power-grid check per supply net."""
    # A net whose check never ran counts as not found
    results = {}
    log = logs / "6_report.log"
    if log.is_file():
        unconnected = []
        for line in log.read_text(errors="replace").splitlines():
            match = re.search(r"\[WARNING PSM-0039\] Unconnected instance (\S+) at", line)
            if match:
                unconnected.append(match.group(1))
                continue
            match = re.search(r"\[INFO PSM-0040\] All shapes on net (\S+) are connected", line)
            if match:
                results[match.group(1)] = ("passed", [])
                unconnected = []
                continue
            match = re.search(r"\[ERROR PSM-0069\] Check connectivity failed on (\S+?)\.?$", line)
            if match:
                net = match.group(1)
                listed = error_file_instances(reports / f"{net}.rpt") or unconnected
                results[net] = ("failed", listed)
                unconnected = []
    return {net: results.get(net, ("not found", [])) for net in SUPPLY_NETS}


def grid_summary(results):
    parts = []
    for net, (status, instances) in results.items():
        text = f"{net} {status}"
        if instances:
            shown = ", ".join(instances[:LISTED_INSTANCES])
            more = len(instances) - LISTED_INSTANCES
            text += f", {len(instances)} unconnected: {shown}" + (f" and {more} more" if more > 0 else "")
        parts.append(text)
    return "; ".join(parts)


def summarize(run):
    logs = run / "logs" / FLOW_PATH
    reports = run / "reports" / FLOW_PATH
    final = logs / "6_report.json"
    row = {
        "run": run.name,
        "cells": int(metric(final, "finish__design__instance__count__stdcell")),
        "area": float(metric(final, "finish__design__instance__area")),
        "macros": int(metric(final, "finish__design__instance__count__macros")),
        "drc": int(metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")),
    }
    figures = corner_figures(reports / "6_corners.rpt")
    for key in COUNTS + ("clock_period_ps",):
        row[key] = figures[key]
    for corner in CORNERS:
        for check in ("setup", "hold"):
            row[(corner, check)] = figures[(corner, check)]
    return row


def grid_of(run):
    return power_grid(run / "logs" / FLOW_PATH, run / "reports" / FLOW_PATH)


def main():
    runs = [Path(arg) for arg in sys.argv[1:]]
    if not runs:
        print("usage: pnr_report.py RUN_DIR...")
        return 2
    header = (
        f"{'run':12} {'cells':>7} {'area um2':>9} {'macros':>6} "
        + " ".join(f"{c + ' ' + k + ' ws/tns':>19}" for c in CORNERS for k in ("setup", "hold"))
        + f" {'drc':>5} {'unrouted':>8} {'opens':>5} {'ports':>5} {'ends':>5} {'period':>7}  result"
    )
    print(header)
    failed = False
    for run in runs:
        grid = grid_of(run)
        grid_passed = all(status == "passed" for status, _ in grid.values())
        try:
            row = summarize(run)
        except (ReportError, ValueError) as error:
            print(f"{run.name:12} FAILED: {error}")
            print(f"{'':12} power grid: {grid_summary(grid)}")
            failed = True
            continue
        slacks = [row[(c, k)] for c in CORNERS for k in ("setup", "hold")]
        clean = (
            not any(negative(worst) for worst, _ in slacks)
            and row["drc"] == 0
            and all(row[key] == 0 for key in COUNTS)
            and row["clock_period_ps"] == CLOCK_PERIOD_PS
            and grid_passed
        )
        failed |= not clean
        print(
            f"{row['run']:12} {row['cells']:>7} {row['area']:>9.1f} {row['macros']:>6} "
            + " ".join(f"{f'{worst:.1f}/{total:.1f}':>19}" for worst, total in slacks)
            + f" {row['drc']:>5} {row['unrouted_nets']:>8} {row['open_pins']:>5} {row['unconstrained_ports']:>5}"
            + f" {row['unconstrained_endpoints']:>5} {row['clock_period_ps']:>7.1f}"
            + f"  {'clean' if clean else 'FAILS'}"
        )
        print(f"{'':12} power grid: {grid_summary(grid)}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
