"""Build and run helpers shared by every cocotb test."""

import contextlib
import fcntl
import hashlib
import json
import os
import re
import shutil
import sys
import time
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
# A mutant run points these at a modified copy of rtl/ and its own build folder
RTL = Path(os.environ.get("PTR_RTL_DIR", ROOT / "rtl"))
DV = ROOT / "dv"
BUILD = Path(os.environ.get("PTR_BUILD_DIR", ROOT / "build"))
# make coverage sets this to build instrumented models in their own folders
COVERAGE = os.environ.get("PTR_COVERAGE", "") not in ("", "0")
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", str(DV / "coverage.vlt")]
# The first phase of make test and make coverage only builds the models
BUILD_ONLY = os.environ.get("PTR_BUILD_ONLY", "") not in ("", "0")
# Mutant runs compile through ccache and name their sources relative to the
# copy's root, which holds rtl/ and a link to dv/, so that unchanged modules
# give the same C++ in every copy
CCACHE = os.environ.get("PTR_CCACHE", "") not in ("", "0")
SOURCE_ROOT = RTL.parent if (RTL.parent / "dv").is_dir() and RTL.parent != ROOT else None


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


def item_name():
    """Name the running pytest item in a form fit for a file name."""
    node = os.environ.get("PYTEST_CURRENT_TEST", "standalone").rsplit(" ", 1)[0]
    return re.sub(r"[^A-Za-z0-9_.-]+", "_", node)


def coverage_file():
    """Name the coverage data file of the running pytest item."""
    return BUILD / "cov" / "data" / (item_name() + ".dat")


def source_name(path):
    """Name a source relative to the copy's root in a mutant run, else by its absolute path."""
    text = str(path)
    if SOURCE_ROOT:
        for base, prefix in ((RTL, "rtl"), (DV, "dv")):
            for form in (str(base), str(base.resolve())):
                if text == form or text.startswith(form + "/"):
                    return prefix + text[len(form):]
    return text


@contextlib.contextmanager
def build_lock(build_dir, wait=True):
    """Hold the lock of a build folder, so that one process at a time builds it."""
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    with open(build_dir.parent / f"{build_dir.name}.lock", "w") as handle:
        try:
            fcntl.flock(handle, fcntl.LOCK_EX | (0 if wait else fcntl.LOCK_NB))
        except BlockingIOError:
            yield False
            return
        yield True


def build_model(name, toplevel, sources, parameters=None, defines=None, sva=True, extra_build_args=(),
                public_all=False):
    """Build one Verilator model once and return its runner and folder.

    The folder is build/<name>-<key>, where the key is a hash of everything
    that goes into the model, so that tests with the same model share it
    and tests with different ones never do. A lock keeps two workers from
    building it at once.
    """
    all_sources = [Path(s) for s in sources] + read_filelist(DV / "macros.f")
    if sva:
        all_sources += read_filelist(DV / "sva" / "sva.f")
    all_sources = list(dict.fromkeys(all_sources))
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
    settings = {
        "toplevel": toplevel,
        "sources": [source_name(s) for s in all_sources],
        "includes": [source_name(RTL)],
        "parameters": {k: str(v) for k, v in (parameters or {}).items()},
        "defines": {k: str(v) for k, v in (defines or {}).items()},
        "build_args": build_args,
        "public_all": public_all,
    }
    key = hashlib.sha256(json.dumps(settings, sort_keys=True).encode()).hexdigest()[:10]
    build_dir = (BUILD / "cov" if COVERAGE else BUILD) / f"{name}-{key}"

    if CCACHE and shutil.which("ccache") is None:
        raise RuntimeError("PTR_CCACHE is set but ccache is not installed (Debian package ccache)")

    runner = get_runner("verilator")
    full_command = runner._build_command

    def build_command():
        commands = full_command()
        if not public_all:
            # Make only the top-level ports public: marking every signal public
            # multiplies the C++ compile time of the full design. Memories keep
            # their own public_flat_rw marking for backdoor access.
            commands[0] = [a for a in commands[0] if a != "--public-flat-rw"] + ["--public-depth", "1"]
        # Drop the runner's own -j, so that the C++ compile takes its jobs from
        # the jobserver in MAKEFLAGS and stays inside the run's job budget
        make = commands[1]
        index = make.index("-j")
        commands[1] = make[:index] + make[index + 2:]
        if SOURCE_ROOT:
            commands[0] = [("-I" + source_name(a[2:])) if a.startswith("-I") else source_name(a)
                           for a in commands[0]]
        if CCACHE:
            commands[1].append("OBJCACHE=ccache")
        return commands

    runner._build_command = build_command

    # Build only what has not been built, or wait for the worker building it
    with build_lock(build_dir, wait=not BUILD_ONLY) as locked:
        if not locked:
            pytest.skip(f"{name} is being built by another worker")
        model = build_dir / toplevel
        before = model.stat().st_mtime_ns if model.is_file() else None
        start = time.monotonic()
        runner.build(
            sources=[str(s) for s in all_sources],
            includes=[str(RTL)],
            hdl_toplevel=toplevel,
            parameters=parameters or {},
            defines=defines or {},
            build_args=build_args,
            build_dir=str(build_dir),
            cwd=str(SOURCE_ROOT or build_dir),
            timescale=("1ns", "1ps"),
            always=False,
        )
        if model.stat().st_mtime_ns != before:
            (build_dir / "settings.json").write_text(json.dumps(settings, indent=1, sort_keys=True) + "\n")
            message = f"built {build_dir.relative_to(BUILD)} in {time.monotonic() - start:.0f} s"
        else:
            message = f"{build_dir.relative_to(BUILD)} up to date"
    if BUILD_ONLY:
        pytest.skip(message)
    return runner, build_dir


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
    """Build a Verilator model, or find it built, and run a cocotb module on it.

    Assertions are on, the model starts from random register and memory
    contents, and a failing cocotb test fails the caller through its results
    file. Each pytest item runs in a folder of its own. With PTR_COVERAGE
    set, the model is built with line, branch and user coverage under
    build/cov and each pytest item writes its own data file.
    """
    runner, build_dir = build_model(name, toplevel, sources, parameters, defines, sva, extra_build_args,
                                    public_all)
    test_dir = build_dir.parent / "tests" / item_name()
    if test_dir.exists():
        shutil.rmtree(test_dir)
    if COVERAGE:
        data_file = coverage_file()
        data_file.parent.mkdir(parents=True, exist_ok=True)
        data_file.unlink(missing_ok=True)
        plusargs = list(plusargs) + [f"+verilator+coverage+file+{data_file}"]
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
        test_dir=str(test_dir),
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


# Sizes of the top-level builds
TOP_SIZES = {
    "max": {"NUM_SESSIONS": 1024, "NUM_INSTRUMENTS": 16384, "NUM_ORDERS": 32768},
    "mid": {"NUM_SESSIONS": 256, "NUM_INSTRUMENTS": 4096, "NUM_ORDERS": 16384},
    "min": {"NUM_SESSIONS": 64, "NUM_INSTRUMENTS": 1024, "NUM_ORDERS": 4096},
}


def top_cases(cases):
    """Turn (module, cocotb test, build, expected-failure reason or None[, slow]) rows into pytest parameters."""
    params = []
    for case in cases:
        module, testcase, size, reason = case[:4]
        slow = len(case) > 4 and case[4]
        marks = []
        if reason:
            marks.append(pytest.mark.xfail(reason=reason, strict=False))
        if slow:
            marks.append(pytest.mark.slow)
        params.append(pytest.param(module, testcase, size, id=f"{testcase}[{size}]", marks=marks))
    return params


def run_top(module, testcase, size):
    """Run one cocotb test of dv/top on the ptr_top model of one build."""
    # The runner hands the simulator this process's sys.path, so the model package must be on it
    if str(DV) not in sys.path:
        sys.path.append(str(DV))
    parameters = TOP_SIZES[size]
    run_cocotb(
        f"ver/top_{size}",
        "ptr_top",
        read_filelist(RTL / "ptr.f"),
        str(DV / "top" / f"{module}.py"),
        parameters=parameters,
        testcase=testcase,
        plusargs=[f"+{name}={value}" for name, value in parameters.items()],
    )
