"""Run one top-level AXI test in Verilator with both dies replaced by the synthesized netlist."""
import os
import sys
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_results

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "lib"))

import abd_runner  # noqa: E402

# Synthesis and gate-level runs share the same core limit
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("CORES", "3"))

CELL_FILES = ["asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
              "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_SIMPLE_RVT_TT_201020.v",
              "dff.v", "empty.v"]


def main():
    netlist = Path(sys.argv[1]).resolve()
    test_module = sys.argv[2] if len(sys.argv) > 2 else "tb_axi_same_id"
    cells = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms/asap7/verilog/stdcell"
    sources = [netlist, *[cells / name for name in CELL_FILES],
               ROOT / "syn/models/asap7_dff_models.v", ROOT / "syn/models/fakeram_models.v",
               ROOT / "dv/top/abd_tb_top.sv"]
    build_dir = ROOT / "build" / "gatesim_top"
    abd_runner.run(
        toplevel="abd_tb_top",
        test_module=test_module,
        filelists=[],
        test_dir=str(ROOT / "dv" / "top"),
        build_name="gatesim_top",
        extra_sources=sources,
        extra_args=[f"-I{ROOT / 'rtl'}"],
        timescale=("1ns", "1fs"),
    )
    total, failed = get_results(build_dir / f"results_{test_module}.xml")
    print(f"gatesim axi: {test_module} {total - failed} of {total} passed")
    return 1 if failed or not total else 0


if __name__ == "__main__":
    sys.exit(main())
