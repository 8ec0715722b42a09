#!/usr/bin/env python3
"""Cell counts of a unit synthesized alone, per submodule."""

import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def submodules(rtlil_path, unit):
    # The front end names every module after its instance, with a '$'
    names = []
    inside = False
    for line in Path(rtlil_path).read_text().splitlines():
        if line == f"module \\{unit}":
            inside = True
        elif inside and line == "end":
            break
        elif inside:
            match = re.match(r"^\s+cell \\(\S+\$\S+) ", line)
            if match and match.group(1) not in names:
                names.append(match.group(1))
    if not inside:
        raise ReportError(f"no module {unit} in {rtlil_path}")
    return names


def module_counts(stat_path):
    """Return cells, macros and kept submodule instances of each module."""
    path = Path(stat_path)
    if not path.is_file():
        raise ReportError(f"missing {path}")
    counts = {}
    number = r"[\d.]+(?:E[+-]\d+)?"
    sections = re.split(r"^=== (.+) ===$", path.read_text(), flags=re.M)
    for name, body in zip(sections[1::2], sections[2::2]):
        if name == "design hierarchy":
            continue
        cells = re.search(rf"^\s+(\d+)\s+(?:{number}|-)\s+cells\s*$", body, re.M)
        if not cells:
            raise ReportError(f"no cell count for {name} in {path}")
        instances = re.search(r"^\s+(\d+)\s+\S+\s+submodules\s*$", body, re.M)
        macros = re.findall(rf"^\s+(\d+)\s+{number}\s+fake(?:ram|regfile)\S*\s*$", body, re.M)
        counts[name] = {
            "cells": int(cells.group(1)) - (int(instances.group(1)) if instances else 0),
            "macros": sum(int(count) for count in macros),
        }
    if not counts:
        raise ReportError(f"no module statistics in {path}")
    return counts


def table(unit, flat_stat, kept_stat, names_path):
    flat = module_counts(flat_stat)
    if unit not in flat or len(flat) != 1:
        raise ReportError(f"{flat_stat} is not the flattened {unit}")
    kept = module_counts(kept_stat)
    names = Path(names_path).read_text().split()
    missing = [name for name in [unit] + names if name not in kept]
    if missing:
        raise ReportError(f"no statistics for {', '.join(missing)} in {kept_stat}")
    total_cells = sum(kept[name]["cells"] for name in [unit] + names)
    total_macros = sum(kept[name]["macros"] for name in [unit] + names)

    # Cells include the macros
    rows = [
        ("flattened, as laid out", flat[unit]["cells"], flat[unit]["macros"]),
        ("submodules kept", total_cells, total_macros),
        (f"  {unit} own logic", kept[unit]["cells"], kept[unit]["macros"]),
    ]
    for name in sorted(names, key=lambda name: -kept[name]["cells"]):
        module, instance = name.split("$", 1)
        rows.append((f"  {instance.removeprefix(unit + '.')} ({module})", kept[name]["cells"], kept[name]["macros"]))
    width = max(len(label) for label, _, _ in rows)
    print(f"{unit}: cells, macros included")
    print(f"{'':{width}} {'cells':>8} {'macros':>7}")
    for label, cells, macros in rows:
        print(f"{label:{width}} {cells:>8,} {macros:>7}")
    if total_cells != flat[unit]["cells"]:
        change = total_cells - flat[unit]["cells"]
        print(f"keeping the submodules changes the total by {change:+,} cells")
    print()


def main():
    if len(sys.argv) == 4 and sys.argv[1] == "submodules":
        for name in submodules(sys.argv[2], sys.argv[3]):
            print(name)
        return 0
    if len(sys.argv) == 6 and sys.argv[1] == "table":
        table(*sys.argv[2:])
        return 0
    print("usage: cells_report.py submodules RTLIL UNIT")
    print("       cells_report.py table UNIT FLAT_STAT KEPT_STAT SUBMODULE_LIST")
    return 2


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"cells_report: {error}")
        sys.exit(1)
