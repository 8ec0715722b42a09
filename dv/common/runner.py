"""Build and run helpers shared by every cocotb test."""

import os
import re
import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
# A mutant run points these at a modified copy of rtl/ and its own build folder
RTL = Path(os.environ.get("PTR_RTL_DIR", ROOT / "rtl"))
DV = ROOT / "dv"
BUILD = Path(os.environ.get("PTR_BUILD_DIR", ROOT / "build"))
# make coverage sets this to build instrumented models in their own folders
COVERAGE = os.environ.get("PTR_COVERAGE", "") not in ("", "0")
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", str(DV / "coverage.vlt")]


def coverage_file():
    """Name the coverage data file of the running pytest item."""
    node = os.environ.get("PYTEST_CURRENT_TEST", "standalone").rsplit(" ", 1)[0]
    return BUILD / "cov" / "data" / (re.sub(r"[^A-Za-z0-9_.-]+", "_", node) + ".dat")


def read_filelist(path):
    """Return the source paths of a .f file, resolved against the repository root."""
    sources = []
    for line in Path(path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("+") or line.startswith("-"):
            continue
        if line.startswith("rtl/"):
            sources.append(RTL / line[len("rtl/"):])
        else:
            sources.append(ROOT / line)
    return sources


def run_cocotb(
    name,
    toplevel,
    sources,
    test_module,
    parameters=None,
    defines=None,
    sva=True,
    testcase=None,
    seed=1,
    extra_build_args=(),
    plusargs=(),
    public_all=False,
):
    """Build one Verilator model under build/<name> and run a cocotb module on it.

    Assertions are on, the model starts from random register and memory
    contents, and a failing cocotb test fails the caller through results.xml.
    With PTR_COVERAGE set, the model is built with line, branch and user
    coverage under build/cov and each pytest item writes its own data file.
    """
    build_dir = BUILD / "cov" / name if COVERAGE else BUILD / name
    all_sources = [Path(s) for s in sources] + read_filelist(DV / "macros.f")
    if sva:
        all_sources += read_filelist(DV / "sva" / "sva.f")
    build_args = [
        "--assert",
        "--timing",
        "-Wno-fatal",
        "-Wno-WIDTHTRUNC",
        "-Wno-WIDTHEXPAND",
        "-Wno-UNUSEDSIGNAL",
        "-Wno-UNUSEDPARAM",
        "-Wno-PINCONNECTEMPTY",
        "--x-assign",
        "unique",
        "--x-initial",
        "unique",
        "-O2",
        "-CFLAGS",
        "-O1",
    ] + list(extra_build_args)
    if COVERAGE:
        build_args += COVERAGE_ARGS
        data_file = coverage_file()
        data_file.parent.mkdir(parents=True, exist_ok=True)
        data_file.unlink(missing_ok=True)
        plusargs = list(plusargs) + [f"+verilator+coverage+file+{data_file}"]
    runner = get_runner("verilator")
    if not public_all:
        # Make only the top-level ports public: marking every signal public
        # multiplies the C++ compile time of the full design. Memories keep
        # their own public_flat_rw marking for backdoor access.
        full_command = runner._build_command

        def narrow_command():
            commands = full_command()
            commands[0] = [a for a in commands[0] if a != "--public-flat-rw"] + ["--public-depth", "1"]
            return commands

        runner._build_command = narrow_command
    runner.build(
        sources=[str(s) for s in dict.fromkeys(all_sources)],
        includes=[str(RTL)],
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        defines=defines or {},
        build_args=build_args,
        build_dir=str(build_dir),
        timescale=("1ns", "1ps"),
        always=False,
    )
    module_dir = str(Path(test_module).parent) if os.sep in str(test_module) else None
    # The cocotb runner hands the simulator this process's sys.path as its
    # PYTHONPATH, so the test's own folders go there.
    # The test's own folder goes first, because two folders can hold test
    # modules of the same name and one pytest worker runs tests of both.
    for folder in (str(ROOT), str(DV), module_dir):
        if folder:
            if folder in sys.path:
                sys.path.remove(folder)
            sys.path.insert(0, folder)
    results = runner.test(
        test_module=Path(test_module).stem if module_dir else test_module,
        hdl_toplevel=toplevel,
        build_dir=str(build_dir),
        test_dir=str(build_dir),
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + list(plusargs),
    )
    if COVERAGE:
        assert data_file.is_file(), f"{name}: the simulation wrote no coverage file {data_file}"
    text = Path(results).read_text()
    failures = len(re.findall(r"<failure", text)) + len(re.findall(r"<error", text))
    tests = len(re.findall(r"<testcase", text))
    assert tests > 0, f"{name}: no cocotb test ran"
    assert failures == 0, f"{name}: {failures} of {tests} cocotb tests failed, see {results}"
