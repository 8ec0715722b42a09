#!/usr/bin/env python3
"""Summarize the synthesis statistics and the post-synthesis timing report."""

import re
import sys
from pathlib import Path


def main():
    stat_path, timing_path = (Path(p) for p in sys.argv[1:3])
    stat = stat_path.read_text()
    timing = timing_path.read_text()

    # Count cells and macros of the flattened top
    cells = re.findall(r"^\s+(\d+)\s+[\d.]+\s+cells\s*$", stat, re.M)
    macros = sum(int(n) for n in re.findall(r"^\s+(\d+)\s+[\d.]+\s+fakeram\S*\s*$", stat, re.M))
    area = re.findall(r"Chip area for (?:top )?module.*?:\s*([\d.]+)", stat)
    slack = re.search(r"^worst slack max (\S+)", timing, re.M)
    tns = re.search(r"^tns max (\S+)", timing, re.M)
    missing = [name for name, value in (("cell count", cells), ("worst slack", slack), ("tns", tns)) if not value]
    if missing:
        print("synth report: missing " + ", ".join(missing))
        return 1

    print(f"cells: {cells[-1]}")
    print(f"macros: {macros}")
    if area:
        print(f"area (um^2): {area[-1]}")
    print(f"worst setup slack at WC (ps): {slack.group(1)}")
    print(f"total negative slack at WC (ps): {tns.group(1)}")
    table = timing.split("== ten worst setup paths", 1)[-1].split("== worst setup path", 1)[0]
    print("ten worst endpoints:")
    for line in table.splitlines():
        if "VIOLATED" in line or "MET" in line:
            print("  " + line.strip())
    return 0


if __name__ == "__main__":
    sys.exit(main())
