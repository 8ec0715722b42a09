#!/usr/bin/env python3
"""Stage the gold and gate RTL of one mutant for an eqy run.

gold/ is a copy of rtl/ and gate/ is a copy of gold/ with the row's old line
replaced by its new line, exactly as scripts/mutants.py applies it.
"""

import argparse
import csv
import shutil
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants.tsv"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("id", help="mutant id in dv/mutants.tsv")
    parser.add_argument("run_dir", help="folder that receives gold/ and gate/")
    args = parser.parse_args()

    # Find the row
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    rows = {row["id"]: row for row in csv.DictReader(lines, delimiter="\t")}
    row = rows.get(args.id)
    if row is None:
        print(f"eqy: mutant {args.id} is not in {TABLE.relative_to(ROOT)}")
        return 1

    # Copy the RTL once, then copy that copy, so both sides see the same text
    run = Path(args.run_dir)
    gold = run / "gold"
    gate = run / "gate"
    for side in (gold, gate):
        if side.exists():
            shutil.rmtree(side)
    shutil.copytree(ROOT / "rtl", gold)
    shutil.copytree(gold, gate)

    # Replace the first line that matches, as the mutant runner does
    target = gate / Path(row["file"]).relative_to("rtl")
    lines = target.read_text().splitlines(keepends=True)
    hits = [index for index, line in enumerate(lines) if line.rstrip("\n") == row["old"]]
    if not hits:
        print(f"eqy: mutant {args.id} line is gone from {row['file']}")
        return 1
    lines[hits[0]] = row["new"] + "\n"
    target.write_text("".join(lines))
    print(f"eqy: mutant {args.id} applied to gate/{target.name} line {hits[0] + 1}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
