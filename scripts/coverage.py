#!/usr/bin/env python3
"""Merge the coverage data of one test run and check it against the floors.

Every pytest item of the run must have left its own data file. Line and
branch points of rtl/ are merged across builds and instances, the points
named in dv/coverage_exclusions.tsv are dropped, and verilator_coverage
reports the figures. Every cover property of dv/sva must have been hit.
"""

import argparse
import csv
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.tsv"
SVA = ROOT / "dv" / "sva"
FLOOR = {"line": 90.0, "branch": 90.0}

POINT = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")
COVER = re.compile(r"^\s*(?P<label>\w+)\s*:\s*cover\s+property\b", re.MULTILINE)
SUMMARY = re.compile(r"^\s*(?P<type>\w+)\s*:\s*(?P<percent>[\d.]+)%\s*\(\s*(?P<hit>\d+)/\s*(?P<total>\d+)\)", re.MULTILINE)


def fail(message):
    print(f"coverage: FAIL: {message}")
    sys.exit(1)


def data_name(node):
    """Name the data file of a pytest item, as dv/common/runner.py does."""
    return re.sub(r"[^A-Za-z0-9_.-]+", "_", node) + ".dat"


def expected_items(marker):
    """List the pytest items of the run."""
    result = subprocess.run(
        [sys.executable, "-m", "pytest", "--collect-only", "-q", "-m", marker, "dv"],
        cwd=ROOT, capture_output=True, text=True,
    )
    items = [line for line in result.stdout.splitlines() if "::" in line]
    if result.returncode != 0 or not items:
        fail(f"pytest could not list the tests:\n{result.stdout}{result.stderr}")
    return items


def parse_key(key):
    """Split a coverage key into its fields."""
    fields = {}
    for part in key.split("\x01")[1:]:
        name, separator, value = part.partition("\x02")
        if not separator:
            raise ValueError(f"field without a value: {part!r}")
        fields[name] = value
    for name in ("f", "l", "t"):
        if name not in fields:
            raise ValueError(f"key without {name}: {key!r}")
    return fields


def relative(path):
    try:
        return Path(path).resolve().relative_to(ROOT).as_posix()
    except ValueError:
        return None


def read_points(files):
    """Sum the counts of each source point over every data file."""
    points = defaultdict(int)
    for path in files:
        for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(line)
            if not match:
                fail(f"{path}:{number}: unparsed line {line[:80]!r}")
            try:
                fields = parse_key(match["key"])
            except ValueError as error:
                fail(f"{path}:{number}: {error}")
            source = relative(fields["f"])
            if source is None:
                continue
            # Drop the hierarchy, point number and parameter suffix, so that
            # every build, instance and specialization of a module adds to
            # the same source point
            module = fields.get("page", "").rpartition("/")[2].split("__")[0]
            ident = (source, int(fields["l"]), fields["t"], fields.get("o", ""), fields.get("S", ""), module)
            points[ident] += int(match["count"])
    return points


def load_exclusions():
    rows = []
    with EXCLUSIONS.open(newline="") as handle:
        for row in csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"):
            if not all(row.get(name) for name in ("file", "point", "match", "reason")):
                fail(f"{EXCLUSIONS.name}: incomplete row {row}")
            rows.append(row)
    return rows


def span_lines(ident):
    """Line numbers of a point: its span when it has one, else its own line."""
    line, span = ident[1], ident[4]
    numbers = []
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        numbers.extend(range(int(first), int(last or first) + 1))
    return numbers or [line]


def squeeze(text):
    return " ".join(text.split())


def excluded_points(points, rows):
    """Find the points each exclusion names, by source text, not line number.

    A row matches a point of its kind (or any kind, for *) whose source
    lines, joined with single spaces, contain the row's text.
    """
    dropped = set()
    sources = {}
    for row in rows:
        path = ROOT / row["file"]
        if not path.is_file():
            fail(f"exclusion names a missing file: {row['file']}")
        lines = sources.setdefault(row["file"], path.read_text().splitlines())
        wanted = squeeze(row["match"])
        hits = []
        for ident in points:
            if ident[0] != row["file"] or row["point"] not in ("*", ident[3]):
                continue
            text = squeeze(" ".join(lines[n - 1] for n in span_lines(ident) if n <= len(lines)))
            if wanted in text:
                hits.append(ident)
        if not hits:
            fail(f"exclusion matches no {row['point']} point of {row['file']}: {row['match']!r}")
        dropped.update(hits)
        print(f"coverage: excluded {len(hits)} point(s) of {row['file']}: {wanted} ({row['reason']})")
    return dropped


def write_data(points, path):
    """Write the kept points in the coverage data format."""
    with path.open("w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for number, (ident, count) in enumerate(sorted(points.items())):
            source, line, kind, comment, span, module = ident
            fields = [("f", source), ("l", str(line)), ("n", str(number)), ("t", kind), ("page", f"v_{kind}/{module}"),
                      ("o", comment), ("S", span), ("h", "top")]
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields if value)
            handle.write(f"C '{key}' {count}\n")


def per_file(points):
    table = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for (source, _, kind, *_), count in points.items():
        table[source][kind][0] += count > 0
        table[source][kind][1] += 1
    return table


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", type=Path, help="coverage build folder, holding data/")
    parser.add_argument("--marker", default="not slow", help="pytest marker expression of the run")
    args = parser.parse_args()
    build = args.build.resolve()
    data = build / "data"

    # Check that every test left its data
    items = expected_items(args.marker)
    files = []
    for node in items:
        path = data / data_name(node)
        if not path.is_file():
            fail(f"no coverage data from {node} ({path.name})")
        files.append(path)
    print(f"coverage: merging {len(files)} data files from {data}")
    points = read_points(files)

    # Split RTL points from the cover properties of the checkers
    rtl = {i: c for i, c in points.items() if i[0].startswith("rtl/") and i[2] in ("line", "branch")}
    covers = defaultdict(int)
    for ident, count in points.items():
        if ident[0].startswith("dv/sva/") and ident[2] == "user":
            covers[(ident[0], ident[3])] += count
    if not rtl:
        fail("no line or branch points of rtl/ in the data")

    # Drop the excluded points
    dropped = excluded_points(rtl, load_exclusions())
    kept = {i: c for i, c in rtl.items() if i not in dropped}
    merged = build / "merged.dat"
    write_data(kept, merged)

    # Report per file, then the totals from verilator_coverage
    print(f"coverage: {'file':32} {'lines':>13} {'branches':>13}")
    for source, kinds in sorted(per_file(kept).items()):
        cells = [f"{hit:>5}/{total:<5}" + ("  " if hit == total else " *") for hit, total in kinds.values()]
        print(f"coverage: {source:32} {cells[0]:>13} {cells[1]:>13}")
    shutil.rmtree(build / "annotate", ignore_errors=True)
    for command in (["--write-info", str(build / "merged.info")], ["--annotate", str(build / "annotate")]):
        result = subprocess.run(["verilator_coverage", *command, str(merged)], cwd=ROOT, capture_output=True,
                                text=True)
        if result.returncode != 0:
            fail(f"verilator_coverage {command[0]} failed:\n{result.stdout}{result.stderr}")
    figures = {m["type"]: m for m in SUMMARY.finditer(result.stdout)}
    failed = []
    for kind, floor in FLOOR.items():
        if kind not in figures:
            fail(f"verilator_coverage printed no {kind} figure:\n{result.stdout}")
        figure = figures[kind]
        percent = 100.0 * int(figure["hit"]) / max(int(figure["total"]), 1)
        verdict = "ok" if percent >= floor else "BELOW FLOOR"
        print(f"coverage: {kind} points {figure['hit']}/{figure['total']} = {percent:.2f}% "
              f"(floor {floor:.0f}%) {verdict}")
        if percent < floor:
            failed.append(f"{kind} points at {percent:.2f}%")

    # Check every cover property of the checkers
    expected = set()
    for path in sorted(SVA.glob("*.sv")):
        for match in COVER.finditer(path.read_text()):
            expected.add((path.relative_to(ROOT).as_posix(), match["label"]))
    for key in sorted(expected | set(covers)):
        count = covers.get(key)
        state = "MISSING" if count is None else ("NOT HIT" if count == 0 else "hit")
        print(f"coverage: cover {Path(key[0]).stem}.{key[1]:34} {count if count is not None else '-':>9} {state}")
        if not count:
            failed.append(f"cover {key[1]} {state.lower()}")

    print(f"coverage: annotated sources in {build / 'annotate'}, lcov data in {build / 'merged.info'}")
    if failed:
        fail(", ".join(failed))
    print("coverage: PASS")


if __name__ == "__main__":
    main()
