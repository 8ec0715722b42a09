"""Gate-level simulation of the synthesized netlist in Icarus."""

import os
import re
import subprocess
import sys
import time
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

from dv.common.runner import BUILD, DV, ROOT, read_filelist

HERE = Path(__file__).resolve().parent
GLS_BUILD = BUILD / "gls"
NETLIST = Path(os.environ.get("PTR_GLS_NETLIST", GLS_BUILD / "syn/results/asap7/ptr/base/1_2_yosys.v"))
SIZES = {"NUM_SESSIONS": 64, "NUM_INSTRUMENTS": 1024, "NUM_ORDERS": 4096}
SIM_TIMEOUT_S = 7200

pytestmark = pytest.mark.gls


def cell_models():
    """The platform's RVT cell models and empty.v, read where they lie."""
    flow = os.environ.get("FLOW_HOME")
    assert flow, "FLOW_HOME must point at the OpenROAD flow scripts"
    folder = Path(flow) / "platforms/asap7/verilog/stdcell"
    models = sorted(folder.glob("*RVT*.v")) + [folder / "empty.v"]
    assert len(models) > 1 and all(m.is_file() for m in models), f"no ASAP7 cell models in {folder}"
    return models


def gate_sources(random_flops=False):
    assert NETLIST.is_file() and NETLIST.stat().st_size > 0, f"no netlist at {NETLIST}, run make gls"
    models = cell_models()
    if random_flops:
        models = [m for m in models if "_SEQ_" not in m.name] + [HERE / "DFFHQx4_ASAP7_75t_R.v"]
    return [NETLIST] + models + read_filelist(DV / "macros.f")


def run_logged(command, log_path, timeout):
    """Run a command under a time limit, echo its output and keep a copy in log_path."""
    print(" ".join(str(c) for c in command[:4]), "...", flush=True)
    lines = []
    with open(log_path, "w") as log:
        process = subprocess.Popen(
            ["timeout", str(timeout)] + command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True
        )
        for line in process.stdout:
            log.write(line)
            log.flush()
            lines.append(line)
            # The cell models draw one "sorry" per unsupported path condition
            if "sorry:" not in line:
                print(line, end="", flush=True)
        status = process.wait()
    assert status != 124, f"{command[0]} timed out after {timeout} s, see {log_path}"
    return status, "".join(lines)


@pytest.mark.parametrize("ram", ["x", "random"])
def test_reset(ram):
    build_dir = GLS_BUILD / f"reset_{ram}"
    build_dir.mkdir(parents=True, exist_ok=True)
    sim = build_dir / "reset.vvp"
    start = time.monotonic()

    # Compile the testbench with the netlist
    status, _ = run_logged(
        ["iverilog", "-g2012", "-o", str(sim), "-s", "ptr_gls_reset_tb",
         f"-Pptr_gls_reset_tb.NUM_ORDERS={SIZES['NUM_ORDERS']}",
         str(HERE / "ptr_gls_reset_tb.v")] + [str(s) for s in gate_sources()],
        build_dir / "compile.log", SIM_TIMEOUT_S,
    )
    assert status == 0, f"iverilog failed, see {build_dir / 'compile.log'}"
    compiled = time.monotonic()

    # Run from X, with the macros at X or holding random words
    plusargs = ["+ram_random"] if ram == "random" else []
    status, output = run_logged(["vvp", "-n", str(sim)] + plusargs, build_dir / f"run_{ram}.log", SIM_TIMEOUT_S)
    done = time.monotonic()
    print(f"gls reset [{ram}]: compile {compiled - start:.0f} s, run {done - compiled:.0f} s", flush=True)
    assert status == 0, f"vvp exited with {status}"
    assert re.search(r"^gls reset: PASS", output, re.M), "reset check did not pass"


@pytest.mark.parametrize("module,testcase", [("smoke_tests", "smoke")])
def test_netlist(module, testcase):
    build_dir = GLS_BUILD / "cocotb"
    start = time.monotonic()
    runner = get_runner("icarus")
    runner.build(
        sources=[str(s) for s in gate_sources(random_flops=True)],
        hdl_toplevel="ptr_top",
        build_dir=str(build_dir),
        timescale=("1ns", "1ps"),
        always=True,
    )
    compiled = time.monotonic()

    # The simulator takes this process's sys.path as its PYTHONPATH
    for folder in (str(ROOT), str(DV), str(DV / "top")):
        if folder in sys.path:
            sys.path.remove(folder)
        sys.path.insert(0, folder)
    results = runner.test(
        test_module=module,
        hdl_toplevel="ptr_top",
        build_dir=str(build_dir),
        test_dir=str(build_dir),
        testcase=testcase,
        seed=1,
        plusargs=["+ram_random", "+flop_random"] + [f"+{name}={value}" for name, value in SIZES.items()],
        extra_env={"PTR_CLOCK_START_LOW": "1"},
    )
    done = time.monotonic()
    print(f"gls {testcase}: compile {compiled - start:.0f} s, run {done - compiled:.0f} s", flush=True)
    text = Path(results).read_text()
    failures = len(re.findall(r"<failure", text)) + len(re.findall(r"<error", text))
    tests = len(re.findall(r"<testcase", text))
    assert tests > 0, "no cocotb test ran on the netlist"
    assert failures == 0, f"{failures} of {tests} cocotb tests failed on the netlist, see {results}"
