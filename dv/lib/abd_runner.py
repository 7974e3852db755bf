"""Build and run helper shared by every cocotb test in dv/."""
import fcntl
import os
import shutil
import zlib
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
COVERAGE_DIR = ROOT / "build" / "coverage"
BUILD_ONLY = "tb_build"


def coverage_on():
    """make test sets ABD_COVERAGE, so every build carries line and cover-property counters."""
    return bool(os.environ.get("ABD_COVERAGE"))


def coverage_build_args():
    return ["--coverage-line", "--coverage-user"] if coverage_on() else []


def coverage_plusargs(build_name, test_module, testcase=None):
    """Data file of one run, announced first so that make coverage misses no lost file."""
    if not coverage_on():
        return []
    name = f"{build_name}.{test_module}.{case_name(testcase)}"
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


def usable_cores():
    """Cores this process may run on, which is fewer than the machine's under taskset."""
    return len(os.sched_getaffinity(0))


def case_name(testcase):
    case = testcase or "all"
    # A long list of cases would pass the file name limit
    if len(case) > 64:
        case = f"cases_{zlib.crc32(case.encode()):08x}"
    return case


def results_name(test_module, testcase=None):
    """Results file of one run. Runs of one module on a shared model need the case in the name."""
    if testcase is None:
        return f"results_{test_module}.xml"
    return f"results_{test_module}_{case_name(testcase)}.xml"


def model_dir(toplevel, sources, incdirs, parameters, build_args, timescale, public_all=True):
    """Folder of one model, named by everything that goes into the build.

    Tests that build the same top from the same sources with the same options
    then share one model, whatever build name they give.
    """
    key = "\n".join([toplevel, *map(str, sources), *map(str, incdirs),
                      *(f"{name}={value}" for name, value in sorted(parameters.items())),
                      *build_args, *timescale, *([] if public_all else ["public from control file"])])
    return ROOT / "build" / "models" / f"{toplevel}_{zlib.crc32(key.encode()):08x}"


def link_build(build_name, target):
    """Point build/<build_name> at the shared model folder."""
    link = ROOT / "build" / build_name
    if link.is_symlink() and link.resolve() == target.resolve():
        return
    if link.is_dir() and not link.is_symlink():
        shutil.rmtree(link)
    link.parent.mkdir(parents=True, exist_ok=True)
    temporary = link.with_name(f".{link.name}.{os.getpid()}")
    temporary.unlink(missing_ok=True)
    temporary.symlink_to(os.path.relpath(target, link.parent))
    os.replace(temporary, link)


def tree_relative(argument):
    """A path argument inside the tree, relative to the tree root."""
    for prefix in ("", "-I"):
        if argument.startswith(f"{prefix}{ROOT}/"):
            return prefix + argument[len(f"{prefix}{ROOT}/"):]
    return argument


class Verilator(cocotb_tools.runner.Verilator):
    """The cocotb runner, with every path inside the tree given to Verilator relative to the tree.

    Verilator writes source names into the C++ (assertion messages and coverage
    points), so that relative names give the same C++ in every copy of the tree,
    and ccache can reuse the objects of one copy, such as the main tree, in
    another, such as a mutant's.
    """

    public_all = True

    def _build_command(self):
        verilate, compile_cpp = super()._build_command()
        # Every signal writable from VPI puts nearly all logic in the input region, which then runs
        # on every evaluation. A build whose control file names what the tests reach leaves it out.
        if not self.public_all:
            verilate = [argument for argument in verilate if argument != "--public-flat-rw"]
        return [[tree_relative(argument) for argument in verilate], compile_cpp]


def use_ccache():
    """Compile through ccache when it is installed, with one cache for the tree and its mutant copies."""
    if not shutil.which("ccache"):
        return
    os.environ.setdefault("OBJCACHE", "ccache")
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    os.environ.setdefault("CCACHE_NOHASHDIR", "1")
    # The precompiled header and the generated headers are written just before
    # the objects that use them, which ccache refuses without this sloppiness
    os.environ.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")


def build(toplevel, filelists, build_name, extra_sources=(), parameters=None,
          extra_args=(), timescale=("1ns", "1ps"), public_all=True):
    """Build a model once for all the tests that ask for it and return its folder.

    With ``public_all`` off only the signals that a Verilator control file among
    the sources marks public are visible to the tests.
    """
    sources, incdirs = [], []
    for fl in filelists:
        s, i = read_filelist(fl)
        sources += [x for x in s if x not in sources]
        incdirs += [x for x in i if x not in incdirs]
    sources += [Path(x).resolve() for x in extra_sources]
    parameters = parameters or {}
    build_args = ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                  "--x-assign", "unique", "--x-initial", "unique",
                  "-O2", *coverage_build_args(), *extra_args]
    build_dir = model_dir(toplevel, sources, incdirs, parameters, build_args, timescale, public_all)
    build_dir.mkdir(parents=True, exist_ok=True)

    # The lock is taken per model, so tests of several build names wait for one build
    with open(build_dir.with_suffix(".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = usable_cores()
        use_ccache()
        verilator = Verilator()
        verilator.public_all = public_all
        verilator.build(
            sources=sources,
            includes=incdirs,
            hdl_toplevel=toplevel,
            build_dir=build_dir,
            parameters=parameters,
            build_args=build_args,
            timescale=timescale,
            always=False,
            cwd=ROOT,
        )
        link_build(build_name, build_dir)
    return build_dir


def run(toplevel, test_module, filelists, test_dir, build_name,
        extra_sources=(), parameters=None, seed=1, testcase=None,
        extra_args=(), plusargs=(), timescale=("1ns", "1ps")):
    build_dir = build(toplevel, filelists, build_name, extra_sources=extra_sources,
                      parameters=parameters, extra_args=extra_args, timescale=timescale)

    # Some top-level tests ask for the build alone by naming tb_build as their module
    if test_module == BUILD_ONLY:
        return
    get_runner("verilator").test(
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        test_module=test_module,
        test_dir=test_dir,
        build_dir=build_dir,
        seed=seed,
        testcase=testcase,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs,
                  *coverage_plusargs(build_name, test_module, testcase)],
        results_xml=str(build_dir / results_name(test_module, testcase)),
    )
