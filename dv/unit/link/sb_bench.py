"""Two sideband channels back to back through a Python wire, and the far registers."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import sb_model as sb

COUNT_ADDR = 0x040
BAD_ADDR = 0xF00


class RegisterModel:
    """Registers of one die as the far die sees them. A write to COUNT_ADDR
    counts writes, BAD_ADDR answers an error, other addresses store data."""

    def __init__(self, rng):
        self.rng = rng
        self.values = {}
        self.writes = 0
        self.accesses = []
        self.pending = []

    def request(self, cycle, write, addr, wdata):
        self.accesses.append((write, addr, wdata))
        err = int(addr >= BAD_ADDR)
        if write and not err:
            if addr == COUNT_ADDR:
                self.writes += 1
            else:
                self.values[addr] = wdata
        rdata = 0
        if not write and not err:
            rdata = self.writes if addr == COUNT_ADDR else self.values.get(addr, 0)
        self.pending.append((cycle + self.rng.randint(1, 5), rdata, err))


class Side:
    def __init__(self, dut, name, rng):
        self.dut = dut
        self.name = name
        self.regs = RegisterModel(rng)
        self.messages = []
        self.responses = []
        self.sb_errors = 0
        self.breaks = []
        self.req_done = 0
        self.rsp_done = 0
        self.accepted = None

    def __getattr__(self, item):
        return getattr(self.dut, f"{self.name}_{item}")


class Bench:
    def __init__(self, dut, bit_time=4, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cfg_bit_time = bit_time
        self.bit_time = sb.bit_time_in_use(bit_time)
        self.a = Side(dut, "a", self.rng)
        self.b = Side(dut, "b", self.rng)
        self.ab = sb.Wire(bit_time)
        self.ba = sb.Wire(bit_time)
        self.cycle = 0
        self.limit = 0
        self.slip_ab = None
        self.slip_ba = None

    async def start(self, limit):
        self.limit = limit
        cocotb.start_soon(Clock(self.dut.clk, 3, unit="ns").start())
        for s in (self.a, self.b):
            s.rst_n.value = 0
            s.sb_rx.value = 1
            s.cfg_sb_bit_time.value = self.cfg_bit_time
            s.rg_rw_req_valid.value = 0
            s.rg_rw_req_write.value = 0
            s.rg_rw_req_addr.value = 0
            s.rg_rw_req_wdata.value = 0
            s.rg_ra_rsp_valid.value = 0
            s.rg_ra_rsp_rdata.value = 0
            s.rg_ra_rsp_err.value = 0
            s.lt_req_valid.value = 0
            s.lt_req_msg.value = 0
            s.lt_rsp_valid.value = 0
            s.lt_rsp_msg.value = 0
            s.lt_open.value = 1
            s.lt_restart.value = 0
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        self.a.rst_n.value = 1
        self.b.rst_n.value = 1
        cocotb.start_soon(self.run())

        # Each die hears the other once, as the ltsm makes sure of before the session opens,
        # and the lines start counting frames afterwards
        cocotb.start_soon(self.send_training(self.b, sb.TYPE_SBINIT_REQ << 60))
        await self.send_training(self.a, sb.TYPE_SBINIT_REQ << 60)
        await self.until(lambda: self.a.messages and self.b.messages, 4 * sb.FRAME_BITS * self.bit_time)
        await self.cycles(self.bit_time + 4)
        self.ab = sb.Wire(self.bit_time)
        self.ba = sb.Wire(self.bit_time)
        for s in (self.a, self.b):
            s.messages.clear()
            s.req_done = 0
            s.rsp_done = 0

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            assert self.cycle < self.limit, "watchdog: test ran too long"
            to_b = self.ab.step(int(self.a.sb_tx.value))
            to_a = self.ba.step(int(self.b.sb_tx.value))
            self.b.sb_rx.value = self.slip_ab.step(to_b) if self.slip_ab else to_b
            self.a.sb_rx.value = self.slip_ba.step(to_a) if self.slip_ba else to_a
            for s in (self.a, self.b):
                self.sample(s)

    def sample(self, s):
        if int(s.sb_msg_valid.value):
            s.messages.append((self.cycle, int(s.sb_msg.value)))
        if int(s.sb_rw_rsp_valid.value):
            s.responses.append((self.cycle, int(s.sb_rw_rsp_rdata.value), int(s.sb_rw_rsp_err.value)))
        if int(s.ev_sb_err.value):
            s.sb_errors += 1
        if int(s.sb_break.value):
            s.breaks.append(self.cycle)
        s.req_done += int(s.sb_lt_req_done.value)
        s.rsp_done += int(s.sb_lt_rsp_done.value)
        if int(s.sb_ra_req_valid.value):
            s.regs.request(self.cycle, int(s.sb_ra_req_write.value), int(s.sb_ra_req_addr.value),
                           int(s.sb_ra_req_wdata.value))
        s.rg_ra_rsp_valid.value = 0
        due = [p for p in s.regs.pending if p[0] <= self.cycle]
        if due:
            s.regs.pending.remove(due[0])
            s.rg_ra_rsp_valid.value = 1
            s.rg_ra_rsp_rdata.value = due[0][1]
            s.rg_ra_rsp_err.value = due[0][2]

    async def cycles(self, n):
        for _ in range(n):
            await FallingEdge(self.dut.clk)

    async def until(self, cond, limit):
        for _ in range(limit):
            if cond():
                return
            await FallingEdge(self.dut.clk)
        assert cond(), "condition not reached"

    async def send_training(self, s, msg, response=False):
        valid, ready = (s.lt_rsp_valid, s.sb_lt_rsp_ready) if response else (s.lt_req_valid, s.sb_lt_req_ready)
        (s.lt_rsp_msg if response else s.lt_req_msg).value = msg
        valid.value = 1
        while True:
            await ReadOnly()
            taken = int(ready.value)
            await FallingEdge(self.dut.clk)
            if taken:
                break
        valid.value = 0

    async def remote(self, s, write, addr, wdata=0, limit=20000):
        """One register request through the window; returns (rdata, err)."""
        before = len(s.responses)
        s.rg_rw_req_write.value = write
        s.rg_rw_req_addr.value = addr
        s.rg_rw_req_wdata.value = wdata
        s.rg_rw_req_valid.value = 1
        while True:
            await ReadOnly()
            taken = int(s.sb_rw_req_ready.value)
            await FallingEdge(self.dut.clk)
            if taken:
                break
        s.rg_rw_req_valid.value = 0
        s.accepted = self.cycle
        await self.until(lambda: len(s.responses) > before, limit)
        await self.cycles(self.bit_time * sb.FRAME_BITS * 2)
        assert len(s.responses) == before + 1, "one request, one response"
        _, rdata, err = s.responses[-1]
        return rdata, err
