"""Stream, deterministic and time-sync tests on the two-adapter testbench."""
import fcntl
import os

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

import abd_runner
from abd_tb_run import TIMESCALE, TOP_DIR, checker_sources

BUILD_NAME = "classes_top"

# Two build jobs, to leave the other cores free
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2


def run_classes(testcase, seed=1):
    """Build once under a lock, then run one test of tb_classes with its own results file."""
    build_name = BUILD_NAME + ("_nochk" if os.environ.get("ABD_TB_NO_CHECKERS") else "")
    lock = abd_runner.ROOT / "build" / f"{build_name}.lock"
    lock.parent.mkdir(exist_ok=True)
    with open(lock, "w") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        abd_runner.run(test_module="tb_build", toplevel="abd_tb_top", filelists=["abd.f"],
                       test_dir=str(TOP_DIR), build_name=build_name,
                       extra_sources=[TOP_DIR / "abd_tb_top.sv", *checker_sources()],
                       timescale=TIMESCALE, seed=seed)
    build_dir = abd_runner.ROOT / "build" / build_name
    get_runner("verilator").test(
        hdl_toplevel="abd_tb_top",
        hdl_toplevel_lang="verilog",
        test_module="tb_classes",
        test_dir=str(TOP_DIR),
        build_dir=build_dir,
        seed=seed,
        testcase=testcase,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}",
                  *abd_runner.coverage_plusargs(build_name, "tb_classes", testcase)],
        results_xml=str(build_dir / f"results_tb_classes_{testcase}.xml"),
    )


def test_top_streams():
    run_classes("streams")


def test_top_deterministic():
    run_classes("deterministic")


def test_top_time_sync():
    run_classes("time_sync")
