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
from cocotb_tools.runner import Verilator, get_results

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "lib"))

import abd_runner  # noqa: E402

CORES = int(os.environ.get("CORES", "3"))
SPLIT = os.environ.get("GATESIM_SPLIT", "4000")
OPT = os.environ.get("GATESIM_OPT", "-O0")
FLAGS = os.environ.get("GATESIM_FLAGS", "--hierarchical -fno-dfg").split()

CELL_FILES = ["asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
              "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_SIMPLE_RVT_TT_201020.v",
              "dff.v", "empty.v"]
MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)
BIND = re.compile(r"^\s*bind\s+(\w+)", re.M)


def modules_in(path):
    return set(MODULE.findall(path.read_text(errors="replace")))


def timed(times, label, command):
    return ["/usr/bin/time", "-a", "-o", str(times),
            "-f", f"gatesim axi: {label} %e s, peak memory %M kB", *command]


def gate_build(times):
    """Verilator and C++ build settings for a netlist model.

    The runner marks every signal public for VPI, which keeps each cell pin
    of a netlist as its own variable and symbol table entry, and a unit of
    60,000 cells then took hours of C++ compile. The AXI test drives and
    reads only the testbench ports, so we make the top level alone public.
    Each unit netlist is verilated on its own as a hierarchical block, once
    for both dies, which halves the memory of the largest Verilator process.
    Functions and files are split small so that make can compile them in
    parallel, and the model is compiled without optimization.
    """
    original = Verilator._build_command

    def build_command(self):
        verilate, compile_cpp = original(self)
        verilate = [arg for arg in verilate if arg != "--public-flat-rw"]
        verilate[1:1] = ["--public-depth", "1", "--output-split", SPLIT,
                         "--output-split-cfuncs", SPLIT]
        compile_cpp += [f"OPT_FAST={OPT}", f"OPT_SLOW={OPT}"]
        return [timed(times, "verilator", verilate), timed(times, "C++ compile", compile_cpp)]

    def test_command(self):
        return [timed(times, "test", command) for command in original_test(self)]

    original_test = Verilator._test_command
    Verilator._build_command = build_command
    Verilator._test_command = test_command
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = CORES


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
    build_dir = ROOT / "build" / build_name
    shutil.rmtree(build_dir, ignore_errors=True)
    build_dir.mkdir(parents=True)
    # The runner replaces the build folder with a link to the shared model
    # after the compile, so the times are kept beside it
    times = build_dir.with_name(f"{build_dir.name}.times.txt")
    times.unlink(missing_ok=True)
    hierarchy = []
    if "--hierarchical" in FLAGS:
        blocks = build_dir.with_name(f"{build_dir.name}.vlt")
        blocks.write_text("`verilator_config\n" + "".join(
            f'hier_block -module "{name}"\n' for name in sorted(replaced) if "__" not in name))
        hierarchy = ["--hierarchical-threads", str(CORES), str(blocks)]
    gate_build(times)
    try:
        abd_runner.run(
            toplevel="abd_tb_top",
            test_module=test_module,
            filelists=[],
            test_dir=str(ROOT / "dv" / "top"),
            build_name=build_name,
            extra_sources=sources,
            extra_args=[f"-I{ROOT / 'rtl'}", *FLAGS, *hierarchy],
            timescale=("1ns", "1fs"),
        )
    finally:
        if times.exists():
            print(times.read_text(), end="")
    total, failed = get_results(build_dir / f"results_{test_module}.xml")
    print(f"gatesim axi: {test_module} with {', '.join(sorted(replaced))} as gates, "
          f"{total - failed} of {total} passed")
    return 1 if failed or not total else 0


if __name__ == "__main__":
    sys.exit(main())
