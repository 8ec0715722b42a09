#!/usr/bin/env python3
"""Summarize the synthesis statistics and the post-synthesis timing report."""

import math
import re
import sys
from pathlib import Path


def main():
    stat_path, timing_path = (Path(p) for p in sys.argv[1:3])
    stat = stat_path.read_text()
    timing = timing_path.read_text()

    # Count cells and macros of the whole design
    # With units kept as modules, the last section holds the totals.
    number = r"[\d.]+(?:E[+-]\d+)?"
    total = stat.split("=== design hierarchy ===")[-1]
    cells = re.findall(rf"^\s+(\d+)\s+{number}\s+cells\s*$", total, re.M)
    macros = sum(int(n) for n in re.findall(rf"^\s+(\d+)\s+{number}\s+fake(?:ram|regfile)\S*\s*$", total, re.M))
    area = re.findall(r"Chip area for (?:top )?module.*?:\s*([\d.]+)", stat)
    unbuffered = re.search(r"== unbuffered netlist\s*\nworst slack max (\S+)", timing)
    buffered = timing.partition("== worst slack per path group")[2]
    slack = re.search(r"^worst slack max (\S+)", buffered, re.M)
    tns = re.search(r"^tns max (\S+)", buffered, re.M)

    # Count cells per unit, including its submodules
    units = {}
    if "=== design hierarchy ===" in stat:
        tree = stat.split("=== design hierarchy ===")[1].split("\n\n")[1]
        for line in tree.splitlines():
            match = re.match(rf"^\s+(\d+)\s+(?:{number}\s+)?ptr_([a-z]+)\$ptr_top\.u_[a-z]+\s*$", line)
            if match:
                units[match.group(2)] = int(match.group(1))
    missing = [
        name
        for name, value in (("cell count", cells), ("cells per unit", units), ("worst slack", slack), ("tns", tns))
        if not value
    ]
    if missing:
        print("synth report: missing " + ", ".join(missing))
        return 1

    print(f"cells: {cells[-1]}")
    print(f"macros: {macros}")
    if area:
        print(f"area (um^2): {area[-1]}")
    top_cells = int(cells[-1]) - sum(units.values())
    print("cells per unit, largest first:")
    for unit, count in sorted(units.items(), key=lambda item: -item[1]):
        print(f"  ptr_{unit}: {count}")
    print(f"  ptr_top outside the units: {top_cells}")
    if unbuffered:
        print(f"worst setup slack at WC before buffering (ps): {unbuffered.group(1)}")
    print(f"worst setup slack at WC after fan-out buffering (ps): {slack.group(1)}")
    print(f"total negative slack at WC (ps): {tns.group(1)}")
    table = timing.split("== ten worst setup paths", 1)[-1].split("== worst setup path", 1)[0]
    print("ten worst endpoints:")
    for line in table.splitlines():
        if "VIOLATED" in line or "MET" in line:
            print("  " + line.strip())
    failing = timing.split("== failing endpoints", 1)[-1] if "== failing endpoints" in timing else ""
    per_unit = {}
    for line in failing.splitlines():
        match = re.match(r"^(u_[a-z]+)[./]\S+.*\s(-[\d.]+) \(VIOLATED\)", line)
        if match:
            unit, value = match.group(1), float(match.group(2))
            count, worst = per_unit.get(unit, (0, 0.0))
            per_unit[unit] = (count + 1, min(worst, value))
    if per_unit:
        print("failing endpoints by unit (count, worst ps):")
        for unit, (count, worst) in sorted(per_unit.items(), key=lambda item: item[1][1]):
            print(f"  {unit}: {count}, {worst}")

    # Fail on cells without a timing model
    # OpenROAD links a cell that has a LEF view but no Liberty view with only a
    # warning (ORD-2011), and the timer then leaves out every path through it.
    untimed = re.findall(r"\[WARNING (?:ORD-2011|STA-0198)\] (.*)", timing)
    for line in untimed:
        print(f"synth report: {line}")
    if untimed:
        return 1

    # Fail on an untimed or negative slack after buffering
    # The slack before buffering is not checked, because a single gate drives
    # up to a hundred macro pins there. A slack of -0.0 counts as negative,
    # because the report rounds it to 0.1 ps.
    try:
        worst_slack = float(slack.group(1))
    except ValueError:
        worst_slack = math.nan
    if not math.isfinite(worst_slack):
        print(f"synth report: no timed setup path after fan-out buffering (worst slack {slack.group(1)})")
        return 1
    if math.copysign(1.0, worst_slack) < 0:
        print(f"synth report: worst setup slack after fan-out buffering is {slack.group(1)} ps")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
