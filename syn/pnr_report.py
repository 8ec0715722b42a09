#!/usr/bin/env python3
"""Summarize layout runs of the OpenROAD flow, one line per run."""

import json
import re
import sys
from pathlib import Path

FLOW_PATH = "asap7/ptr/base"
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def metric(path, key):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    metrics = json.loads(path.read_text())
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return metrics[key]


def corner_figures(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    figures = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(\w+) (setup|hold) worst_slack (\S+) tns (\S+)", line)
        if match:
            corner, check, worst, total = match.groups()
            figures[(corner, check)] = (float(worst), float(total))
            continue
        match = re.fullmatch(r"unrouted_nets (\d+)", line)
        if match:
            figures["unrouted"] = int(match.group(1))
            continue
        raise ReportError(f"unparsed line in {path}: {line!r}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in figures:
                raise ReportError(f"no {corner} {check} slack in {path}")
    if "unrouted" not in figures:
        raise ReportError(f"no unrouted net count in {path}")
    return figures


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
    row["unrouted"] = figures["unrouted"]
    for corner in CORNERS:
        for check in ("setup", "hold"):
            row[(corner, check)] = figures[(corner, check)]
    return row


def main():
    runs = [Path(arg) for arg in sys.argv[1:]]
    if not runs:
        print("usage: pnr_report.py RUN_DIR...")
        return 2
    header = (
        f"{'run':12} {'cells':>7} {'area um2':>9} {'macros':>6} "
        + " ".join(f"{c + ' ' + k + ' ws/tns':>19}" for c in CORNERS for k in ("setup", "hold"))
        + f" {'drc':>5} {'unrouted':>8}  result"
    )
    print(header)
    failed = False
    for run in runs:
        try:
            row = summarize(run)
        except (ReportError, ValueError) as error:
            print(f"{run.name:12} FAILED: {error}")
            failed = True
            continue
        slacks = [row[(c, k)] for c in CORNERS for k in ("setup", "hold")]
        clean = all(worst >= 0 for worst, _ in slacks) and row["drc"] == 0 and row["unrouted"] == 0
        failed |= not clean
        print(
            f"{row['run']:12} {row['cells']:>7} {row['area']:>9.1f} {row['macros']:>6} "
            + " ".join(f"{f'{worst:.1f}/{total:.1f}':>19}" for worst, total in slacks)
            + f" {row['drc']:>5} {row['unrouted']:>8}  {'clean' if clean else 'FAILS'}"
        )
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
