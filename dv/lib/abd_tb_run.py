"""Build the two-adapter testbench once per tree and run one cocotb module against it."""
import os
from pathlib import Path

from cocotb_tools.runner import get_runner

import abd_runner
from abd_tb_figure import raise_recorded_shortfall

TOP_DIR = Path(__file__).resolve().parents[1] / "top"
BUILD_NAME = "top_tb"
TIMESCALE = ("1ns", "1fs")


def checker_sources():
    """Every bound checker present at build time, unless ABD_TB_NO_CHECKERS is set."""
    if os.environ.get("ABD_TB_NO_CHECKERS"):
        return []
    return sorted((abd_runner.RTL / "checkers").glob("*.sv"))


def testbench_sources():
    """The testbench top, its Verilator control file and the bound checkers."""
    return [TOP_DIR / "abd_tb_top.sv", TOP_DIR / "abd_tb_top.vlt", *checker_sources()]


def build_name():
    return BUILD_NAME + ("_nochk" if os.environ.get("ABD_TB_NO_CHECKERS") else "")


def build_top():
    return abd_runner.build("abd_tb_top", ["abd.f"], build_name(),
                            extra_sources=testbench_sources(), timescale=TIMESCALE,
                            public_all=False)


def run_top(test_module, testcase=None, seed=1):
    run_top_case(test_module, testcase, seed)


def run_top_case(test_module, testcase, seed=1):
    """Run one test of a module on the shared build, with its own results and coverage files.

    pytest-xdist may run several tests of one module at once, so each needs a
    results file of its own.
    """
    build_dir = build_top()
    results = build_dir / abd_runner.results_name(test_module, testcase)
    try:
        get_runner("verilator").test(
            hdl_toplevel="abd_tb_top",
            hdl_toplevel_lang="verilog",
            test_module=test_module,
            test_dir=str(TOP_DIR),
            build_dir=build_dir,
            seed=seed,
            testcase=testcase,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}",
                      *abd_runner.coverage_plusargs(build_name(), test_module, testcase)],
            results_xml=str(results),
        )
    except SystemExit:
        raise_recorded_shortfall(results)
        raise
