"""Run one top-level AXI test in Verilator with synthesized netlists in place of their RTL.

Each netlist replaces the RTL module it defines in both dies, so the whole
adapter netlist replaces everything and a unit netlist replaces one unit.
"""
import os
import re
import shutil
import sys
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_results

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "lib"))

import abd_runner  # noqa: E402

# Gate-level builds keep to the synthesis core limit. The generated C++ is
# large, so it is compiled with little optimization.
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("CORES", "3"))
os.environ["MAKEFLAGS"] = "OPT_FAST=-O1 OPT_SLOW=-O0"

CELL_FILES = ["asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
              "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_SIMPLE_RVT_TT_201020.v",
              "dff.v", "empty.v"]
MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)
BIND = re.compile(r"^\s*bind\s+(\w+)", re.M)


def modules_in(path):
    return set(MODULE.findall(path.read_text(errors="replace")))


def main():
    test_module = os.environ.get("GATESIM_AXI", "tb_axi_same_id")
    netlists = [Path(name).resolve() for name in sys.argv[1:]]
    replaced = set()
    for netlist in netlists:
        replaced |= {name for name in modules_in(netlist) if name.startswith("abd_")}

    # RTL that the netlists do not replace, and the checkers bound to it
    rtl, _ = abd_runner.read_filelist("abd.f")
    rtl = [path for path in rtl if not modules_in(path) & replaced]
    checkers = [path for path in sorted((abd_runner.RTL / "checkers").glob("*.sv"))
                if not set(BIND.findall(path.read_text())) & replaced]

    cells = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms/asap7/verilog/stdcell"
    sources = [*rtl, *netlists, *[cells / name for name in CELL_FILES],
               ROOT / "syn/models/asap7_dff_models.v", ROOT / "syn/models/fakeram_models.v",
               ROOT / "dv/top/abd_tb_top.sv", *checkers]
    build_name = os.environ.get("GATESIM_BUILD", "gatesim/abd_top")
    shutil.rmtree(ROOT / "build" / build_name, ignore_errors=True)
    abd_runner.run(
        toplevel="abd_tb_top",
        test_module=test_module,
        filelists=[],
        test_dir=str(ROOT / "dv" / "top"),
        build_name=build_name,
        extra_sources=sources,
        extra_args=[f"-I{ROOT / 'rtl'}"],
        timescale=("1ns", "1fs"),
    )
    total, failed = get_results(ROOT / "build" / build_name / f"results_{test_module}.xml")
    print(f"gatesim axi: {test_module} with {', '.join(sorted(replaced))} as gates, "
          f"{total - failed} of {total} passed")
    return 1 if failed or not total else 0


if __name__ == "__main__":
    sys.exit(main())
