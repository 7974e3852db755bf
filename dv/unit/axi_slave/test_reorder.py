"""Read reorder engine alone: tags, descriptors, R data and per-ID order."""
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import abd_runner
import slave_model as sm


class ReorderTb:
    def __init__(self, dut, seed, ids=4, err_rate=0.1, bp=0.3, gap=0.3):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ids = ids
        self.err_rate = err_rate
        self.bp = bp
        self.gap = gap
        self.errors = []
        self.cycle = 0
        self.per_id = {}
        self.tags = {}
        self.pending = []
        self.active = []
        self.desc = deque()
        self.data = deque()
        self.r_progress = {}
        self.issued = 0
        self.completed = 0
        self.allocating = True
        self.data_window = None
        self.shape = None
        self.exp_peak = 0
        cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())
        for name in ("alloc_valid", "alloc_id", "alloc_addr", "alloc_len", "alloc_size",
                     "alloc_burst", "alloc_err", "desc_valid", "desc_slot",
                     "data_count", "data_slots", "s_axi_rready", "flush", "b_pending"):
            getattr(dut, name).value = 0

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    async def reset(self):
        self.dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def new_burst(self):
        rng = self.rng
        if self.shape:
            size, length = self.shape
            return 0x100 * rng.randrange(16), length, size, sm.INCR
        while True:
            size = rng.randint(0, 6)
            burst = rng.choice([sm.INCR, sm.INCR, sm.WRAP, sm.FIXED])
            if burst == sm.INCR:
                length = rng.randint(0, 256 // (1 << size) - 1)
            elif burst == sm.WRAP:
                length = rng.choice([1, 3, 7, 15])
            else:
                length = rng.randint(0, 15)
            addr = rng.randrange(0, 0x1000 - 256)
            if burst == sm.WRAP:
                addr -= addr % (1 << size)
            if not sm.bad_burst(addr, length, size, burst):
                return addr, length, size, burst

    async def run(self, cycles):
        dut, rng = self.dut, self.rng
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.step_alloc()
            self.step_far()
            self.step_inputs()
            dut.s_axi_rready.value = int(rng.random() >= self.bp)
            await RisingEdge(dut.clk)
            self.sample()

    def step_alloc(self):
        dut, rng = self.dut, self.rng
        dut.alloc_valid.value = 0
        if not self.allocating or not int(dut.free_any.value) or rng.random() < 0.4:
            return
        tag = int(dut.alloc_tag.value)
        ident = rng.randrange(self.ids)
        addr, length, size, burst = self.new_burst()
        err = rng.random() < self.err_rate
        dut.alloc_valid.value = 1
        dut.alloc_id.value = ident
        dut.alloc_addr.value = addr
        dut.alloc_len.value = length
        dut.alloc_size.value = size
        dut.alloc_burst.value = burst
        dut.alloc_err.value = int(err)
        layout, total = sm.beat_layout(addr, length, size, burst)
        packed = bytes(rng.getrandbits(8) for _ in range(total))
        rec = {"tag": tag, "id": ident, "len": length, "layout": layout, "packed": packed,
               "err": err, "resps": [rng.choice([0, 0, 0, 1, 2, 3]) for _ in layout],
               "n": 0, "killed": False, "delivered": False, "at": self.cycle}
        self.per_id.setdefault(ident, deque()).append(rec)
        self.tags[tag] = rec
        self.issued += 1
        if not err:
            self.pending.append(rec)

    def step_far(self):
        rng = self.rng
        if self.pending and rng.random() < 0.3:
            busy = {r["id"] for r in self.active}
            heads = {}
            for k, rec in enumerate(self.pending):
                heads.setdefault(rec["id"], k)
            # The far side sees an AR a cycle after its tag was given at the
            # earliest
            choices = [k for i, k in heads.items()
                       if i not in busy and self.pending[k]["at"] < self.cycle]
            if choices:
                self.active.append(self.pending.pop(rng.choice(choices)))
        if self.active and len(self.desc) < 8 and rng.random() < 0.5:
            entries = []
            follow = len(self.data)
            want = rng.randint(1, sm.R_MAX)
            while self.active and len(entries) < want:
                rec = rng.choice(self.active)
                n = rec["n"]
                last = int(n == rec["len"])
                entries.append((rec["tag"], rec["resps"][n], last))
                for k in sm.slots_of_beat(rec["layout"], n):
                    final = last and k == (len(rec["packed"]) - 1) // 16
                    self.data.append((sm.slot_bytes(rec["packed"], k), rec, final))
                rec["n"] = n + 1
                if last:
                    self.active.remove(rec)
            self.desc.append(sm.r_desc(entries, len(self.data) - follow))

    def step_inputs(self):
        dut, rng = self.dut, self.rng
        if self.desc and rng.random() >= self.gap:
            dut.desc_valid.value = 1
            dut.desc_slot.value = self.desc[0]
        else:
            dut.desc_valid.value = 0
        count = min(8, len(self.data), rng.randint(0, 8))
        if self.data_window and (self.cycle // self.data_window) % 2 == 0:
            count = 0
        dut.data_count.value = count
        value = 0
        for k in range(count):
            value |= self.data[k][0] << (128 * k)
        dut.data_slots.value = value

    def sample(self):
        dut = self.dut
        self.exp_peak = max(self.exp_peak, int(dut.exp_count.value))
        if int(dut.desc_valid.value) and int(dut.desc_ready.value):
            self.desc.popleft()
        for _ in range(int(dut.data_take.value)):
            _, rec, final = self.data.popleft()
            if final:
                rec["delivered"] = True
        if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
            self.check_beat(int(dut.s_axi_rid.value), int(dut.s_axi_rdata.value),
                            int(dut.s_axi_rresp.value), int(dut.s_axi_rlast.value))

    def check_beat(self, ident, data, resp, last):
        queue = self.per_id.get(ident)
        if not queue:
            self.fail(f"R for id {ident} with nothing outstanding")
            return
        rec = queue[0]
        n = self.r_progress.get(ident, 0)
        err = rec["err"] or rec["killed"]
        a, lane, count, poff = rec["layout"][n]
        if err:
            want_data, want_resp = 0, sm.SLVERR
        else:
            want_data = int.from_bytes(rec["packed"][poff:poff + count], "little") << (8 * lane)
            want_resp = rec["resps"][n]
        if data != want_data or resp != want_resp:
            self.fail(f"R id {ident} tag {rec['tag']} beat {n}: resp {resp} want {want_resp}, "
                      f"data {'ok' if data == want_data else 'differs'}")
        if last != int(n == rec["len"]):
            self.fail(f"R id {ident} beat {n} last {last}")
        if n == rec["len"]:
            queue.popleft()
            self.r_progress[ident] = 0
            self.completed += 1
        else:
            self.r_progress[ident] = n + 1

    async def flush(self):
        """Drop everything in flight and kill every tag not yet complete."""
        dut = self.dut
        self.allocating = False
        await FallingEdge(dut.clk)
        dut.alloc_valid.value = 0
        dut.desc_valid.value = 0
        dut.data_count.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
            self.sample()
        await FallingEdge(dut.clk)
        for rec in self.tags.values():
            if not rec["err"] and not rec["delivered"]:
                rec["killed"] = True
        dut.flush.value = 1
        await RisingEdge(dut.clk)
        self.sample()
        await FallingEdge(dut.clk)
        dut.flush.value = 0
        await RisingEdge(dut.clk)
        self.sample()
        self.pending.clear()
        self.active.clear()
        self.desc.clear()
        self.data.clear()
        self.allocating = True

    def report(self):
        outstanding = sum(len(q) for q in self.per_id.values())
        self.dut._log.info("bursts %d completed %d outstanding %d, expect queue peak %d",
                           self.issued, self.completed, outstanding, self.exp_peak)
        if outstanding:
            self.fail(f"{outstanding} bursts never completed")
        if self.errors:
            for e in self.errors[:20]:
                self.dut._log.error(e)
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")


async def drain(tb, limit):
    tb.allocating = False
    for _ in range(limit // 100):
        await tb.run(100)
        if not any(tb.per_id.values()):
            return


@cocotb.test()
async def reorder_random(dut):
    """Interleaved descriptors and data, out-of-order IDs, R backpressure."""
    tb = ReorderTb(dut, seed=5)
    await tb.reset()
    await tb.run(12000)
    await drain(tb, 20000)
    tb.report()


@cocotb.test()
async def reorder_one_id(dut):
    """Every burst on one ID: strict issue order, no backpressure."""
    tb = ReorderTb(dut, seed=6, ids=1, bp=0.0, gap=0.0)
    await tb.reset()
    await tb.run(6000)
    await drain(tb, 20000)
    tb.report()


@cocotb.test()
async def reorder_expect_full(dut):
    """R data held back for long stretches until the expect queue is full."""
    tb = ReorderTb(dut, seed=8, ids=8, err_rate=0.0, bp=0.1)
    tb.data_window = 600
    tb.shape = (4, 15)
    await tb.reset()
    await tb.run(6000)
    tb.data_window = None
    await drain(tb, 20000)
    if tb.exp_peak < 16:
        tb.fail(f"expect queue peaked at {tb.exp_peak}, never filled")
    tb.report()


@cocotb.test()
async def reorder_flush(dut):
    """A flush in mid-traffic turns every incomplete tag into SLVERR."""
    tb = ReorderTb(dut, seed=7)
    await tb.reset()
    for _ in range(4):
        await tb.run(tb.rng.randint(200, 1500))
        await tb.flush()
    await tb.run(2000)
    await drain(tb, 20000)
    tb.report()


def run(testcase=None):
    here = os.path.dirname(__file__)
    root = os.path.abspath(os.path.join(here, "..", "..", ".."))
    abd_runner.run(
        toplevel="abd_axi_slave_reorder",
        test_module="test_reorder",
        filelists=["abd_axi_slave.f"],
        test_dir=here,
        build_name="axi_slave_reorder",
        extra_sources=[os.path.join(root, "rtl", "checkers", "abd_axi_slave_reorder_chk.sv"),
                       os.path.join(root, "rtl", "checkers", "abd_axi_slave_tags_prop_chk.sv")],
        testcase=testcase,
    )


def test_reorder():
    run()
