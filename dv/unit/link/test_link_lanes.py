"""Two dies of link and lane units trained over a Python lane channel with
reversal, skew and dead lanes, so that the ltsm meets the real lane units."""
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import abd_runner
import lane_model as lm
from test_link import (Die, REPAIR_LIMIT, STATE_ACTIVE, STATE_DESKEW, STATE_FAILED,
                       STATE_LANETEST, STATE_MAP, STATE_RESET, STATE_RETRAIN, STATE_SBINIT,
                       TRAIN_LIMIT)

HERE = os.path.dirname(__file__)
RTL = os.path.join(HERE, "..", "..", "..", "rtl")
CHECKERS = [os.path.join(RTL, "checkers", name)
            for name in ("abd_sideband_chk.sv", "abd_sideband_prop_chk.sv", "abd_ltsm_chk.sv")]
LANE_SOURCES = [os.path.join(RTL, "lane", name)
                for name in ("abd_lane_tx_lane.v", "abd_lane_tx_map.v", "abd_lane_tx.v", "abd_deskew.v",
                             "abd_lane_rx_lane.v", "abd_lane_rx_unmap.v", "abd_lane_rx.v")]
WORD_MASK = (1 << 64) - 1
MARKER_PERIOD = 256
LANE_FAIL_LIMIT = 2


class Channel:
    """One direction of the 18 lanes: reversal, per-lane skew in words and
    dead lanes, all named by the receiving die's lane numbers."""

    def __init__(self, reverse=False, dead=(), skew=None):
        self.reverse = reverse
        self.dead = set(dead)
        self.skew = list(skew or [0] * lm.LANES)
        self.history = deque([0, 0, 0], maxlen=3)

    def good_lanes(self):
        return [r for r in range(lm.LANES) if r not in self.dead]

    def step(self, word):
        self.history.appendleft(word)
        out = 0
        for r in range(lm.LANES):
            if r in self.dead:
                continue
            t = lm.LANES - 1 - r if self.reverse else r
            out |= ((self.history[self.skew[r]] >> (64 * t)) & WORD_MASK) << (64 * r)
        return out


class LanePair:
    def __init__(self, dut, ab, ba):
        self.dut = dut
        self.a = Die(dut, "a")
        self.b = Die(dut, "b")
        self.ab = ab
        self.ba = ba
        self.cycle = 0
        self.limit = 0

    async def start(self, limit):
        self.limit = limit
        cocotb.start_soon(Clock(self.dut.clk, 3, unit="ns").start())
        for d in (self.a, self.b):
            d.write("rst_n", 0)
            d.write("cfg_retrain_req", 0)
            d.write("as_rsp_err", 0)
            d.write("phy_rx_data", 0)
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        self.a.write("rst_n", 1)
        self.b.write("rst_n", 1)
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            assert self.cycle < self.limit, "watchdog: test ran too long"
            self.a.read_status(self.cycle)
            self.b.read_status(self.cycle)
            a_word = int(self.dut.a_phy_tx_data.value)
            b_word = int(self.dut.b_phy_tx_data.value)
            self.dut.b_phy_rx_data.value = self.ab.step(a_word)
            self.dut.a_phy_rx_data.value = self.ba.step(b_word)

    async def cycles(self, n):
        for _ in range(n):
            await FallingEdge(self.dut.clk)

    async def until(self, cond, limit, what):
        start = self.cycle
        while not cond():
            assert self.cycle - start < limit, (
                f"{what} not reached in {limit} cycles, states A {self.a.states[-8:]} "
                f"B {self.b.states[-8:]}")
            await FallingEdge(self.dut.clk)
        return self.cycle - start

    def both_active(self):
        return self.a.status.get("active") == 1 and self.b.status.get("active") == 1

    async def train(self, limit=TRAIN_LIMIT):
        taken = await self.until(self.both_active, limit, "ACTIVE on both dies")
        await self.cycles(2 * MARKER_PERIOD)
        assert self.both_active(), "the link must stay up with every lane sound"
        return taken

    def check_maps(self):
        a_tx, a_rx = self.a.maps()
        b_tx, b_rx = self.b.maps()
        lm.check_maps(a_tx, b_rx, self.ab)
        lm.check_maps(b_tx, a_rx, self.ba)
        assert lm.bits(b_rx[0]) == lm.expected_map(self.ab.good_lanes())
        assert lm.bits(a_rx[0]) == lm.expected_map(self.ba.good_lanes())


def random_skew(rng):
    return [rng.randint(0, 2) for _ in range(lm.LANES)]


@cocotb.test()
async def train_through_lane_units(dut):
    """Reversal, full skew and a dead lane, trained through the lane units."""
    rng = random.Random(1)
    pair = LanePair(dut, Channel(reverse=True, skew=random_skew(rng)),
                    Channel(dead={6}, skew=random_skew(rng)))
    await pair.start(limit=TRAIN_LIMIT + 2000)
    taken = await pair.train()
    dut._log.info("trained through the lane units in %d cycles", taken)
    pair.check_maps()


@cocotb.test()
async def three_dead_lanes_through_lane_units(dut):
    """Three dead lanes give 8 lanes one way, trained through the lane units."""
    rng = random.Random(2)
    pair = LanePair(dut, Channel(dead={0, 8, 17}, skew=random_skew(rng)),
                    Channel(reverse=True, skew=random_skew(rng)))
    await pair.start(limit=TRAIN_LIMIT + 2000)
    await pair.train()
    pair.check_maps()
    assert int(dut.b_ls_rx_width8.value) == 1


@cocotb.test()
async def repair_through_lane_units(dut):
    """A mapped lane dies in ACTIVE, deskew reports it and the link repairs."""
    rng = random.Random(3)
    ab = Channel(skew=random_skew(rng))
    pair = LanePair(dut, ab, Channel(reverse=True, skew=random_skew(rng)))
    await pair.start(limit=TRAIN_LIMIT + 6 * REPAIR_LIMIT)
    await pair.train()
    for lane in (3, 10):
        ab.dead.add(lane)
        start = pair.cycle
        await pair.until(lambda: not pair.both_active(), LANE_FAIL_LIMIT * MARKER_PERIOD + 300,
                         "lane failure seen")
        detect = pair.cycle - start
        await pair.until(pair.both_active, 2 * REPAIR_LIMIT, "ACTIVE after repair")
        dut._log.info("lane %d: detected after %d cycles, ACTIVE again after %d", lane, detect,
                      pair.cycle - start)
        await pair.cycles(2 * MARKER_PERIOD)
        assert pair.both_active()
        pair.check_maps()
    assert pair.b.counts["ev_repair"] == 2 and pair.b.counts["link_init"] == 1


@cocotb.test()
async def retrain_and_far_reset_through_lane_units(dut):
    """A software retrain and a reset of one die, through the lane units."""
    rng = random.Random(4)
    pair = LanePair(dut, Channel(skew=random_skew(rng)),
                    Channel(reverse=True, dead={12}, skew=random_skew(rng)))
    await pair.start(limit=3 * TRAIN_LIMIT)
    await pair.train()
    pair.a.write("cfg_retrain_req", 1)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    pair.a.write("cfg_retrain_req", 0)
    await pair.until(lambda: not pair.both_active(), 20, "retrain start")
    taken = await pair.until(pair.both_active, 2 * REPAIR_LIMIT, "ACTIVE after retrain")
    assert taken <= REPAIR_LIMIT
    await pair.cycles(2 * MARKER_PERIOD)
    pair.check_maps()
    pair.b.write("rst_n", 0)
    await pair.cycles(10)
    pair.b.write("rst_n", 1)
    await pair.until(lambda: pair.a.counts["flush"] == 1, 2000, "flush on die A")
    await pair.train()
    pair.check_maps()
    assert pair.a.counts["link_init"] == 2 and pair.b.counts["link_init"] == 2


@cocotb.test()
async def random_events_through_lane_units(dut):
    """Resets, retrain requests and lane deaths at random times, through the lane units."""
    rng = random.Random(3)
    ab = Channel(reverse=True, dead={9}, skew=random_skew(rng))
    ba = Channel(skew=random_skew(rng))
    pair = LanePair(dut, ab, ba)
    await pair.start(limit=20 * TRAIN_LIMIT)
    await pair.train()
    for _ in range(8):
        die = pair.a if rng.random() < 0.5 else pair.b
        await pair.cycles(rng.randint(1, 3000))
        event = rng.random()
        if event < 0.4:
            die.write("rst_n", 0)
            await pair.cycles(rng.randint(1, 20))
            die.write("rst_n", 1)
        elif event < 0.7:
            die.write("cfg_retrain_req", 1)
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            die.write("cfg_retrain_req", 0)
        else:
            channel = ab if rng.random() < 0.5 else ba
            receiver = pair.b if channel is ab else pair.a
            mapped = [lane for lane in lm.bits(int(receiver.sig("ls_rx_map").value))
                      if lane not in channel.dead]
            if len(channel.good_lanes()) > 9 and mapped:
                channel.dead.add(rng.choice(mapped))
        await pair.cycles(800)
        await pair.train(limit=3 * TRAIN_LIMIT)
        pair.check_maps()


@cocotb.test()
async def response_error_through_lane_units(dut):
    """``as_rsp_err`` on die A in ACTIVE: A flushes at once and both train again through the
    lane units. With a lane fail limit of 2, B's deskew fails every lane before A's SBINIT
    request arrives, so B flushes on its way through RETRAIN into FAILED, as after a reset
    of A, and the pair trains once B's back-off ends."""
    rng = random.Random(5)
    pair = LanePair(dut, Channel(skew=random_skew(rng)), Channel(reverse=True, skew=random_skew(rng)))
    await pair.start(limit=3 * TRAIN_LIMIT)
    await pair.train()
    a, b = pair.a, pair.b
    marks = {d.name: len(d.states) for d in (a, b)}
    start = pair.cycle
    a.write("as_rsp_err", 1)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    a.write("as_rsp_err", 0)
    await pair.until(lambda: a.counts["flush"] == 1, 3, "flush on A")
    await pair.until(lambda: b.counts["flush"] == 1, 2000, "flush on B")
    far_flush = pair.cycle - start
    taken = await pair.until(pair.both_active, TRAIN_LIMIT, "ACTIVE on both dies")
    await pair.cycles(2 * MARKER_PERIOD)
    assert pair.both_active()
    pair.check_maps()
    full = [STATE_RESET, STATE_SBINIT, STATE_LANETEST, STATE_MAP, STATE_DESKEW, STATE_ACTIVE]
    assert [s for _, s in a.states[marks["a"]:]] == full, a.states
    b_visited = [s for _, s in b.states[marks["b"]:]]
    assert b_visited == [STATE_RETRAIN, STATE_FAILED] + full, b_visited
    for d in (a, b):
        assert d.counts["link_init"] == 2 and d.counts["flush"] == 1
    assert a.counts["ev_retrain"] == 0 and a.counts["ev_train_fail"] == 0
    assert b.counts["ev_retrain"] == 1 and b.counts["ev_train_fail"] == 1
    dut._log.info("far die flushed %d cycles after the pulse (states %s), both ACTIVE %d cycles "
                  "after the pulse", far_flush, b_visited, far_flush + taken)


def test_link_lanes():
    abd_runner.run(
        toplevel="tb_link_lanes",
        test_module="test_link_lanes",
        filelists=["abd_link.f"],
        test_dir=HERE,
        build_name="link_lanes",
        extra_sources=CHECKERS + LANE_SOURCES + [
            os.path.join(HERE, "tb_link_die.v"),
            os.path.join(HERE, "tb_link_lanes.v"),
        ],
    )
