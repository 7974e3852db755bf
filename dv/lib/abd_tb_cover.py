"""Test plan cover points, logged by name to build/coverage/points for make coverage."""
import os
import re
from collections import Counter
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
POINTS_DIR = ROOT / "build" / "coverage" / "points"
BURST_TYPES = {0: "fixed", 1: "incr", 2: "wrap"}

_logged = set()


def enabled():
    """Only simulator runs under make test log, not the Python-only self checks."""
    return bool(os.environ.get("ABD_COVERAGE")) and bool(os.environ.get("COCOTB_TEST_MODULES"))


def point_name(key):
    """Plain name of a cover key: a string as it is, or a tuple of the AXI model."""
    if isinstance(key, str):
        return key
    if len(key) == 3 and key[0] in ("read", "write") and isinstance(key[1], int):
        return f"axi_size_{key[2]}_burst_{BURST_TYPES.get(key[1], key[1])}"
    if key[0] == "corner":
        return str(key[1])
    prefix = ("axi",) if key[0] in ("read", "write") else ()
    text = "_".join(str(part) for part in prefix + tuple(key))
    return re.sub(r"[^a-z0-9]+", "_", text.lower()).strip("_")


def cover(name):
    """Log one hit of a cover point, once per simulator process."""
    if name in _logged:
        return
    _logged.add(name)
    if not enabled():
        return
    POINTS_DIR.mkdir(parents=True, exist_ok=True)
    module = os.environ.get("COCOTB_TEST_MODULES", "sim").split(",")[0]
    with open(POINTS_DIR / f"{module}.{os.getpid()}.txt", "a") as handle:
        handle.write(name + "\n")


class CoverCounter(Counter):
    """A Counter whose keys are logged as cover points when they first count."""

    def __setitem__(self, key, value):
        if value > 0 and key not in self:
            cover(point_name(key))
        super().__setitem__(key, value)
