#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants.

draw: pick lines of the unit RTL once with shuf (a fixed random source),
half of them control lines, choose each line's fault from a fixed operator
list, and append the rows to dv/mutants.tsv. Existing rows are kept; later
draws only add rows.

run: check that every row is enabled, proved equivalent by a named eqy
configuration or waived with a reason, then apply each row enabled for CI to
a copy of rtl/, build and run the row's test on it, and report killed or
survived. A copy that does not build, a crash and a time-out count as
neither, and fail the run. The unchanged models are built first through
ccache, so that each copy recompiles only the C++ of what its row changed,
and a row's test stops at its first failing cocotb test.
"""

import argparse
import concurrent.futures
import csv
import hashlib
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT))
from dv.common import jobs  # noqa: E402

TABLE = ROOT / "dv" / "mutants.tsv"
MACRO_MODELS = [str(ROOT / line) for line in (ROOT / "dv" / "macros.f").read_text().split()]
FIELDS = ["id", "unit", "class", "file", "old", "new", "test", "in_ci", "note"]
HEADER = (
    "# Deliberate test bugs. Each row is applied only to a copy of rtl/ by scripts/mutants.py or\n"
    "# formal/eqy/mutate.py, never to the design itself.\n"
)
# A mutant whose test runs longer than this counts as not killed
TEST_LIMIT = 1800
# Compiler cache shared by the reference build and every copy
CCACHE_ENV = {
    "CCACHE_DIR": str(ROOT / "build" / "ccache"),
    "CCACHE_NOHASHDIR": "1",
    "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime",
}
# The regression summary of cocotb, showing a failed test
COCOTB_FAIL = re.compile(r"\*\* TESTS=\d+ PASS=\d+ FAIL=[1-9]")

UNITS = ["ingress", "framer", "ref", "chk", "exp", "ord", "fb", "egress", "ctl"]

# Fault operators, tried in this order on each drawn line
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("band-bor", r"(?<=\s)&(?=\s)", "|"),
    ("bor-band", r"(?<=\s)\|(?=\s)", "&"),
    ("add-sub", r"(?<=\s)\+(?=\s)", "-"),
    ("sub-add", r"(?<=\s)-(?=\s)", "+"),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("gt-ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge-gt", r"(?<=\s)>=(?=\s)", ">"),
    ("lt-gt", r"(?<=\s)<(?=\s)", ">"),
    ("not-drop", r"!(?=[A-Za-z_(])", ""),
    ("inv-drop", r"~(?=[A-Za-z_(])", ""),
]

# A line that moves table or message data is a data line; any other is control
DATA = re.compile(
    r"data|price|quantity|qty|notional|value|_sum|total|executed|difference"
    r"|address|_index|_word|code|_seq|stamp|product|threshold|delta"
)
SKIP = re.compile(r"^\s*(//|`|input|output|wire|reg|parameter|localparam|module|endmodule|\.|\)|assert|cover)")


def unit_of(path):
    """Return the unit a file belongs to, or None for shared modules."""
    name = path.stem
    for unit in UNITS:
        if name == f"ptr_{unit}" or name.startswith(f"ptr_{unit}_"):
            return unit
    return None


def candidates():
    """Yield (unit, class, file, line) for every mutable line of the units."""
    for path in sorted((ROOT / "rtl").glob("ptr_*.v")):
        unit = unit_of(path)
        if unit is None:
            continue
        for text in path.read_text().splitlines():
            if SKIP.match(text) or not text.strip():
                continue
            if not any(re.search(pattern, text) for _, pattern, _ in OPERATORS):
                continue
            kind = "data" if DATA.search(text) else "control"
            yield unit, kind, path.relative_to(ROOT).as_posix(), text


def shuf(lines, count, seed):
    """Draw count lines with shuf and a fixed random source."""
    source = ROOT / "build" / "mutants" / f"random-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    stream = b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest() for block in range(32768))
    source.write_bytes(stream)
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def mutate(text, seed):
    """Apply the first applicable operator, rotated by the seed."""
    order = OPERATORS[seed % len(OPERATORS):] + OPERATORS[: seed % len(OPERATORS)]
    for name, pattern, replacement in order:
        if re.search(pattern, text):
            return name, re.sub(pattern, replacement, text, count=1)
    return None, text


def read_table():
    if not TABLE.exists():
        return []
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    rows = list(csv.DictReader(lines, delimiter="\t"))
    for row in rows:
        row["note"] = row.get("note") or ""
    return rows


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        handle.write(HEADER)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [c for c in candidates() if (c[2], c[3]) not in taken]
    encoded = {}
    for unit, kind, path, text in pool:
        encoded[f"{path}\x1f{text}"] = (unit, kind, path, text)
    picked = []
    control = args.count // 2 if args.control is None else args.control
    data = args.count - control if args.data is None else args.data
    for kind, count in (("control", control), ("data", data)):
        keys = [k for k, v in encoded.items() if v[1] == kind]
        picked += shuf(keys, count, args.seed + len(rows) + (kind == "data"))
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for key in picked:
        unit, kind, path, text = encoded[key]
        operator, new = mutate(text, next_id)
        rows.append(
            {
                "id": str(next_id),
                "unit": unit,
                "class": kind,
                "file": path,
                "old": text,
                "new": new,
                "test": default_test(unit),
                "in_ci": "no",
                "note": args.note,
            }
        )
        print(f"mutant {next_id}: {unit} {kind} {path} ({operator})")
        next_id += 1
    write_table(rows)
    print(f"{len(picked)} rows added to {TABLE.relative_to(ROOT)}")


def default_test(unit):
    """Name the test that is expected to catch a fault in this unit."""
    if unit in ("exp", "ord"):
        return f"dv/unit/{unit}/test_{unit}.py"
    return "dv/top/test_top.py -k min"


def check_table(rows):
    """Return the rows that no CI target covers: not enabled, not proved equivalent, not waived."""
    uncovered = []
    waived = [row["id"] for row in rows if row["in_ci"] == "waived"]
    for row in rows:
        if row["in_ci"] == "yes":
            continue
        if row["in_ci"] == "waived" and row["note"]:
            continue
        proofs = row["test"].split()[1:] if row["test"].startswith("equivalent:") else []
        if proofs and all((ROOT / proof).is_file() for proof in proofs):
            continue
        uncovered.append(row["id"])
    if len(waived) > 2:
        print(f"mutants: {len(waived)} rows waived ({','.join(waived)}), at most two may be")
        uncovered += waived
    return uncovered


def run(args):
    table = read_table()
    uncovered = [] if args.ids or args.all else check_table(table)
    if uncovered:
        print("mutants: rows neither enabled, proved equivalent nor waived with a reason: " + ",".join(uncovered))
        return 1
    rows = [row for row in table if args.all or row["in_ci"] == "yes"]
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("mutants: no row enabled")
        return 0
    if shutil.which("ccache") is None:
        print("mutants: ccache is not installed (Debian package ccache); without it every mutant "
              "recompiles its whole model")
        return 1
    count = args.jobs or jobs.cores()
    os.environ.update(CCACHE_ENV)
    print(f"mutants: {len(rows)} rows, up to {count} at a time", flush=True)
    start = time.monotonic()
    with jobs.share(count, lend=True), concurrent.futures.ThreadPoolExecutor(max_workers=count) as pool:
        if not build_reference(pool, rows):
            return 1
        verdicts = pool.map(run_one, rows)
        results = {row["id"]: verdict for row, verdict in zip(rows, verdicts)}
    killed = sum(1 for r in results.values() if r == "killed")
    survived = [i for i, r in results.items() if r == "survived"]
    broken = [i for i, r in results.items() if r not in ("killed", "survived")]
    print(f"mutants: {killed} killed, {len(survived)} survived, {len(broken)} not decided of {len(rows)} "
          f"in {time.monotonic() - start:.0f} s")
    if survived:
        print("mutants: survived " + ",".join(survived))
    if broken:
        print("mutants: line gone, no build, error or timeout " + ",".join(broken))
    return 1 if survived or broken else 0


def stage(work):
    """Make a copy of rtl/ under work, beside a link to dv/, as the runner expects of a mutant."""
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    (work / "dv").symlink_to(ROOT / "dv")


def test_environment(work):
    return dict(os.environ, PTR_RTL_DIR=str(work / "rtl"), PTR_BUILD_DIR=str(work / "build"), PTR_CCACHE="1",
                COCOTB_MAX_FAILURES="1")


def build_reference(pool, rows):
    """Build the unchanged model of every row's test once, to fill the compiler cache."""
    work = ROOT / "build" / "mutants" / "reference"
    stage(work)
    tests = list(dict.fromkeys(row["test"] for row in rows))
    print(f"mutants: building the unchanged models of {len(tests)} tests", flush=True)
    start = time.monotonic()

    def build(test):
        with jobs.Slot():
            return subprocess.run(
                [sys.executable, "-m", "pytest", "-q", "-rs", "-p", "no:cacheprovider", "--build-only"]
                + shlex.split(test),
                cwd=ROOT,
                env=test_environment(work),
                capture_output=True,
                text=True,
            )

    status = True
    for index, (test, result) in enumerate(zip(tests, pool.map(build, tests))):
        log = work / f"build{index}.log"
        log.write_text(result.stdout + result.stderr)
        if result.returncode != 0:
            print(f"mutants: the unchanged models of {test} did not build, see {log}")
            status = False
    print(f"mutants: unchanged models built in {time.monotonic() - start:.0f} s", flush=True)
    return status


def run_one(row):
    with jobs.Slot():
        start = time.monotonic()
        verdict = run_copy(row)
    print(f"mutant {row['id']}: {verdict} after {time.monotonic() - start:.0f} s", flush=True)
    return verdict


def run_copy(row):
    work = ROOT / "build" / "mutants" / f"m{row['id']}"
    stage(work)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    hits = [i for i, line in enumerate(lines) if line.rstrip("\n") == row["old"]]
    if not hits:
        print(f"mutant {row['id']}: line gone from {row['file']}")
        return "gone"
    lines[hits[0]] = row["new"] + "\n"
    target.write_text("".join(lines))
    env = test_environment(work)
    lint = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-f", "rtl/ptr.f"]
        + MACRO_MODELS + ["--top-module", "ptr_top"],
        cwd=work,
        capture_output=True,
        text=True,
    )
    if lint.returncode != 0:
        print(f"mutant {row['id']}: does not build")
        return "no-build"
    print(f"mutant {row['id']}: {row['unit']} {row['file']} running {row['test']}", flush=True)
    try:
        test = subprocess.run(
            [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider"] + shlex.split(row["test"]),
            cwd=ROOT,
            env=env,
            capture_output=True,
            text=True,
            timeout=TEST_LIMIT,
        )
    except subprocess.TimeoutExpired:
        print(f"mutant {row['id']}: timeout after {TEST_LIMIT} s")
        return "timeout"

    # Only a failing cocotb test is a kill; a build error or a crash is not
    log = work / "pytest.log"
    log.write_text(test.stdout + test.stderr)
    if test.returncode == 0:
        verdict = "survived"
    elif test.returncode == 1 and COCOTB_FAIL.search(test.stdout):
        verdict = "killed"
    else:
        verdict = "error"
        print(f"mutant {row['id']}: pytest exit {test.returncode} without a failing cocotb test, see {log}")
    return verdict


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", type=int, default=20261220)
    p_draw.add_argument("--control", type=int, help="control rows to draw (default: half of --count)")
    p_draw.add_argument("--data", type=int, help="data rows to draw (default: the rest of --count)")
    p_draw.add_argument("--note", default="", help="note for every drawn row, such as the rows it replaces")
    p_run = sub.add_parser("run")
    p_run.add_argument("--all", action="store_true", help="run every row, not only those enabled for CI")
    p_run.add_argument("--ids", default="")
    p_run.add_argument("--jobs", type=int, default=0,
                       help="jobs at once, counting compiles, when make gives no jobserver (default: every core)")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
