"""Two link units trained against each other over crossed sideband lines,
with a Python model of each receiver's lane status."""
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import abd_runner
import lane_model as lm
import sb_model as sb

HERE = os.path.dirname(__file__)
CHECKERS = [os.path.join(HERE, "..", "..", "..", "rtl", "checkers", name)
            for name in ("abd_sideband_chk.sv", "abd_sideband_prop_chk.sv", "abd_ltsm_chk.sv")]
STATE_RESET, STATE_SBINIT, STATE_LANETEST, STATE_MAP = 0, 1, 2, 3
STATE_DESKEW, STATE_ACTIVE, STATE_RETRAIN, STATE_FAILED = 4, 5, 6, 7
TRAIN_LIMIT = 20000
REPAIR_LIMIT = 2000


class Die:
    FIELDS = ("tx_mode", 0, 2), ("rx_mode", 2, 2), ("test_clear", 4, 1), ("active", 5, 1), \
        ("link_up", 6, 1), ("link_init", 7, 1), ("flush", 8, 1), ("failed", 9, 1), \
        ("retrain", 10, 1), ("state", 11, 4), ("ev_retrain", 15, 1), ("ev_repair", 16, 1), \
        ("ev_train_fail", 17, 1), ("ev_sb_err", 18, 1), ("sb_tx", 19, 1), ("ev_retrain_drop", 22, 1), \
        ("ev_link_fail", 23, 1), ("sb_break", 24, 1)
    COUNTED = ("link_init", "flush", "ev_retrain", "ev_repair", "ev_train_fail", "ev_sb_err",
               "ev_retrain_drop", "ev_link_fail", "sb_break")

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.status = {}
        self.counts = {k: 0 for k in self.COUNTED}
        self.rx_map = 0
        self.last_written = {}
        self.states = []

    def sig(self, item):
        return getattr(self.dut, f"{self.name}_{item}")

    def write(self, item, value):
        if self.last_written.get(item) != value:
            self.sig(item).value = value
            self.last_written[item] = value

    def read_status(self, cycle):
        word = int(self.sig("status").value)
        for name, lsb, width in self.FIELDS:
            self.status[name] = (word >> lsb) & ((1 << width) - 1)
        for k in self.COUNTED:
            self.counts[k] += self.status[k]
        if not self.states or self.states[-1][1] != self.status["state"]:
            self.states.append((cycle, self.status["state"]))

    def maps(self):
        tx = (int(self.sig("ls_tx_map").value), int(self.sig("ls_tx_reverse").value),
              int(self.sig("ls_tx_width8").value))
        rx = (int(self.sig("ls_rx_map").value), int(self.sig("ls_rx_reverse").value),
              int(self.sig("ls_rx_width8").value))
        return tx, rx


class Pair:
    """Two dies, die A on ``clk`` and die B on ``clk_b``. Each die's inputs are
    driven on its own clock from what the other die showed last."""

    PERIOD_FS = 3_000_000

    def __init__(self, dut, seed, ab=None, ba=None, bit_time=4, ppm_b=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.a = Die(dut, "a")
        self.b = Die(dut, "b")
        self.ab = ab or lm.Direction(self.rng)
        self.ba = ba or lm.Direction(self.rng)
        self.wire_ab = sb.Wire(bit_time)
        self.wire_ba = sb.Wire(bit_time)
        self.bit_time = bit_time
        self.period_b = self.PERIOD_FS + self.PERIOD_FS * ppm_b // 1_000_000
        self.cycle = 0
        self.limit = 0

    async def start(self, limit):
        self.limit = limit
        cocotb.start_soon(Clock(self.dut.clk, self.PERIOD_FS, unit="fs").start())
        cocotb.start_soon(Clock(self.dut.clk_b, self.period_b, unit="fs").start())
        for d in (self.a, self.b):
            d.write("rst_n", 0)
            d.write("sb_rx", 1)
            d.write("cfg_sb_bit_time", self.bit_time)
            d.write("cfg_retrain_req", 0)
            d.write("rp_retrain_req", 0)
            d.write("as_rsp_err", 0)
            d.write("rp_no_progress", 0)
            d.write("lr_test_err", 0)
            d.write("dk_aligned", 0)
            d.write("dk_lane_seen", 0)
            d.write("dk_lane_id", 0)
            d.write("dk_lane_failed", 0)
            d.write("rg_rw_req_valid", 0)
            d.write("rg_rw_req_write", 0)
            d.write("rg_rw_req_addr", 0)
            d.write("rg_rw_req_wdata", 0)
            d.write("rg_ra_rsp_valid", 0)
            d.write("rg_ra_rsp_rdata", 0)
            d.write("rg_ra_rsp_err", 0)
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        self.a.write("rst_n", 1)
        self.b.write("rst_n", 1)
        self.a.read_status(0)
        self.b.read_status(0)
        cocotb.start_soon(self.run_a())
        cocotb.start_soon(self.run_b())

    async def run_a(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            assert self.cycle < self.limit, "watchdog: test ran too long"
            self.a.read_status(self.cycle)
            self.a.write("sb_rx", self.wire_ba.step(self.b.status["sb_tx"]))
            self.lanes(self.b, self.a, self.ba)

    async def run_b(self):
        while True:
            await FallingEdge(self.dut.clk_b)
            self.b.read_status(self.cycle)
            self.b.write("sb_rx", self.wire_ab.step(self.a.status["sb_tx"]))
            self.lanes(self.a, self.b, self.ab)

    async def tick_b(self):
        await FallingEdge(self.dut.clk_b)

    def lanes(self, tx_die, rx_die, direction):
        rx_mode = rx_die.status["rx_mode"]
        if rx_mode != lm.MODE_OFF:
            rx_die.rx_map = int(rx_die.sig("ls_rx_map").value)
        err, aligned, seen, ids, failed = direction.step(
            tx_die.status["tx_mode"], rx_mode, rx_die.rx_map if rx_mode != lm.MODE_OFF else 0,
            rx_die.status["test_clear"])
        if rx_mode == lm.MODE_TEST or rx_die.status["test_clear"]:
            rx_die.write("lr_test_err", err)
        rx_die.write("dk_aligned", aligned)
        rx_die.write("dk_lane_seen", seen)
        rx_die.write("dk_lane_id", ids)
        rx_die.write("dk_lane_failed", failed)

    async def cycles(self, n):
        for _ in range(n):
            await FallingEdge(self.dut.clk)

    async def until(self, cond, limit, what="condition"):
        start = self.cycle
        while not cond():
            assert self.cycle - start < limit, (
                f"{what} not reached in {limit} cycles, states A {self.a.states[-8:]} "
                f"B {self.b.states[-8:]}")
            await FallingEdge(self.dut.clk)
        return self.cycle - start

    def both_active(self):
        return self.a.status.get("active") == 1 and self.b.status.get("active") == 1

    def check_active_maps(self, expect_ab=None, expect_ba=None):
        a_tx, a_rx = self.a.maps()
        b_tx, b_rx = self.b.maps()
        lm.check_maps(a_tx, b_rx, self.ab)
        lm.check_maps(b_tx, a_rx, self.ba)
        if expect_ab is not None:
            assert lm.bits(b_rx[0]) == expect_ab, f"B receives on {lm.bits(b_rx[0])}"
        if expect_ba is not None:
            assert lm.bits(a_rx[0]) == expect_ba, f"A receives on {lm.bits(a_rx[0])}"


async def train(pair, limit=TRAIN_LIMIT):
    taken = await pair.until(pair.both_active, limit, "ACTIVE on both dies")
    await pair.cycles(2)
    assert pair.both_active()
    return taken


async def fail_lane(pair, direction, lane, receiver):
    """Kill a mapped lane in ACTIVE and time the repair."""
    direction.dead.add(lane)
    await pair.until(lambda: receiver.status["rx_mode"] != lm.MODE_DATA or direction.failed_out, 50)
    start = pair.cycle
    await pair.until(lambda: not pair.both_active(), 50, "retrain start")
    await pair.until(pair.both_active, 4 * REPAIR_LIMIT, "ACTIVE after repair")
    frames = [(c - start, name, sb.msg_type(sb.decode(f) or 0))
              for name, wire in (("A to B", pair.wire_ab), ("B to A", pair.wire_ba))
              for c, f in wire.frames if c >= start]
    pair.dut._log.info("repair frames (cycle from detection, direction, type): %s",
                       sorted(frames))
    return pair.cycle - start


@cocotb.test()
async def train_clean(dut):
    """Both dies train to ACTIVE on 16 lanes with nothing wrong."""
    pair = Pair(dut, seed=1)
    await pair.start(limit=TRAIN_LIMIT + 1000)
    taken = await train(pair)
    pair.dut._log.info("trained in %d cycles", taken)
    pair.check_active_maps(list(range(16)), list(range(16)))
    for d in (pair.a, pair.b):
        assert d.counts["link_init"] == 1
        assert d.counts["flush"] == 0 and d.counts["ev_train_fail"] == 0
        assert d.status["link_up"] == 1
        visited = [s for _, s in d.states]
        assert visited[:6] == [STATE_RESET, STATE_SBINIT, STATE_LANETEST, STATE_MAP, STATE_DESKEW,
                               STATE_ACTIVE], visited


@cocotb.test()
async def train_with_failed_lanes_and_reversal(dut):
    """One dead lane and reversal one way, two noisy lanes the other: 16 lanes each."""
    rng = random.Random(2)
    ab = lm.Direction(rng, reverse=True, dead={3})
    ba = lm.Direction(rng, noisy={0, 17})
    pair = Pair(dut, seed=2, ab=ab, ba=ba)
    await pair.start(limit=TRAIN_LIMIT + 1000)
    await train(pair)
    pair.check_active_maps(lm.expected_map(ab.good_lanes()), lm.expected_map(ba.good_lanes()))
    assert int(pair.b.sig("ls_rx_reverse").value) == 1
    assert int(pair.a.sig("ls_tx_reverse").value) == 1
    assert int(pair.a.sig("ls_rx_reverse").value) == 0


@cocotb.test()
async def train_three_failed_lanes_gives_8(dut):
    """Three bad lanes leave 15, so that direction runs at 8 lanes."""
    rng = random.Random(3)
    ab = lm.Direction(rng, dead={1, 9}, noisy={14})
    ba = lm.Direction(rng, reverse=True)
    pair = Pair(dut, seed=3, ab=ab, ba=ba)
    await pair.start(limit=TRAIN_LIMIT + 1000)
    await train(pair)
    pair.check_active_maps(lm.expected_map(ab.good_lanes()), list(range(16)))
    assert int(pair.b.sig("ls_rx_width8").value) == 1
    assert int(pair.a.sig("ls_tx_width8").value) == 1
    assert int(pair.a.sig("ls_rx_width8").value) == 0


@cocotb.test()
async def lost_sideband_messages_only_delay(dut):
    """Frames lost in both directions during training only delay it."""
    pair = Pair(dut, seed=4)
    pair.wire_ab.actions = {0: "drop", 3: "drop", 5: ("flip", 20)}
    pair.wire_ba.actions = {1: "drop", 4: "drop", 6: "drop"}
    await pair.start(limit=3 * TRAIN_LIMIT)
    await train(pair, limit=3 * TRAIN_LIMIT - 1000)
    pair.check_active_maps(list(range(16)), list(range(16)))
    assert pair.b.counts["ev_sb_err"] == 1
    for d in (pair.a, pair.b):
        assert d.counts["link_init"] == 1 and d.counts["ev_train_fail"] == 0


@cocotb.test()
async def repair_and_degrade(dut):
    """Lanes failing in ACTIVE are repaired within 2,000 cycles, the third degrades to 8."""
    rng = random.Random(5)
    ab = lm.Direction(rng)
    ba = lm.Direction(rng, reverse=True)
    pair = Pair(dut, seed=5, ab=ab, ba=ba)
    await pair.start(limit=TRAIN_LIMIT + 12 * REPAIR_LIMIT)
    await train(pair)
    times = []
    for direction, receiver, lane in ((ab, pair.b, 5), (ba, pair.a, 0), (ab, pair.b, 12),
                                      (ab, pair.b, 2)):
        repairs = receiver.counts["ev_repair"]
        taken = await fail_lane(pair, direction, lane, receiver)
        times.append(taken)
        await pair.cycles(20)
        assert pair.both_active()
        pair.check_active_maps(lm.expected_map(ab.good_lanes()), lm.expected_map(ba.good_lanes()))
        assert receiver.counts["ev_repair"] == repairs + 1
    pair.dut._log.info("repair times in cycles: %s", times)
    assert max(times) <= REPAIR_LIMIT, times
    assert int(pair.b.sig("ls_rx_width8").value) == 1
    for d in (pair.a, pair.b):
        assert d.counts["link_init"] == 1 and d.counts["flush"] == 0
        assert d.status["link_up"] == 1
        assert d.counts["ev_retrain"] == 4


@cocotb.test()
async def reset_of_one_die(dut):
    """A die reset alone is a link failure for the other, and both train again."""
    pair = Pair(dut, seed=6)
    await pair.start(limit=3 * TRAIN_LIMIT)
    await train(pair)
    pair.a.write("rst_n", 0)
    await pair.cycles(10)
    pair.a.write("rst_n", 1)
    await pair.until(lambda: pair.b.counts["flush"] == 1, 2000, "flush on the surviving die")
    assert pair.b.status["link_up"] == 0
    await train(pair)
    pair.check_active_maps(list(range(16)), list(range(16)))
    assert pair.b.counts["link_init"] == 2 and pair.a.counts["link_init"] == 2
    assert pair.b.counts["flush"] == 1 and pair.a.counts["flush"] == 0
    assert pair.b.counts["sb_break"] == 1 and pair.a.counts["sb_break"] == 0
    assert pair.a.counts["ev_sb_err"] == 0 and pair.b.counts["ev_sb_err"] == 0
    assert pair.a.counts["ev_train_fail"] == 0 and pair.b.counts["ev_train_fail"] == 0


@cocotb.test()
async def far_break_in_every_state(dut):
    """B meets A's break in each state: from LANETEST, MAP, DESKEW, ACTIVE and RETRAIN it
    goes to RESET at once, in SBINIT it carries on. Never through FAILED."""
    pair = Pair(dut, seed=16)
    await pair.start(limit=40 * TRAIN_LIMIT)
    n = pair.bit_time
    await train(pair)
    for target in (STATE_SBINIT, STATE_LANETEST, STATE_MAP, STATE_DESKEW, STATE_ACTIVE, STATE_RETRAIN):
        if target == STATE_RETRAIN:
            pair.b.write("cfg_retrain_req", 1)
            await pair.until(lambda: pair.b.status["state"] == STATE_RETRAIN, 50, "RETRAIN")
            pair.b.write("cfg_retrain_req", 0)
        elif target != STATE_ACTIVE:
            # B restarts on A's reset, so reset A and wait for B to reach the state
            pair.a.write("rst_n", 0)
            await pair.cycles(3)
            pair.a.write("rst_n", 1)
            await pair.until(lambda: pair.b.status["state"] == target, 2 * TRAIN_LIMIT, f"state {target}")
        breaks = pair.b.counts["sb_break"]
        flushes = pair.b.counts["flush"]
        state = pair.b.status["state"]
        length = pair.rng.choice([1, 7, 40])
        pair.a.write("rst_n", 0)
        await pair.cycles(length)
        pair.a.write("rst_n", 1)
        await pair.until(lambda: pair.b.counts["sb_break"] > breaks, (2 * sb.FRAME_BITS + 80) * n, "break")
        at_break = pair.b.status["state"]
        await pair.cycles(2)
        after = pair.b.status["state"]
        dut._log.info("break %d cycles after a reset of A that began in state %d of B: B in %d, then %d",
                      pair.cycle, state, at_break, after)
        if at_break == STATE_SBINIT:
            assert after == STATE_SBINIT
        else:
            assert after == STATE_RESET, (target, at_break, after)
            assert pair.b.counts["flush"] == flushes + (at_break in (STATE_ACTIVE, STATE_RETRAIN))
        await train(pair)
        assert pair.a.counts["ev_sb_err"] == 0 and pair.b.counts["ev_sb_err"] == 0
        assert pair.a.counts["ev_train_fail"] == 0 and pair.b.counts["ev_train_fail"] == 0


@cocotb.test()
async def both_dies_reset_together(dut):
    """A reset of both dies in the same cycle trains again with no frame error and no break."""
    pair = Pair(dut, seed=17)
    await pair.start(limit=4 * TRAIN_LIMIT)
    await train(pair)
    for d in (pair.a, pair.b):
        d.write("rst_n", 0)
    await pair.cycles(5)
    for d in (pair.a, pair.b):
        d.write("rst_n", 1)
    start = pair.cycle
    taken = await train(pair)
    dut._log.info("trained again in %d cycles after a reset of both dies", pair.cycle - start)
    for d in (pair.a, pair.b):
        assert d.counts["ev_sb_err"] == 0 and d.counts["sb_break"] == 0
        assert d.counts["ev_train_fail"] == 0
    assert taken


@cocotb.test()
async def retrain_on_request(dut):
    """Software and replay retrain requests go through RETRAIN and back, keeping the maps."""
    pair = Pair(dut, seed=7)
    await pair.start(limit=TRAIN_LIMIT + 4 * REPAIR_LIMIT)
    await train(pair)
    maps = (pair.a.maps(), pair.b.maps())
    for die, port in ((pair.a, "cfg_retrain_req"), (pair.b, "rp_retrain_req")):
        clock = dut.clk if die is pair.a else dut.clk_b
        die.write(port, 1)
        await RisingEdge(clock)
        await FallingEdge(clock)
        die.write(port, 0)
        start = pair.cycle
        await pair.until(lambda: not pair.both_active(), 20, "retrain start")
        await pair.until(pair.both_active, 2 * REPAIR_LIMIT, "ACTIVE after retrain")
        assert pair.cycle - start <= REPAIR_LIMIT
        await pair.cycles(5)
        assert (pair.a.maps(), pair.b.maps()) == maps
    for d in (pair.a, pair.b):
        assert d.counts["ev_retrain"] == 2 and d.counts["ev_repair"] == 0
        assert d.counts["link_init"] == 1 and d.counts["flush"] == 0


@cocotb.test()
async def training_failure_backs_off(dut):
    """Fewer than 8 good lanes fails training, and a healed channel trains after the back-off."""
    rng = random.Random(8)
    ab = lm.Direction(rng, dead=set(range(11)))
    pair = Pair(dut, seed=8, ab=ab)
    await pair.start(limit=5 * TRAIN_LIMIT)
    await pair.until(lambda: pair.b.status.get("failed") == 1, TRAIN_LIMIT, "training failure")
    assert pair.b.counts["ev_train_fail"] == 1
    await pair.until(lambda: pair.a.status.get("failed") == 1, 2000, "far die follows")
    ab.dead.clear()
    await train(pair, limit=3 * TRAIN_LIMIT)
    pair.check_active_maps(list(range(16)), list(range(16)))


class Registers:
    """A die's registers as the far die reaches them: a write counter at
    COUNT_ADDR, an error at BAD_ADDR and plain storage elsewhere."""

    COUNT_ADDR = 0x040
    BAD_ADDR = 0xF00

    def __init__(self, die, pair):
        self.die = die
        self.pair = pair
        self.clock = pair.dut.clk if die is pair.a else pair.dut.clk_b
        self.values = {}
        self.writes = 0
        self.responses = []

    async def run(self):
        die = self.die
        while True:
            await FallingEdge(self.clock)
            die.write("rg_ra_rsp_valid", 0)
            if int(die.sig("sb_rw_rsp_valid").value):
                self.responses.append((int(die.sig("sb_rw_rsp_rdata").value),
                                       int(die.sig("sb_rw_rsp_err").value)))
            if int(die.sig("sb_ra_req_valid").value):
                write = int(die.sig("sb_ra_req_write").value)
                addr = int(die.sig("sb_ra_req_addr").value)
                wdata = int(die.sig("sb_ra_req_wdata").value)
                err = int(addr >= self.BAD_ADDR)
                rdata = 0
                if write and not err:
                    if addr == self.COUNT_ADDR:
                        self.writes += 1
                    else:
                        self.values[addr] = wdata
                elif not err:
                    rdata = self.writes if addr == self.COUNT_ADDR else self.values.get(addr, 0)
                await FallingEdge(self.clock)
                die.write("rg_ra_rsp_valid", 1)
                die.write("rg_ra_rsp_rdata", rdata)
                die.write("rg_ra_rsp_err", err)

    async def request(self, write, addr, wdata=0, limit=20000):
        """Remote access from this die to the far die; returns (rdata, err)."""
        die = self.die
        before = len(self.responses)
        die.write("rg_rw_req_write", write)
        die.write("rg_rw_req_addr", addr)
        die.write("rg_rw_req_wdata", wdata)
        die.write("rg_rw_req_valid", 1)
        while True:
            await ReadOnly()
            taken = int(die.sig("sb_rw_req_ready").value)
            await FallingEdge(self.clock)
            if taken:
                break
        die.write("rg_rw_req_valid", 0)
        await self.pair.until(lambda: len(self.responses) > before, limit, "remote response")
        return self.responses[-1]


@cocotb.test()
async def remote_registers_across_training(dut):
    """The register window works in training and ACTIVE, and a far reset ends an open request in error."""
    pair = Pair(dut, seed=9)
    await pair.start(limit=4 * TRAIN_LIMIT)
    regs_a = Registers(pair.a, pair)
    regs_b = Registers(pair.b, pair)
    cocotb.start_soon(regs_a.run())
    cocotb.start_soon(regs_b.run())

    await pair.until(lambda: pair.a.status.get("state") == STATE_LANETEST, 4000, "LANETEST")
    assert await regs_a.request(1, Registers.COUNT_ADDR, 5) == (0, 0)
    await train(pair)
    assert await regs_a.request(0, Registers.COUNT_ADDR) == (1, 0)
    assert await regs_b.request(1, 0x120, 0xA5A5A5A5) == (0, 0)
    assert await regs_b.request(0, 0x120) == (0xA5A5A5A5, 0)
    assert (await regs_a.request(0, Registers.BAD_ADDR))[1] == 1
    assert regs_b.writes == 1 and regs_a.values[0x120] == 0xA5A5A5A5

    # B goes down while A's write is on its way back as a reply
    before = len(regs_a.responses)
    task = cocotb.start_soon(regs_a.request(1, Registers.COUNT_ADDR, 6))
    await pair.until(lambda: len(pair.wire_ab.frames) > 0 and pair.wire_ba.start is not None and
                     pair.wire_ba.frame_count > 0 and regs_b.writes == 2, 4000, "write ran on B")
    pair.b.write("rst_n", 0)
    await pair.cycles(8)

    # B asks for A's register in the first cycle after its reset
    pair.b.write("rst_n", 1)
    first = cocotb.start_soon(regs_b.request(0, 0x120))
    await task
    assert len(regs_a.responses) == before + 1
    assert regs_a.responses[-1][1] == 1, "outcome unknown, so the request ends in error"
    assert await first == (0xA5A5A5A5, 0)
    await train(pair)
    assert await regs_a.request(0, Registers.COUNT_ADDR) == (2, 0)


@cocotb.test()
async def resets_at_random_points(dut):
    """Either die reset at random points of training or ACTIVE; the pair always trains again."""
    rng = random.Random(10)
    pair = Pair(dut, seed=10, ab=lm.Direction(rng, dead={7}), ba=lm.Direction(rng, reverse=True))
    await pair.start(limit=12 * TRAIN_LIMIT)
    for round_index in range(6):
        die = pair.a if rng.random() < 0.5 else pair.b
        await pair.cycles(rng.randint(1, 4000))
        die.write("rst_n", 0)
        await pair.cycles(rng.randint(1, 20))
        die.write("rst_n", 1)
        await train(pair)
        pair.check_active_maps(lm.expected_map(pair.ab.good_lanes()), list(range(16)))
        for d in (pair.a, pair.b):
            assert d.status["link_up"] == 1
            assert d.counts["ev_train_fail"] == 0 and d.counts["ev_sb_err"] == 0


@cocotb.test()
async def random_events(dut):
    """Resets, retrain requests and lane failures at random times, with frames lost
    or corrupted both ways and die B 100 ppm slow; every event ends in ACTIVE with
    consistent maps."""
    rng = random.Random(14)
    ab = lm.Direction(rng, dead={5, 11}, reverse=True)
    pair = Pair(dut, seed=14, ab=ab, ppm_b=100)
    pair.wire_ab.actions = {k: "drop" for k in rng.sample(range(60), 4)}
    pair.wire_ba.actions = {k: ("flip", rng.randrange(74)) for k in rng.sample(range(60), 4)}
    await pair.start(limit=12 * TRAIN_LIMIT)
    await train(pair)
    for _ in range(10):
        die = pair.a if rng.random() < 0.5 else pair.b
        clock = dut.clk if die is pair.a else dut.clk_b
        await pair.cycles(rng.randint(1, 3000))
        event = rng.random()
        if event < 0.4:
            die.write("rst_n", 0)
            for _ in range(rng.randint(1, 20)):
                await FallingEdge(clock)
            die.write("rst_n", 1)
        elif event < 0.7:
            die.write("cfg_retrain_req", 1)
            await RisingEdge(clock)
            await FallingEdge(clock)
            die.write("cfg_retrain_req", 0)
        else:
            mapped = [lane for lane in lm.bits(int(pair.b.sig("ls_rx_map").value))
                      if lane not in ab.dead]
            if len(ab.good_lanes()) > 9 and mapped:
                ab.dead.add(rng.choice(mapped))
        await pair.cycles(60)
        await train(pair, limit=3 * TRAIN_LIMIT)
        pair.check_active_maps(lm.expected_map(ab.good_lanes()), list(range(16)))


async def repair_time_at(dut, bit_time, seed):
    rng = random.Random(seed)
    ab = lm.Direction(rng)
    pair = Pair(dut, seed=seed, ab=ab, bit_time=bit_time)
    await pair.start(limit=3 * TRAIN_LIMIT * bit_time // 4 + 4 * REPAIR_LIMIT)
    await train(pair, limit=3 * TRAIN_LIMIT * bit_time // 4)
    taken = await fail_lane(pair, ab, 15, pair.b)
    pair.check_active_maps(lm.expected_map(ab.good_lanes()), list(range(16)))
    pair.dut._log.info("repair at bit time %d: %d cycles", bit_time, taken)
    return taken


@cocotb.test()
async def clocks_100ppm_apart(dut):
    """Die B runs 100 ppm slow: training, a repair and a far reset still work."""
    rng = random.Random(13)
    ab = lm.Direction(rng, reverse=True)
    pair = Pair(dut, seed=13, ab=ab, ba=lm.Direction(rng, dead={4}), ppm_b=100)
    await pair.start(limit=3 * TRAIN_LIMIT)
    await train(pair)
    pair.check_active_maps(list(range(16)), lm.expected_map(pair.ba.good_lanes()))
    taken = await fail_lane(pair, ab, 9, pair.b)
    assert taken <= REPAIR_LIMIT
    pair.b.write("rst_n", 0)
    for _ in range(10):
        await pair.tick_b()
    pair.b.write("rst_n", 1)
    await pair.until(lambda: pair.a.counts["flush"] == 1, 2000, "flush on die A")
    await train(pair)
    pair.check_active_maps(lm.expected_map(ab.good_lanes()), lm.expected_map(pair.ba.good_lanes()))
    assert pair.b.counts["link_init"] == 2 and pair.a.counts["link_init"] == 2


@cocotb.test()
async def repair_at_bit_time_2(dut):
    """Repair at the shortest bit time."""
    assert await repair_time_at(dut, 2, 11) <= REPAIR_LIMIT


@cocotb.test()
async def repair_at_bit_time_6(dut):
    """Repair at bit time 6, the longest that keeps to 2,000 cycles."""
    assert await repair_time_at(dut, 6, 12) <= REPAIR_LIMIT


def test_link():
    abd_runner.run(
        toplevel="tb_link_pair",
        test_module="test_link",
        filelists=["abd_link.f"],
        test_dir=HERE,
        build_name="link_pair",
        timescale=("1ns", "1fs"),
        extra_sources=CHECKERS + [os.path.join(HERE, "tb_link_pair.v")],
    )
