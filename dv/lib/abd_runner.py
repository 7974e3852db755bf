"""Build and run helper shared by every cocotb test in dv/."""
import os
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"


def read_filelist(name):
    """Sources and include folders of an rtl/*.f list, relative to the root."""
    sources, incdirs = [], []
    for line in (RTL / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            incdirs.append(ROOT / line[len("+incdir+"):])
        else:
            sources.append(ROOT / line)
    return sources, incdirs


def run(toplevel, test_module, filelists, test_dir, build_name,
        extra_sources=(), parameters=None, seed=1, testcase=None,
        extra_args=(), plusargs=(), timescale=("1ns", "1ps")):
    sources, incdirs = [], []
    for fl in filelists:
        s, i = read_filelist(fl)
        sources += [x for x in s if x not in sources]
        incdirs += [x for x in i if x not in incdirs]
    sources += [Path(x) for x in extra_sources]
    build_dir = ROOT / "build" / build_name
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        includes=incdirs,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        parameters=parameters or {},
        build_args=["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                    "--x-assign", "unique", "--x-initial", "unique",
                    "-O2", *extra_args],
        timescale=timescale,
        always=False,
    )
    runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        test_dir=test_dir,
        build_dir=build_dir,
        seed=seed,
        testcase=testcase,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs],
        results_xml=str(build_dir / f"results_{test_module}.xml"),
    )
