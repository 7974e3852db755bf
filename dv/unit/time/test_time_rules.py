"""Time unit: path correction at a role move, far role and loss of lock without measurements."""
import os

import cocotb

import abd_runner
from time_env import PL_MASTER, Pair, field, signed64

HERE = os.path.dirname(os.path.abspath(__file__))
WATCHDOG_US = 2000
LOCK_LIMIT = 20_000
INTERVAL = 256
SILENT_INTERVALS = 16
INTERVAL_MIN = 128


class Trace:
    """Outputs of one die and its far time flits, cycle by cycle."""

    def __init__(self, die):
        self.rows = {}
        die.hooks.append(self.step)

    def step(self, die):
        rx = int(die.sig("rx_time_valid").value)
        master = field(int(die.sig("rx_time_payload").value), PL_MASTER, 1) if rx else None
        values = die.values
        offset = values["tm_offset"] - ((values["tm_offset"] >> 31) << 32)
        self.rows[die.cycle] = (values["tm_locked"], values["tm_far_locked"], values["tm_tx_req"], rx, master,
                                offset)

    def locked(self, cycle):
        return self.rows[cycle][0]

    def far_locked(self, cycle):
        return self.rows[cycle][1]

    def arrivals(self, after, master=None):
        return [c for c, row in sorted(self.rows.items())
                if c > after and row[3] and (master is None or row[4] == master)]

    def interval_ends(self, after):
        """Cycles that end an interval, seen as the rise of tm_tx_req in the next cycle."""
        return [c for c in sorted(self.rows) if c > after and c + 1 in self.rows
                and self.rows[c + 1][2] and not self.rows[c][2]]

    def first(self, after, condition):
        for c in sorted(self.rows):
            if c > after and condition(self.rows[c]):
                return c
        return None


class BaseGap:
    """b's base less a's, at every b edge (meaningful with a shared clock)."""

    def __init__(self, pair):
        self.dut = pair.dut
        self.rows = {}
        pair.b.hooks.append(self.step)

    def step(self, die):
        self.rows[die.cycle] = signed64(int(self.dut.b_tm_mono.value) - int(self.dut.a_tm_mono.value))

    def values(self, after, before=None):
        return {gap for c, gap in self.rows.items() if c > after and (before is None or c < before)}


async def lock_pair(pair, cycles=8_000):
    await pair.start()
    for die in (pair.a, pair.b):
        die.active = 1
        die.retrain = 0
    await pair.cycles(pair.b, cycles)
    lock = pair.lock_cycle()
    assert lock is not None, "slave did not lock"
    return lock


async def retrain(pair, cycles):
    """Both dies retrain together."""
    for die in (pair.a, pair.b):
        die.active = 0
        die.retrain = 1
    await pair.cycles(pair.b, cycles)
    for die in (pair.a, pair.b):
        die.active = 1
        die.retrain = 0


def at(die, cycle, name, value):
    die.cfg_due.setdefault(cycle, []).append((name, value))


async def locked_with_path(pair):
    """Locked pair whose path from a is a cycle longer than the path back, from link up."""
    pair.a.path_cycles = 1
    lock = await lock_pair(pair)
    await pair.cycles(pair.b, 600)
    await retrain(pair, 1_500)
    await pair.cycles(pair.b, 2_000)
    return lock


async def wait_locked(pair, trace, limit):
    for _ in range(limit // 100):
        await pair.cycles(pair.b, 100)
        last = pair.b.cycle - 1
        if all(t.locked(last) and t.far_locked(last) for t in trace.values()):
            return
    assert False, "the dies did not lock again"


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def role_move_master_first(dut):
    """b is made master first, then a slave, with a cycle of path difference from link up."""
    pair = Pair(dut, seed=33)
    gap = BaseGap(pair)
    trace = {"a": Trace(pair.a), "b": Trace(pair.b)}
    lock = await locked_with_path(pair)
    c = pair.b.cycle + 10
    d = c + 600
    at(pair.b, c, "cfg_time_master", 1)
    at(pair.a, d, "cfg_time_master", 0)
    await pair.cycles(pair.b, 700)
    await wait_locked(pair, trace, 8_000)
    await pair.cycles(pair.b, 600)

    assert all(trace["b"].locked(k) for k in range(c - 100, c + 1))
    r_a = trace["a"].arrivals(c, master=1)[0]
    r_b = trace["b"].arrivals(d, master=0)[0]
    dut._log.info(f"b master at {c}, a slave at {d}, a sees b claim master at {r_a}, b sees a slave at {r_b}")
    assert trace["b"].first(c, lambda row: row[0]) == r_b + 3, "b locked again on the wrong cycle"
    assert not any(trace["b"].locked(k) for k in range(c + 1, r_b + 3))
    assert trace["a"].first(c, lambda row: not row[0]) == r_a + 3, "a's lock fell on the wrong cycle"
    assert trace["a"].first(c, lambda row: not row[1]) == r_a + 2, "a's far lock fell on the wrong cycle"
    gaps = gap.values(lock + 600)
    assert len(gaps) == 1, f"a base moved over the role move: {sorted(gaps)}"
    assert trace["a"].rows[pair.b.cycle - 1][5] == 0


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def role_move_slave_first(dut):
    """a is made slave first, then b master."""
    pair = Pair(dut, seed=34)
    gap = BaseGap(pair)
    trace = {"a": Trace(pair.a), "b": Trace(pair.b)}
    lock = await locked_with_path(pair)
    c = pair.b.cycle + 10
    d = c + 600
    at(pair.a, c, "cfg_time_master", 0)
    at(pair.b, d, "cfg_time_master", 1)
    await pair.cycles(pair.b, 700)
    await wait_locked(pair, trace, 8_000)
    await pair.cycles(pair.b, 600)

    r_b = trace["b"].arrivals(c, master=0)[0]
    dut._log.info(f"a slave at {c}, b master at {d}, b sees a slave at {r_b}")
    assert trace["a"].first(c - 1, lambda row: not row[0]) == c + 1, "a's lock did not fall at once"
    assert trace["b"].first(c, lambda row: not row[0]) == r_b + 3, "b's lock fell on the wrong cycle"
    assert trace["b"].first(c, lambda row: not row[1]) == r_b + 2, "b's far lock fell on the wrong cycle"
    assert trace["b"].first(r_b + 3, lambda row: row[0]) == d + 1, "b not locked as master from d + 1"
    gaps = gap.values(lock + 600)
    assert len(gaps) == 1, f"a base moved over the role move: {sorted(gaps)}"


def silent_fall(last_arrival, interval=INTERVAL):
    """Cycle from which a die whose last good measurement came from ``last_arrival`` is unlocked."""
    return last_arrival + 6 + SILENT_INTERVALS * interval


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def interval_zero(dut):
    pair = Pair(dut, seed=35)
    trace = {"a": Trace(pair.a), "b": Trace(pair.b)}
    await lock_pair(pair)
    await pair.cycles(pair.b, 1_000)
    dies = {"a": pair.a, "b": pair.b}
    for side, far in (("b", "a"), ("a", "b")):
        w = pair.b.cycle + 10
        at(dies[side], w, "cfg_sync_interval", 0)
        await pair.cycles(pair.b, (SILENT_INTERVALS + 3) * INTERVAL)
        assert trace[side].first(w - 1, lambda row: not row[0]) == w + 1, f"{side} still locked after w"
        assert not any(trace[side].locked(k) for k in range(w + 1, pair.b.cycle - 1))
        assert not trace[side].interval_ends(w), f"{side} sent a time flit with an interval of 0"
        last = [r for r in trace[far].arrivals(0) if r < w + 100][-1]
        fall = silent_fall(last)
        dut._log.info(f"{side} interval 0 at {w}: {far}'s last time flit at {last}, unlocked from {fall}")
        assert trace[far].first(last, lambda row: not row[0]) == fall, f"{far}'s lock fell on the wrong cycle"

        # Back to 256: the far master is locked again from the sixth cycle after the first time flit
        restore = pair.b.cycle + 10
        at(dies[side], restore, "cfg_sync_interval", INTERVAL)
        await pair.cycles(pair.b, 100)
        await wait_locked(pair, trace, 8_000)
        if far == "a":
            back = trace["a"].arrivals(restore)[0]
            assert trace["a"].first(restore, lambda row: row[0]) == back + 6, "a locked again on the wrong cycle"
        await pair.cycles(pair.b, 1_000)


async def silence(dut, seed, quiet):
    pair = Pair(dut, seed=seed)
    trace = {"a": Trace(pair.a), "b": Trace(pair.b)}
    await lock_pair(pair)
    await pair.cycles(pair.b, 1_000)
    dies = {"a": pair.a, "b": pair.b}
    start = pair.b.cycle
    dies[quiet].drop_all = True
    listener = "b" if quiet == "a" else "a"
    await pair.cycles(pair.b, (SILENT_INTERVALS + 6) * INTERVAL)
    last = trace[listener].arrivals(0)[-1]
    fall = silent_fall(last)
    dut._log.info(f"time flits from {quiet} lost from {start}: {listener}'s last at {last}, unlocked from {fall}")
    assert trace[listener].first(last, lambda row: not row[0]) == fall, f"{listener}'s lock fell on the wrong cycle"
    assert not trace[quiet].locked(pair.b.cycle - 1), f"{quiet} still locked"
    if quiet == "a":
        assert not trace["a"].far_locked(pair.b.cycle - 1), "a's far lock still set"
    dies[quiet].drop_all = False
    await wait_locked(pair, trace, 8_000)


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def silence_slave(dut):
    """Every time flit from the master is lost."""
    await silence(dut, 36, "a")


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def silence_master(dut):
    """Every time flit from the slave is lost."""
    await silence(dut, 37, "b")


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def both_master_link_up(dut):
    """Both dies master when the link comes up: neither port may open, not even for a cycle."""
    pair = Pair(dut, seed=38)
    trace = {"a": Trace(pair.a), "b": Trace(pair.b)}
    await pair.start()
    pair.b.set("cfg_time_master", 1)
    for die in (pair.a, pair.b):
        die.active = 1
        die.retrain = 0
    await pair.cycles(pair.b, 3_000)
    for side in ("a", "b"):
        rows = trace[side].rows
        assert any(row[0] for row in rows.values()), f"{side} never locked as master before the far flit"
        both = [c for c, row in rows.items() if row[0] and row[1]]
        assert not both, f"{side}: tm_locked and tm_far_locked both high at cycles {both[:4]}"
        assert not any(row[1] for row in rows.values()), f"{side}: tm_far_locked set by a master's flit"
        first = trace[side].arrivals(0, master=1)[0]
        assert trace[side].first(first, lambda row: not row[0]) == first + 3
        assert not any(trace[side].locked(c) for c in range(first + 3, pair.b.cycle - 1))

    # b made slave: both lock, and the far locks follow
    at(pair.b, pair.b.cycle + 10, "cfg_time_master", 0)
    await pair.cycles(pair.b, 100)
    await wait_locked(pair, trace, LOCK_LIMIT)


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def retrains_short_active(dut):
    """Retrains that leave ACTIVE windows shorter than an interval still count towards the silence."""
    pair = Pair(dut, seed=39, slow_b=True)
    trace = {"a": Trace(pair.a), "b": Trace(pair.b)}
    await lock_pair(pair)
    await pair.cycles(pair.b, 600)
    start = pair.b.cycle
    for _ in range(4):
        await retrain(pair, 1_200)
        await pair.cycles(pair.b, 200)
    for side in ("a", "b"):
        last = [r for r in trace[side].arrivals(0) if r < start + 50][-1]
        fall = silent_fall(last)
        dut._log.info(f"{side}: last time flit at {last}, unlocked from {trace[side].first(last, lambda row: not row[0])}")
        assert not [r for r in trace[side].arrivals(start + 50)], f"{side} got a time flit in a short window"
        assert trace[side].first(last, lambda row: not row[0]) == fall, f"{side}'s lock fell on the wrong cycle"
    await pair.cycles(pair.b, 1_000)
    await wait_locked(pair, trace, LOCK_LIMIT)


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def short_interval(dut):
    """An interval of 16 acts as 128, so measurements go on and both dies stay locked."""
    pair = Pair(dut, seed=41)
    trace = {"a": Trace(pair.a), "b": Trace(pair.b)}
    lock = await lock_pair(pair)
    start = pair.b.cycle + 10
    for die in (pair.a, pair.b):
        at(die, start, "cfg_sync_interval", 16)
    await pair.cycles(pair.b, 6_000)
    for side in ("a", "b"):
        ends = trace[side].interval_ends(start + 300)
        gaps = {b - a for a, b in zip(ends, ends[1:])}
        dut._log.info(f"{side}: interval ends {sorted(gaps)} apart")
        assert gaps == {INTERVAL_MIN}, f"{side}: interval ends {sorted(gaps)} apart"
        unlocked = [c for c in trace[side].rows if c > lock + 20 and not trace[side].locked(c)]
        assert not unlocked, f"{side} not locked at cycles {unlocked[:4]}"


def test_time_rules():
    abd_runner.run(
        toplevel="tb_time_pair",
        test_module="test_time_rules",
        filelists=["abd_time.f"],
        test_dir=HERE,
        build_name="time_unit",
        extra_sources=[os.path.join(HERE, "tb_time_pair.v"),
                       os.path.join(abd_runner.ROOT, "rtl", "checkers", "abd_time_chk.sv")],
        testcase=os.environ.get("TIME_TESTCASE"),
        timescale=("1ns", "1fs"),
    )
