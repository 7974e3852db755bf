"""Build and run helper shared by every cocotb test in dv/."""
import os
import zlib
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
COVERAGE_DIR = ROOT / "build" / "coverage"


def coverage_on():
    """make test sets ABD_COVERAGE, so every build carries line and cover-property counters."""
    return bool(os.environ.get("ABD_COVERAGE"))


def coverage_build_args():
    return ["--coverage-line", "--coverage-user"] if coverage_on() else []


def coverage_plusargs(build_name, test_module, testcase=None):
    """Data file of one run, announced first so that make coverage misses no lost file."""
    if not coverage_on():
        return []
    case = testcase or "all"
    # A long list of cases would pass the file name limit
    if len(case) > 64:
        case = f"cases_{zlib.crc32(case.encode()):08x}"
    name = f"{build_name}.{test_module}.{case}"
    announced = COVERAGE_DIR / "runs"
    announced.mkdir(parents=True, exist_ok=True)
    (COVERAGE_DIR / "data").mkdir(exist_ok=True)
    (announced / name).touch()
    return [f"+verilator+coverage+file+{COVERAGE_DIR / 'data' / (name + '.dat')}"]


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
                    "-O2", *coverage_build_args(), *extra_args],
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
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs,
                  *coverage_plusargs(build_name, test_module, testcase)],
        results_xml=str(build_dir / f"results_{test_module}.xml"),
    )
