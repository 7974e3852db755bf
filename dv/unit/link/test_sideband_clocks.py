"""Two sideband channels on clocks of their own, line to line, at the small bit times and across resets."""
import os
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import abd_runner
import sb_model as sb
from abd_tb_axi import Sig

HERE = os.path.dirname(__file__)
CHECKERS = [os.path.join(HERE, "..", "..", "..", "rtl", "checkers", name)
            for name in ("abd_sideband_chk.sv", "abd_sideband_prop_chk.sv", "abd_ltsm_chk.sv")]

# Periods 100 ppm apart
FAST_FS = 3_000_000
SLOW_FS = 3_000_300

MESSAGE_COUNT = 3000
CUT_COUNT = 1000
READY_LIMIT = 4000


def random_training_msg(rng):
    kind = rng.choice([sb.TYPE_LT_REQ, sb.TYPE_MAP_REQ, sb.TYPE_ALN_REQ, sb.TYPE_LT_RSP])
    return (kind << 60) | rng.getrandbits(60)


class Die:
    """One sideband channel, stepped on its own clock at every falling edge."""

    def __init__(self, dut, name, period):
        self.dut = dut
        self.name = name
        self.period = period
        self.clk = self.port("clk")
        self.rst_n = self.port("rst_n")
        self.msg_valid = Sig(self.port("sb_msg_valid"))
        self.msg = Sig(self.port("sb_msg"))
        self.sb_err = Sig(self.port("ev_sb_err"))
        self.ra_valid = Sig(self.port("sb_ra_req_valid"))
        self.rsp_valid = Sig(self.port("sb_rw_rsp_valid"))
        self.tx = Sig(self.port("sb_tx"))
        self.req_valid = self.port("lt_req_valid")
        self.req_msg = self.port("lt_req_msg")
        self.req_ready = Sig(self.port("sb_lt_req_ready"))
        self.cycle = 0
        self.limit = 0
        self.messages = []
        self.errors = []
        self.other = []
        self.line = None
        self.following = False

    def port(self, item):
        return getattr(self.dut, f"{self.name}_{item}")

    async def edge(self):
        """Next falling edge, with what the channel gave in the cycle before it."""
        await FallingEdge(self.clk)
        self.cycle += 1
        assert self.cycle < self.limit, f"{self.name}: watchdog, test still running after {self.limit} cycles"
        if self.msg_valid.get():
            self.messages.append((self.cycle, self.msg.get()))
        if self.sb_err.get():
            self.errors.append(self.cycle)
        if self.ra_valid.get():
            self.other.append((self.cycle, "sb_ra_req_valid"))
        if self.rsp_valid.get():
            self.other.append((self.cycle, "sb_rw_rsp_valid"))
        if self.line is not None:
            self.line.step(self.tx.get())

    async def follow(self):
        self.following = True
        while True:
            await self.edge()

    async def send(self, msg, limit=READY_LIMIT):
        """Offer one training request until the channel takes it; returns the cycles waited.

        Call it at a falling edge of the die's own clock.
        """
        self.req_msg.value = msg
        self.req_valid.value = 1
        waited = 0
        while True:
            await ReadOnly()
            taken = self.req_ready.get()
            if self.following:
                await FallingEdge(self.clk)
            else:
                await self.edge()
            if taken:
                break
            waited += 1
            assert waited < limit, f"{self.name}: training request not taken within {limit} cycles"
        self.req_valid.value = 0
        return waited


class Pair:
    def __init__(self, dut, bit_time, a_period, b_period, seed):
        self.dut = dut
        self.bit_time = bit_time
        self.rng = random.Random(seed)
        self.a = Die(dut, "a", a_period)
        self.b = Die(dut, "b", b_period)

    async def start(self, limit):
        for die in (self.a, self.b):
            die.limit = limit
            cocotb.start_soon(Clock(die.clk, die.period, unit="fs").start())
            die.rst_n.value = 0
            die.port("cfg_sb_bit_time").value = self.bit_time
            for item in ("rg_rw_req_valid", "rg_rw_req_write", "rg_rw_req_addr", "rg_rw_req_wdata",
                         "rg_ra_rsp_valid", "rg_ra_rsp_rdata", "rg_ra_rsp_err", "lt_req_valid", "lt_req_msg",
                         "lt_rsp_valid", "lt_rsp_msg", "lt_restart"):
                die.port(item).value = 0
            die.port("lt_open").value = 1
        await ClockCycles(self.a.clk, 4)
        self.a.rst_n.value = 1
        self.b.rst_n.value = 1
        cocotb.start_soon(self.b.follow())

        # Each die hears the other once before the test starts counting
        cocotb.start_soon(self.b_sbinit())
        await self.a.edge()
        await self.a.send(sb.TYPE_SBINIT_REQ << 60)
        while not (self.a.messages and self.b.messages):
            await self.a.edge()
        for _ in range(4):
            await self.a.edge()
        self.a.messages.clear()
        self.b.messages.clear()
        self.a.line = sb.Wire(self.bit_time)

    async def b_sbinit(self):
        await FallingEdge(self.b.clk)
        await self.b.send(sb.TYPE_SBINIT_REQ << 60)

    async def frame_start(self):
        """Cycle of A in which its line falls for a start bit."""
        while True:
            await self.a.edge()
            if not self.a.tx.get():
                return self.a.cycle


def describe(sent, received):
    """Short account of the difference between two message lists."""
    missing = [i for i, m in enumerate(sent) if m not in received]
    extra = [m for m in received if m not in sent]
    text = f"{len(received)} delivered, {len(missing)} of {len(sent)} never arrived"
    if missing:
        text += f" (first at index {missing[0]})"
    if extra:
        closest = [min(bin(m ^ s).count("1") for s in sent) for m in extra]
        text += f", {len(extra)} never sent, differing from the nearest sent message in {closest[:8]} bits"
    return text


async def stream(dut, bit_time, a_period, b_period):
    """Training requests back to back from A, each one delivered once, in order and exact at B."""
    pair = Pair(dut, bit_time, a_period, b_period, seed=3000 + bit_time + (a_period > b_period))
    frame_cycles = sb.FRAME_BITS * sb.bit_time_in_use(bit_time)
    await pair.start(limit=(MESSAGE_COUNT + 20) * (frame_cycles + 20))
    sent = [random_training_msg(pair.rng) for _ in range(MESSAGE_COUNT)]
    for msg in sent:
        await pair.a.send(msg)
    for _ in range(3 * frame_cycles):
        await pair.a.edge()

    received = [m for _, m in pair.b.messages]
    line = [sb.decode(samples) for _, samples in pair.a.line.frames]
    dut._log.info("bit time %d, A period %d fs, B period %d fs: %d frames on A's line, B delivered %d "
                  "messages and %d sb errors", bit_time, a_period, b_period, len(line), len(received),
                  len(pair.b.errors))
    assert line == sent, f"A's line: {describe(sent, line)}"
    assert received == sent, f"B: {describe(sent, received)}, {len(pair.b.errors)} ev_sb_err pulses"
    assert not pair.b.errors, f"B: {len(pair.b.errors)} ev_sb_err pulses, the first at cycle {pair.b.errors[0]}"
    assert not pair.b.other, f"B: {pair.b.other[:4]}"


@cocotb.test()
async def stream_bit_time_2_fast(dut):
    """Bit time 2, A's clock 100 ppm fast of B's."""
    await stream(dut, 2, FAST_FS, SLOW_FS)


@cocotb.test()
async def stream_bit_time_3_fast(dut):
    await stream(dut, 3, FAST_FS, SLOW_FS)


@cocotb.test()
async def stream_bit_time_4_fast(dut):
    await stream(dut, 4, FAST_FS, SLOW_FS)


@cocotb.test()
async def stream_bit_time_2_slow(dut):
    """Bit time 2, A's clock 100 ppm slow of B's."""
    await stream(dut, 2, SLOW_FS, FAST_FS)


@cocotb.test()
async def stream_bit_time_3_slow(dut):
    await stream(dut, 3, SLOW_FS, FAST_FS)


@cocotb.test()
async def stream_bit_time_4_slow(dut):
    await stream(dut, 4, SLOW_FS, FAST_FS)


def cut_images(msg, first):
    """Bits of a frame cut in bit ``first``, as the far receiver may sample them."""
    bits = sb.frame_bits(msg)
    return [bits[:k] + [1] * (sb.FRAME_BITS - k) for k in (first, first + 1)]


def pick_cut(rng, bit_time):
    """A message and the first cycle of its frame with the line forced high.

    The cut lands before the stop bit, and the frame with every bit from the cut
    on high must not be a good frame, because the far die cannot tell it from a
    whole one.
    """
    while True:
        msg = random_training_msg(rng)
        high_from = rng.randint(1, (sb.FRAME_BITS - 2) * bit_time - 1)
        if all(sb.decode(image) is None for image in cut_images(msg, high_from // bit_time)):
            return msg, high_from


@cocotb.test()
async def reset_cuts_frames(dut):
    """Frames of A cut by a reset of A: B delivers the whole frames after each reset and nothing else."""
    bit_time = 4
    pair = Pair(dut, bit_time, FAST_FS, SLOW_FS, seed=4004)
    rng = pair.rng
    frame_cycles = sb.FRAME_BITS * bit_time
    await pair.start(limit=CUT_COUNT * (2 * frame_cycles + READY_LIMIT // 4) + 20000)
    a = pair.a
    whole = []
    cut = []
    waits = []
    lengths = []

    for _ in range(CUT_COUNT):
        msg, high_from = pick_cut(rng, bit_time)
        await a.send(msg)
        cut.append(msg)
        start = await pair.frame_start()

        # The reset is sampled at the next rising edge, so the line is high from the cycle after
        while a.cycle < start + high_from - 1:
            await a.edge()
        length = rng.randint(1, 16)
        lengths.append(length)
        a.rst_n.value = 0
        for _ in range(length):
            await a.edge()
        a.rst_n.value = 1

        msg = random_training_msg(rng)
        waits.append(await a.send(msg))
        whole.append(msg)
        start = await pair.frame_start()
        while a.cycle < start + frame_cycles + 1:
            await a.edge()

    for _ in range(2 * frame_cycles):
        await a.edge()
    received = [m for _, m in pair.b.messages]
    never_sent = [m for m in received if m not in whole and m not in cut]
    from_cut = [m for m in received if m in cut and m not in whole]
    dut._log.info("%d frames cut by resets of %d to %d cycles, new frame taken %d to %d cycles after the "
                  "reset; B delivered %d messages, %d of them never sent and %d cut, with %d ev_sb_err pulses",
                  CUT_COUNT, min(lengths), max(lengths), min(waits), max(waits), len(received),
                  len(never_sent), len(from_cut), len(pair.b.errors))
    assert not never_sent, f"B delivered {len(never_sent)} messages that were never sent: {describe(whole, received)}"
    assert not from_cut, f"B delivered {len(from_cut)} messages of cut frames"
    assert received == whole, f"B: {describe(whole, received)}"
    assert not pair.b.other, f"B: {pair.b.other[:4]}"


CASES = ["stream_bit_time_2_fast", "stream_bit_time_3_fast", "stream_bit_time_4_fast",
         "stream_bit_time_2_slow", "stream_bit_time_3_slow", "stream_bit_time_4_slow", "reset_cuts_frames"]


@pytest.mark.parametrize("case", CASES)
def test_sideband_clocks(case):
    abd_runner.run(
        toplevel="tb_sideband_clocks",
        test_module="test_sideband_clocks",
        filelists=["abd_link.f"],
        test_dir=HERE,
        build_name="link_sideband_clocks",
        extra_sources=CHECKERS + [os.path.join(HERE, "tb_sideband_clocks.v")],
        testcase=case,
        timescale=("1ns", "1fs"),
    )
