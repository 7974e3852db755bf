"""Master-side AXI bridge: request slots in, AXI out, response stream back."""
import os
import random
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import abd_runner
from master_model import (CT_BDESC, CT_RDESC, FIXED, INCR, SC_AR, SC_AW,
                          SC_IDLE, SC_WDATA, WRAP, Txn, active_lanes,
                          beat_addresses, decode_bdesc, decode_rdesc)

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]

AWQ, ARQ, WBUF = 32, 32, 320
RD_MAX = 12
CHECKERS = [ROOT / "rtl" / "checkers" / f"abd_axi_master{part}_chk.sv"
            for part in ("", "_reqq", "_idq", "_rsp", "_w")]
SLVERR_BASE, DECERR_BASE = 0x8000, 0x9000


def pattern(address):
    """Read data of the far memory model, byte by address."""
    return (address * 7 + (address >> 8) * 13 + 0x5A) & 0xFF


def region_resp(address):
    if SLVERR_BASE <= address < SLVERR_BASE + 0x1000:
        return 2
    if DECERR_BASE <= address < DECERR_BASE + 0x1000:
        return 3
    return 0


def random_burst(rng, write, sizes=range(7), bursts=(FIXED, INCR, WRAP),
                 errors=True, top=0x7000):
    """A legal burst of at most 256 bytes that does not cross 4 KB."""
    while True:
        size = rng.choice(list(sizes))
        step = 1 << size
        burst = rng.choice(list(bursts))
        if burst == WRAP:
            length = rng.choice([n for n in (1, 3, 7, 15) if (n + 1) * step <= 256] or [1])
            if (length + 1) * step > 256:
                continue
        else:
            length = rng.randint(0, 256 // step - 1)
        base = rng.randrange(0, top)
        if errors and rng.random() < 0.08:
            base = rng.choice([SLVERR_BASE, DECERR_BASE]) + rng.randrange(0, 0xE00)
        addr = base - base % step if burst == WRAP or rng.random() < 0.3 else base
        span = (length + 1) * step
        if burst == INCR and (addr % 4096) + span - addr % step > 4096:
            continue
        if burst != INCR and (addr % 4096) + step > 4096:
            continue
        return addr, length, size, burst


class Bench:
    def __init__(self, dut, seed, slave="model"):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.slave = slave
        # far slave side
        self.wtags = deque(range(64))
        self.rtags = deque(range(64))
        self.credit = [AWQ, ARQ, WBUF]
        self.ctrl_q = deque()
        self.data_q = deque()
        self.gap = 0
        self.flit_gap = (1, 2)
        self.ctrl_first = 0.5
        self.aw_expected = deque()
        self.ar_expected = deque()
        self.wtxn = {}
        self.rtxn = {}
        self.done_writes = 0
        self.done_reads = 0
        # response stream decode
        self.expect_slots = deque()
        self.rx_bytes = {}
        self.slots_left = {}
        self.beats_seen = {}
        self.take_policy = "random"
        self.memory = pattern
        # AXI slave model
        self.ready_prob = {"aw": 0.7, "w": 0.7, "ar": 0.7}
        self.resp_prob = 0.6
        self.w_owner = deque()
        self.w_beats = []
        self.b_wait = {}
        self.r_wait = {}
        self.b_bus = None
        self.r_bus = None
        self.flush_now = False
        self.in_reset = False
        self.resp_slots = 0
        self.data_slot_count = 0
        self.owed = 0
        self.rdesc_count = 0
        self.r_cycles = []
        self.w_cycles = []
        self.r_stalls = 0
        self.rsp_cycles = []
        self.holding = False
        self.r_delay = (1, 30)

    # Stimulus
    def new_txn(self, write, addr, length, size, burst, ident, strobe="random"):
        tags = self.wtags if write else self.rtags
        tag = tags.popleft()
        txn = Txn(write, tag, ident, addr, length, size, burst,
                  lock=self.rng.getrandbits(1), cache=self.rng.getrandbits(4),
                  prot=self.rng.getrandbits(3), qos=self.rng.getrandbits(4),
                  region=self.rng.getrandbits(4))
        if write:
            txn.data = bytes(self.rng.getrandbits(8) for _ in range(txn.total))
            if strobe == "random":
                strobe = self.rng.choice(["all", "all", "range", "bits", "none"])
            if strobe == "all":
                txn.strobe = [1] * txn.total
            elif strobe == "range":
                first = self.rng.randrange(txn.total)
                last = self.rng.randrange(first, txn.total)
                txn.strobe = [int(first <= j <= last) for j in range(txn.total)]
            elif strobe == "none":
                txn.strobe = [0] * txn.total
            else:
                txn.strobe = [self.rng.getrandbits(1) for _ in range(txn.total)]
            self.wtxn[tag] = txn
            self.aw_expected.append(txn)
            self.ctrl_q.append((SC_AW, txn.control_slot(), txn))
            txn.sent = 0
            for slot in txn.data_slots():
                self.data_q.append((slot, txn))
        else:
            self.rtxn[tag] = txn
            self.ar_expected.append(txn)
            self.ctrl_q.append((SC_AR, txn.control_slot(), txn))
            self.rx_bytes[tag] = bytearray()
            self.beats_seen[tag] = 0
        return txn

    def random_txn(self, write, ids=range(4), **kwargs):
        strobe = kwargs.pop("strobe", "random")
        addr, length, size, burst = random_burst(self.rng, write, **kwargs)
        return self.new_txn(write, addr, length, size, burst,
                            self.rng.choice(list(ids)), strobe=strobe)

    def build_flit(self):
        """Up to 15 slots, at most two AW and two AR, within credits."""
        aw = ar = 0
        ctrl = []
        for kind, slot, txn in list(self.ctrl_q)[:4]:
            if kind == SC_AW and aw < 2 and self.credit[0] > 0:
                aw += 1
                self.credit[0] -= 1
                ctrl.append((kind, slot))
            elif kind == SC_AR and ar < 2 and self.credit[1] > 0:
                ar += 1
                self.credit[1] -= 1
                ctrl.append((kind, slot))
            else:
                break
        for _ in ctrl:
            self.ctrl_q.popleft()[2].delivered = True
        room = 15 - len(ctrl)
        room = self.rng.randint(0, room) if self.rng.random() < 0.3 else room
        data = []
        while self.data_q and len(data) < room and self.credit[2] > 0:
            slot, txn = self.data_q.popleft()
            txn.sent += 1
            data.append((SC_WDATA, slot))
            self.credit[2] -= 1
        if not ctrl and not data:
            return None
        # W data keeps its order; control slots go before or after it
        if self.rng.random() < self.ctrl_first:
            chosen = ctrl + data
        else:
            chosen = data + ctrl
        idle = 15 - len(chosen)
        slots = []
        for item in chosen:
            while idle and self.rng.random() < 0.1:
                slots.append((SC_IDLE, 0))
                idle -= 1
            slots.append(item)
        slots += [(SC_IDLE, 0)] * (15 - len(slots))
        return slots

    # Response stream decode: the stream describes itself by the follow counts
    def take_slot(self, slot, rdata):
        self.resp_slots += 1
        if self.owed:
            assert rdata, "R data slot not flagged as R data"
            self.owed -= 1
            self.data_slot_count += 1
            tag = self.expect_slots.popleft()
            self.rx_bytes[tag] += slot.to_bytes(16, "little")
            self.slots_left[tag] -= 1
            self.check_read_done(tag)
            return
        assert not rdata, "descriptor expected, slot flagged as R data"
        kind = slot & 0xF
        if kind == CT_BDESC:
            entries = decode_bdesc(slot)
            assert 1 <= len(entries) <= 15
            for tag, resp in entries:
                txn = self.wtxn.get(tag)
                assert txn is not None and getattr(txn, "bresp", None) is not None, \
                    f"B for tag {tag} without a write response"
                assert resp == txn.bresp, f"tag {tag} BRESP {resp} != {txn.bresp}"
                del self.wtxn[tag]
                self.wtags.append(tag)
                self.done_writes += 1
        elif kind == CT_RDESC:
            entries = decode_rdesc(slot)
            assert 1 <= len(entries) <= RD_MAX
            assert slot >> 122 == 0, "R descriptor bits 127:122"
            follow = (slot >> 116) & 0x3F
            owed = 0
            for tag, resp, last in entries:
                txn = self.rtxn.get(tag)
                assert txn is not None, f"R descriptor for idle tag {tag}"
                beat = self.beats_seen[tag]
                assert beat < len(txn.rresp), f"tag {tag} beat {beat} ahead of the slave"
                assert resp == txn.rresp[beat], f"tag {tag} beat {beat} RRESP"
                assert last == int(beat == txn.len), f"tag {tag} beat {beat} RLAST"
                self.beats_seen[tag] = beat + 1
                count = txn.slots_completed(beat)
                owed += count
                self.slots_left[tag] = self.slots_left.get(tag, 0) + count
                self.expect_slots.extend([tag] * count)
            assert follow == owed, f"follow count {follow}, entries complete {owed} slots"
            self.owed = follow
            self.rdesc_count += 1
            if follow and self.take_policy == "hold_after_rdesc":
                self.holding = True
            for tag, _, _ in entries:
                self.check_read_done(tag)
        else:
            raise AssertionError(f"unexpected descriptor type {kind}")

    def check_read_done(self, tag):
        txn = self.rtxn.get(tag)
        if txn is None:
            return
        if self.beats_seen[tag] != txn.len + 1 or self.slots_left[tag]:
            return
        got = bytes(self.rx_bytes[tag])
        want = bytes(self.memory((a - a % 64) + lane)
                     for a in beat_addresses(txn.addr, txn.len, txn.size, txn.burst)
                     for lane in active_lanes(a, txn.size))
        assert len(got) == (txn.total + 15) // 16 * 16
        assert got[:txn.total] == want, f"read tag {tag} data"
        assert not any(got[txn.total:]), f"read tag {tag} padding"
        del self.rtxn[tag]
        del self.slots_left[tag]
        self.rtags.append(tag)
        self.done_reads += 1

    # AXI slave model
    def slave_drive(self):
        dut = self.dut
        rng = self.rng
        dut.m_axi_awready.value = int(rng.random() < self.ready_prob["aw"])
        dut.m_axi_wready.value = int(rng.random() < self.ready_prob["w"])
        dut.m_axi_arready.value = int(rng.random() < self.ready_prob["ar"])
        if self.b_bus is None and rng.random() < self.resp_prob:
            ready = [i for i, q in self.b_wait.items() if q and q[0][0] <= self.cycle]
            if ready:
                ident = rng.choice(ready)
                self.b_bus = self.b_wait[ident].popleft()[1]
        if self.b_bus is not None:
            txn = self.b_bus
            dut.m_axi_bvalid.value = 1
            dut.m_axi_bid.value = txn.id
            dut.m_axi_bresp.value = txn.bresp
        else:
            dut.m_axi_bvalid.value = 0
        if self.r_bus is None and rng.random() < self.resp_prob:
            ready = [i for i, q in self.r_wait.items() if q and q[0][0] <= self.cycle]
            if ready:
                ident = rng.choice(ready)
                txn = self.r_wait[ident][0][1]
                beat = len(txn.rresp)
                address = beat_addresses(txn.addr, txn.len, txn.size, txn.burst)[beat]
                line = address - address % 64
                data = int.from_bytes(bytes(pattern(line + k) for k in range(64)), "little")
                resp = region_resp(address)
                if resp == 0 and rng.random() < 0.03:
                    resp = 1
                txn.rresp.append(resp)
                last = beat == txn.len
                if last:
                    self.r_wait[ident].popleft()
                self.r_bus = (txn.id, data, resp, int(last))
        if self.r_bus is not None:
            ident, data, resp, last = self.r_bus
            dut.m_axi_rvalid.value = 1
            dut.m_axi_rid.value = ident
            dut.m_axi_rdata.value = data
            dut.m_axi_rresp.value = resp
            dut.m_axi_rlast.value = last
        else:
            dut.m_axi_rvalid.value = 0

    def slave_sample(self):
        dut = self.dut
        if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
            got = (int(dut.m_axi_awid.value), int(dut.m_axi_awaddr.value),
                   int(dut.m_axi_awlen.value), int(dut.m_axi_awsize.value),
                   int(dut.m_axi_awburst.value), int(dut.m_axi_awlock.value),
                   int(dut.m_axi_awcache.value), int(dut.m_axi_awprot.value),
                   int(dut.m_axi_awqos.value), int(dut.m_axi_awregion.value))
            assert self.aw_expected, f"unexpected AW {got}"
            txn = self.aw_expected.popleft()
            assert got == txn.fields(), f"AW {got} != {txn.fields()}"
            if getattr(txn, "w_early", False):
                self.schedule_b(txn)
            else:
                self.w_owner.append(txn)
        if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
            self.w_cycles.append(self.cycle)
            self.w_beats.append((int(dut.m_axi_wdata.value), int(dut.m_axi_wstrb.value),
                                 int(dut.m_axi_wlast.value)))
            if self.w_beats[-1][2]:
                self.finish_write()
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            got = (int(dut.m_axi_arid.value), int(dut.m_axi_araddr.value),
                   int(dut.m_axi_arlen.value), int(dut.m_axi_arsize.value),
                   int(dut.m_axi_arburst.value), int(dut.m_axi_arlock.value),
                   int(dut.m_axi_arcache.value), int(dut.m_axi_arprot.value),
                   int(dut.m_axi_arqos.value), int(dut.m_axi_arregion.value))
            assert self.ar_expected, f"unexpected AR {got}"
            txn = self.ar_expected.popleft()
            assert got == txn.fields(), f"AR {got} != {txn.fields()}"
            txn.rresp = []
            start = self.cycle + self.rng.randint(*self.r_delay)
            self.r_wait.setdefault(txn.id, deque()).append((start, txn))
        if self.b_bus is not None and int(dut.m_axi_bready.value):
            self.b_bus = None
        if self.r_bus is not None:
            if int(dut.m_axi_rready.value):
                self.r_bus = None
                self.r_cycles.append(self.cycle)
            else:
                self.r_stalls += 1

    def finish_write(self):
        """A whole W burst has arrived: check it against the AW it belongs to."""
        if self.w_owner:
            txn = self.w_owner.popleft()
        else:
            # AXI lets W data come before its AW, which then waits in the
            # master's AW register
            assert self.aw_expected, "W burst without an AW"
            txn = self.aw_expected[0]
            txn.w_early = True
        beats = self.w_beats
        self.w_beats = []
        assert len(beats) == txn.len + 1, f"write tag {txn.tag}: {len(beats)} beats"
        assert all(b[2] == int(n == txn.len) for n, b in enumerate(beats)), "WLAST"
        if getattr(txn, "stale", False):
            for n, (_, strb, _) in enumerate(beats):
                if n >= txn.stale_from:
                    assert strb == 0, f"stale write tag {txn.tag} beat {n} strobes"
            beats = beats[:txn.stale_from]
        for n, (lanes, mask) in enumerate(txn.expected_beats()[:len(beats)]):
            data, strb, _ = beats[n]
            assert strb == mask, \
                f"write tag {txn.tag} beat {n} strobe {strb:x} != {mask:x}"
            for lane, value in lanes.items():
                assert (data >> (8 * lane)) & 0xFF == value, \
                    f"write tag {txn.tag} beat {n} lane {lane}"
        resp = region_resp(txn.addr)
        if resp == 0 and self.rng.random() < 0.03:
            resp = 1
        txn.bresp = resp
        if not getattr(txn, "w_early", False):
            self.schedule_b(txn)

    def schedule_b(self, txn):
        start = self.cycle + self.rng.randint(1, 20)
        self.b_wait.setdefault(txn.id, deque()).append((start, txn))

    # Cycle loop
    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            # response stream
            count = int(dut.am_rsp_count.value)
            take = 0
            if count and self.credit is not None:
                if self.take_policy == "all":
                    take = count
                elif self.take_policy == "bursty":
                    # the packer stops for 150 cycles in every 400, as without credits
                    take = 0 if self.cycle % 400 < 150 else self.rng.randint(0, count)
                elif self.take_policy == "hold_after_rdesc":
                    # one slot a cycle until an R descriptor with data is taken
                    take = 0 if self.holding else 1
                else:
                    take = self.rng.randint(0, count)
                slots = int(dut.am_rsp_slots.value)
                rdata = int(dut.am_rsp_rdata.value)
                if take:
                    self.rsp_cycles.append(self.cycle)
                for k in range(take):
                    self.take_slot((slots >> (128 * k)) & ((1 << 128) - 1), rdata >> k & 1)
            dut.pk_rsp_take.value = take
            # request slots
            dut.ls_flush.value = int(self.flush_now)
            self.flush_now = False
            flit = None
            if self.gap <= 0 and self.credit is not None and not self.in_reset:
                flit = self.build_flit()
            self.gap -= 1
            if flit:
                self.gap = self.rng.randint(*self.flit_gap)
                dut.rx_flit_valid.value = 1
                dut.rx_flit_slots.value = sum(v << (128 * i) for i, (_, v) in enumerate(flit))
                dut.rx_flit_types.value = sum(t << (4 * i) for i, (t, _) in enumerate(flit))
            else:
                dut.rx_flit_valid.value = 0
            if self.slave == "model" and not self.in_reset:
                self.slave_drive()
            elif self.in_reset:
                dut.m_axi_bvalid.value = 0
                dut.m_axi_rvalid.value = 0
            await ReadOnly()
            free = int(dut.am_rcv_free.value)
            used = int(dut.am_rcv_used.value)
            if self.credit is not None:
                for i in range(3):
                    self.credit[i] += (free >> (4 * i)) & 0xF
                # sender credits plus units held never exceed the buffer; units
                # freed in this cycle still count as held until the clock edge
                for i, size in enumerate((AWQ, ARQ, WBUF)):
                    held = ((used >> (10 * i)) & 0x3FF) - ((free >> (4 * i)) & 0xF)
                    assert self.credit[i] + held <= size, f"credit overflow {self.credit} {held}"
            if self.slave == "model" and not self.in_reset:
                self.slave_sample()
            if int(dut.ls_flush.value):
                self.after_flush()

    def after_flush(self):
        """Model of a link flush: what survives, what is dropped."""
        dut = self.dut
        self.ctrl_q.clear()
        self.data_q.clear()
        stale = list(self.w_owner)
        # a beat already presented keeps its strobes
        done = len(self.w_beats) + int(int(dut.m_axi_wvalid.value) and not int(dut.m_axi_wready.value))
        for n, txn in enumerate(stale):
            # a burst can be caught by two flushes; the earlier one counts
            txn.stale_from = min(getattr(txn, "stale_from", 256), done if n == 0 else 0)
        kept = deque()
        pending = list(self.aw_expected)
        if pending and int(dut.m_axi_awvalid.value) and not int(dut.m_axi_awready.value):
            txn = pending.pop(0)
            txn.stale_from = min(getattr(txn, "stale_from", 256), 0 if stale else done)
            stale.append(txn)
            kept.append(txn)
        for txn in pending:
            if not getattr(txn, "delivered", False) or txn.sent != len(txn.data_slots()):
                break
            kept.append(txn)
        self.aw_expected = kept
        for txn in stale:
            txn.stale = True
        self.ar_expected = deque(t for t in self.ar_expected if getattr(t, "delivered", False))
        self.wtxn.clear()
        self.rtxn.clear()
        self.expect_slots.clear()
        self.slots_left.clear()
        self.owed = 0
        self.wtags = deque(list(range(32, 64)) + list(range(32)))
        self.rtags = deque(list(range(32, 64)) + list(range(32)))
        self.credit = None

    def relink(self):
        """Link initialisation: credits for the free entries only."""
        used = int(self.dut.am_rcv_used.value)
        self.credit = [AWQ - (used & 0x3FF), ARQ - ((used >> 10) & 0x3FF),
                       WBUF - ((used >> 20) & 0x3FF)]

    def idle(self):
        return (not self.ctrl_q and not self.data_q and not self.wtxn and not self.rtxn
                and not self.aw_expected and not self.ar_expected and not self.w_owner
                and not self.w_beats)


async def start(dut, seed, slave="model", limit=60000):
    bench = Bench(dut, seed, slave)
    cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())
    dut.rst_n.value = 0
    dut.rx_flit_valid.value = 0
    dut.rx_flit_slots.value = 0
    dut.rx_flit_types.value = 0
    dut.pk_rsp_take.value = 0
    dut.ls_flush.value = 0
    dut.ls_link_up.value = 1
    for name in ("awready", "wready", "bvalid", "arready", "rvalid"):
        getattr(dut, "m_axi_" + name).value = 0
    dut.m_axi_bid.value = 0
    dut.m_axi_bresp.value = 0
    dut.m_axi_rid.value = 0
    dut.m_axi_rdata.value = 0
    dut.m_axi_rresp.value = 0
    dut.m_axi_rlast.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            assert int(getattr(dut, "m_axi_" + name).value) == 0, name
        assert int(dut.am_rsp_count.value) == 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    cocotb.start_soon(bench.run())

    async def watchdog():
        while True:
            await RisingEdge(dut.clk)
            assert bench.cycle < limit, "watchdog expired"
    cocotb.start_soon(watchdog())
    return bench


async def drain(bench, limit=20000):
    start_cycle = bench.cycle
    while not bench.idle():
        await RisingEdge(bench.dut.clk)
        assert bench.cycle - start_cycle < limit, \
            f"not drained: writes {len(bench.wtxn)} reads {len(bench.rtxn)}"
    for _ in range(40):
        await RisingEdge(bench.dut.clk)
    await ReadOnly()
    assert int(bench.dut.am_rcv_used.value) == 0
    assert bench.credit == [AWQ, ARQ, WBUF]


@cocotb.test()
async def basic_full_lines(dut):
    bench = await start(dut, 1)
    bench.ready_prob = {"aw": 1.0, "w": 1.0, "ar": 1.0}
    bench.resp_prob = 1.0
    bench.take_policy = "all"
    for n in range(8):
        bench.new_txn(1, 0x1000 + 256 * n, 3, 6, INCR, n % 3, strobe="all")
        bench.new_txn(0, 0x2000 + 256 * n, 3, 6, INCR, n % 3)
    await drain(bench)
    assert bench.done_writes == 8 and bench.done_reads == 8


@cocotb.test()
async def every_size_and_burst(dut):
    bench = await start(dut, 2)
    for size in range(7):
        for burst in (FIXED, INCR, WRAP):
            for _ in range(3):
                for write in (1, 0):
                    while not (bench.wtags if write else bench.rtags):
                        await RisingEdge(dut.clk)
                    bench.random_txn(write, sizes=[size], bursts=[burst], errors=False)
    await drain(bench)


@cocotb.test()
async def strobe_kinds(dut):
    bench = await start(dut, 3)
    for kind in ("all", "range", "bits", "none") * 6:
        while not bench.wtags:
            await RisingEdge(dut.clk)
        bench.random_txn(1, strobe=kind)
    await drain(bench)


@cocotb.test()
async def random_traffic(dut):
    bench = await start(dut, 4, limit=120000)
    bench.ctrl_first = 0.3
    issued = 0
    while issued < 2000:
        write = bench.rng.getrandbits(1)
        tags = bench.wtags if write else bench.rtags
        if tags and len(bench.ctrl_q) < 40:
            bench.random_txn(write, ids=range(6))
            issued += 1
        else:
            await RisingEdge(dut.clk)
    await drain(bench, limit=60000)


@cocotb.test()
async def same_id_stress(dut):
    bench = await start(dut, 5, limit=80000)
    bench.ready_prob = {"aw": 0.9, "w": 0.9, "ar": 0.9}
    bench.resp_prob = 0.9
    issued = 0
    while issued < 400:
        write = bench.rng.getrandbits(1)
        tags = bench.wtags if write else bench.rtags
        if tags:
            bench.random_txn(write, ids=[7, 9], sizes=[5, 6], bursts=[INCR])
            issued += 1
        else:
            await RisingEdge(dut.clk)
    await drain(bench)


async def wait_delivered(bench):
    while bench.ctrl_q or bench.data_q or bench.gap > 0:
        await RisingEdge(bench.dut.clk)
    for _ in range(8):
        await RisingEdge(bench.dut.clk)


async def flush_and_relink(bench, quiet=20):
    await FallingEdge(bench.dut.clk)
    bench.flush_now = True
    for _ in range(quiet):
        await RisingEdge(bench.dut.clk)
    await ReadOnly()
    bench.relink()


@cocotb.test()
async def flush_case_two(dut):
    """Flush with an issued AW, a complete unissued AW and an incomplete one."""
    bench = await start(dut, 6)
    bench.ready_prob = {"aw": 0.0, "w": 0.0, "ar": 1.0}
    bench.resp_prob = 0.0
    first = bench.new_txn(1, 0x1000, 3, 6, INCR, 1, strobe="all")
    second = bench.new_txn(1, 0x1400, 7, 5, INCR, 2, strobe="bits")
    third = bench.new_txn(1, 0x1800, 15, 4, INCR, 3, strobe="all")
    for _ in range(11):
        bench.data_q.pop()
    bench.new_txn(0, 0x2000, 3, 6, INCR, 1)
    await wait_delivered(bench)
    await ReadOnly()
    assert int(dut.m_axi_awvalid.value) == 1
    assert (int(dut.am_rcv_used.value) & 0x3FF) == 2
    # the first burst has been read out of the W buffer into the beat pipeline
    assert (int(dut.am_rcv_used.value) >> 20) == 18 + 5
    await flush_and_relink(bench)
    # the incomplete AW and its five slots are gone; the other two remain
    assert list(bench.aw_expected) == [first, second]
    assert (int(dut.am_rcv_used.value) & 0x3FF) == 1
    assert (int(dut.am_rcv_used.value) >> 20) == 18
    await FallingEdge(dut.clk)
    bench.ready_prob = {"aw": 0.8, "w": 0.8, "ar": 0.8}
    bench.resp_prob = 0.7
    for n in range(6):
        bench.new_txn(1, 0x3000 + 0x100 * n, 3, 6, INCR, n % 3, strobe="random")
        bench.new_txn(0, 0x4000 + 0x100 * n, 3, 6, INCR, n % 3)
    await drain(bench)
    assert third not in bench.aw_expected
    assert bench.done_writes == 6 and bench.done_reads == 6


@cocotb.test()
async def flush_random(dut):
    bench = await start(dut, 7, limit=150000)
    for round_index in range(10):
        for _ in range(bench.rng.randint(100, 900)):
            write = bench.rng.getrandbits(1)
            tags = bench.wtags if write else bench.rtags
            if tags and len(bench.ctrl_q) < 30:
                bench.random_txn(write, ids=range(5))
            await RisingEdge(dut.clk)
        await flush_and_relink(bench, quiet=bench.rng.randint(8, 40))
    await drain(bench, limit=60000)


async def resets_in_traffic(dut, seed, fast):
    bench = await start(dut, seed, limit=100000)
    if fast:
        line_rate(bench)
    for round_index in range(3):
        for _ in range(bench.rng.randint(200, 600)):
            write = bench.rng.getrandbits(1)
            tags = bench.wtags if write else bench.rtags
            if tags and len(bench.ctrl_q) < 30:
                bench.random_txn(write, ids=range(5))
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        bench.in_reset = True
        dut.rst_n.value = 0
        dut.m_axi_bvalid.value = 0
        dut.m_axi_rvalid.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
            await ReadOnly()
            for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
                assert int(getattr(dut, "m_axi_" + name).value) == 0, name
            assert int(dut.am_rsp_count.value) == 0
        await FallingEdge(dut.clk)
        # fresh far side, fresh slave and a flit in the first cycle after reset
        seed = bench.rng.getrandbits(16)
        cycle = bench.cycle
        fresh = Bench(dut, seed)
        bench.__dict__.update(fresh.__dict__)
        bench.cycle = cycle
        if fast:
            line_rate(bench)
        dut.rst_n.value = 1
        bench.gap = 0
        bench.new_txn(1, 0x5000, 0, 6, INCR, 1, strobe="all")
        bench.new_txn(0, 0x5000, 3, 6, INCR, 1)
    await drain(bench, limit=60000)


@cocotb.test()
async def reset_under_traffic(dut):
    await resets_in_traffic(dut, 8, fast=False)


@cocotb.test()
async def reset_at_line_rate(dut):
    """Reset while R and W move at one beat a cycle, a flit in the first cycle after."""
    await resets_in_traffic(dut, 18, fast=True)


@cocotb.test()
async def axi_ram_slave(dut):
    """Writes then reads back through cocotbext-axi AxiRam."""
    from cocotbext.axi import AxiBus, AxiRam
    bench = await start(dut, 9, slave="ram")
    ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                 reset_active_level=False, size=2 ** 16)

    def pause(prob):
        rng = random.Random(int(prob * 100))
        while True:
            yield rng.random() < prob
    for channel in (ram.write_if.aw_channel, ram.write_if.w_channel,
                    ram.write_if.b_channel, ram.read_if.ar_channel,
                    ram.read_if.r_channel):
        channel.set_pause_generator(pause(0.3))
    image = bytearray(bytes(pattern(a) for a in range(2 ** 16)))
    ram.write(0, bytes(image))
    writes = []
    for n in range(40):
        while not bench.wtags:
            await RisingEdge(dut.clk)
        addr, length, size, burst = random_burst(bench.rng, 1, errors=False, top=0x3000)
        addr = 0x100 * n + addr % 0x40 if burst != WRAP else 0x100 * n
        length = min(length, (0x100 - addr % 0x100) // (1 << size) - 1) if burst == INCR else length
        txn = bench.new_txn(1, addr, max(length, 0), size, burst, n % 4)
        txn.bresp = 0
        writes.append(txn)
    while bench.wtxn:
        await RisingEdge(dut.clk)
    for txn in writes:
        for beat, address in enumerate(beat_addresses(txn.addr, txn.len, txn.size, txn.burst)):
            line = address - address % 64
            for j, (b, lane) in enumerate(txn.layout):
                if b == beat and txn.strobe[j]:
                    image[line + lane] = txn.data[j]
    assert ram.read(0, 0x3000) == bytes(image[:0x3000])
    bench.memory = lambda address: image[address]
    for n in range(40):
        while not bench.rtags:
            await RisingEdge(dut.clk)
        addr, length, size, burst = random_burst(bench.rng, 0, errors=False, top=0x3000)
        txn = bench.new_txn(0, addr, length, size, burst, n % 4)
        txn.rresp = [0] * (txn.len + 1)
    await drain_ram(bench)


async def drain_ram(bench):
    while bench.wtxn or bench.rtxn or bench.ctrl_q or bench.data_q:
        await RisingEdge(bench.dut.clk)


@cocotb.test()
async def outstanding_limit(dut):
    """64 writes and 64 reads outstanding, then a flush with all of them open."""
    bench = await start(dut, 11, limit=60000)
    bench.ready_prob = {"aw": 1.0, "w": 1.0, "ar": 1.0}
    bench.resp_prob = 0.0
    for n in range(64):
        bench.new_txn(1, 0x40 * n, 0, 6, INCR, n % 3, strobe="all")
        bench.new_txn(0, 0x40 * n, 0, 6, INCR, n % 3)
    while bench.aw_expected or bench.ar_expected or bench.w_owner:
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.u_wpool.used.value) == 64
    assert int(dut.u_rpool.used.value) == 64
    await flush_and_relink(bench)
    # the new link's requests wait for free entries, old responses are dropped
    await FallingEdge(dut.clk)
    for n in range(8):
        bench.new_txn(1, 0x2000 + 0x40 * n, 0, 6, INCR, 5, strobe="all")
        bench.new_txn(0, 0x2000 + 0x40 * n, 0, 6, INCR, 5)
    for _ in range(200):
        await RisingEdge(dut.clk)
    assert len(bench.aw_expected) == 8 and len(bench.ar_expected) == 8
    await FallingEdge(dut.clk)
    bench.resp_prob = 0.8
    await drain(bench)


@cocotb.test()
async def buffers_full(dut):
    """Requests stall on AXI until every credit is used, then drain."""
    bench = await start(dut, 12, limit=60000)
    bench.ready_prob = {"aw": 0.0, "w": 1.0, "ar": 0.0}
    for n in range(40):
        bench.new_txn(1, 0x100 * n, 3, 6, INCR, n % 4, strobe="bits")
        bench.new_txn(0, 0x100 * n, 3, 6, INCR, n % 4)
    peak = [0, 0, 0]
    for _ in range(400):
        await RisingEdge(dut.clk)
        await ReadOnly()
        used = int(dut.am_rcv_used.value)
        peak = [max(peak[i], (used >> (10 * i)) & 0x3FF) for i in range(3)]
    # one AW and one AR sit in the output registers, outside the queues
    assert peak[1] == ARQ and peak[2] >= WBUF - 18, peak
    await FallingEdge(dut.clk)
    bench.ready_prob = {"aw": 0.6, "w": 0.6, "ar": 0.6}
    await drain(bench)


def line_rate(bench):
    bench.ready_prob = {"aw": 1.0, "w": 1.0, "ar": 1.0}
    bench.resp_prob = 1.0
    bench.take_policy = "all"
    bench.flit_gap = (1, 1)
    bench.r_delay = (1, 4)


async def offer(bench, write, count, **kwargs):
    issued = 0
    while issued < count:
        tags = bench.wtags if write else bench.rtags
        if tags and len(bench.ctrl_q) < 8:
            bench.random_txn(write, **kwargs)
            issued += 1
        else:
            await RisingEdge(bench.dut.clk)


@cocotb.test()
async def line_rate_reads(dut):
    """Every size and burst type read back to back: RREADY stays high."""
    bench = await start(dut, 13, limit=80000)
    line_rate(bench)
    await offer(bench, 0, 600, ids=range(8), errors=False)
    await drain(bench)
    assert bench.r_stalls == 0, f"RREADY low for {bench.r_stalls} cycles with RVALID high"


@cocotb.test()
async def line_rate_writes(dut):
    """64-byte beats leave one a cycle once a burst's data is in the buffer."""
    bench = await start(dut, 14, limit=80000)
    line_rate(bench)
    for strobe in ("all", "range", "bits"):
        bench.w_cycles = []
        beats = 0
        for n in range(64):
            length = bench.rng.randint(0, 3)
            while not bench.wtags:
                await RisingEdge(dut.clk)
            bench.new_txn(1, 0x4000 + 0x100 * n, length, 6, INCR, n % 4, strobe=strobe)
            beats += length + 1
        await drain(bench)
        span = bench.w_cycles[-1] - bench.w_cycles[0] + 1
        dut._log.info("W beats with %s strobes: %d beats in %d cycles", strobe, beats, span)
        if strobe != "bits":
            assert span <= beats + 8, (strobe, beats, span)


@cocotb.test()
async def line_rate_backpressure(dut):
    """Line-rate traffic of every size and burst type with random stalls everywhere."""
    bench = await start(dut, 15, limit=150000)
    line_rate(bench)
    bench.take_policy = "bursty"
    bench.ready_prob = {"aw": 0.85, "w": 0.85, "ar": 0.85}
    bench.resp_prob = 0.85
    issued = 0
    while issued < 1500:
        write = bench.rng.getrandbits(1)
        tags = bench.wtags if write else bench.rtags
        if tags and len(bench.ctrl_q) < 12:
            bench.random_txn(write, ids=range(8))
            issued += 1
        else:
            await RisingEdge(dut.clk)
    await drain(bench, limit=60000)


@cocotb.test()
async def flush_between_descriptor_and_data(dut):
    """The packer has an R descriptor but none of its data when the link is lost."""
    bench = await start(dut, 16, limit=60000)
    line_rate(bench)
    bench.take_policy = "hold_after_rdesc"
    for n in range(6):
        bench.new_txn(0, 0x2000 + 0x100 * n, 3, 6, INCR, n % 2)
        bench.new_txn(1, 0x3000 + 0x100 * n, 3, 6, INCR, n % 2, strobe="all")
    while not bench.holding:
        await RisingEdge(dut.clk)
    for _ in range(10):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.am_rsp_count.value) > 0
    await flush_and_relink(bench)
    # nothing of the old link is offered, and the new stream starts at a descriptor
    assert int(dut.am_rsp_count.value) == 0
    await FallingEdge(dut.clk)
    bench.holding = False
    bench.take_policy = "all"
    for n in range(8):
        bench.new_txn(0, 0x5000 + 0x100 * n, 3, 6, INCR, n % 3)
    await drain(bench)
    assert bench.done_reads == 8


@cocotb.test()
async def flush_mid_burst(dut):
    """Link lost with W beats of a burst half sent and R beats of a burst half received."""
    bench = await start(dut, 17, limit=60000)
    line_rate(bench)
    bench.ready_prob = {"aw": 1.0, "w": 0.5, "ar": 1.0}
    bench.resp_prob = 0.5
    for round_index in range(6):
        for n in range(4):
            bench.new_txn(1, 0x1000 + 0x100 * n, 3, 6, INCR, n, strobe="all")
            bench.new_txn(0, 0x2000 + 0x100 * n, 3, 6, INCR, n)
        while len(bench.w_beats) != 2 or not any(len(t.rresp) == 2 for t in bench.rtxn.values()
                                                 if getattr(t, "rresp", None)):
            await RisingEdge(dut.clk)
        await flush_and_relink(bench)
        await FallingEdge(dut.clk)
    bench.ready_prob = {"aw": 1.0, "w": 1.0, "ar": 1.0}
    bench.resp_prob = 1.0
    for n in range(8):
        bench.new_txn(1, 0x6000 + 0x100 * n, 3, 6, INCR, n % 3, strobe="all")
        bench.new_txn(0, 0x7000 + 0x100 * n, 3, 6, INCR, n % 3)
    await drain(bench)


@cocotb.test()
async def request_latency(dut):
    """Cycles from a request's flit to AWVALID and ARVALID on an idle bridge.

    Cycle 0 is the cycle with rx_flit_valid high. A write counts from the
    flit that brings its last data slot, because its AW waits for the data.
    """
    bench = await start(dut, 23)
    bench.ready_prob = {"aw": 1.0, "w": 1.0, "ar": 1.0}
    bench.resp_prob = 1.0
    bench.take_policy = "all"
    bench.ctrl_first = 1.0
    seen = {}
    for write, name in ((0, "ar"), (1, "aw"), (0, "ar"), (1, "aw")):
        await drain(bench)
        bench.new_txn(write, 0x3000, 0, 6, INCR, 1, strobe="all")
        cycle = 0
        flit_cycle = None
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            cycle += 1
            assert cycle < 100, f"no {name}valid"
            if int(dut.rx_flit_valid.value):
                flit_cycle = cycle
            if int(getattr(dut, f"m_axi_{name}valid").value):
                seen.setdefault(name, set()).add(cycle - flit_cycle)
                break
    dut._log.info("request to valid: AR %s, AW %s cycles", sorted(seen["ar"]), sorted(seen["aw"]))
    # the figures of the request queues in flops
    assert seen == {"ar": {3}, "aw": {4}}, seen
    await drain(bench)


@cocotb.test()
async def throughput(dut):
    """Sustained 256-byte writes, then reads, with no backpressure: one beat a cycle."""
    bench = await start(dut, 10)
    bench.ready_prob = {"aw": 1.0, "w": 1.0, "ar": 1.0}
    bench.resp_prob = 1.0
    bench.take_policy = "all"
    bench.flit_gap = (1, 1)
    results = {}
    count = 128
    for write in (1, 0):
        slots_before = (bench.resp_slots, bench.data_slot_count)
        bench.r_cycles, bench.w_cycles, bench.rsp_cycles = [], [], []
        done = 0
        while done < count:
            tags = bench.wtags if write else bench.rtags
            if tags and len(bench.ctrl_q) < 8:
                bench.new_txn(write, 0x100 * (done % 64), 3, 6, INCR, done % 8, strobe="all")
                done += 1
            else:
                await RisingEdge(dut.clk)
        await drain(bench)
        name = "write" if write else "read"
        if write:
            # first W beat to the last one
            results[name] = (bench.w_cycles[-1] - bench.w_cycles[0] + 1) / count
        else:
            # R beats taken, and response slots handed to the packer
            results[name] = (bench.r_cycles[-1] - bench.r_cycles[0] + 1) / count
            results["read_out"] = (bench.rsp_cycles[-1] - bench.rsp_cycles[0] + 1) / count
        descriptors = (bench.resp_slots - slots_before[0]) - (bench.data_slot_count - slots_before[1])
        results["desc_" + name] = descriptors / count
    dut._log.info("cycles per 256-byte transfer: write %.2f, read %.2f in and %.2f out",
                  results["write"], results["read"], results["read_out"])
    dut._log.info("descriptor slots per transfer: write %.2f read %.2f, R stalls %d",
                  results["desc_write"], results["desc_read"], bench.r_stalls)
    # 21.3 GB/s is 64 bytes a cycle, four cycles per 256 bytes
    for name in ("write", "read", "read_out"):
        assert results[name] <= 4.0 + 8 / count, results


def test_axi_master():
    abd_runner.run(
        toplevel="abd_axi_master",
        test_module="test_axi_master",
        filelists=["abd_axi_master.f"],
        test_dir=os.path.dirname(__file__),
        build_name="axi_master_unit",
        extra_sources=CHECKERS,
    )
