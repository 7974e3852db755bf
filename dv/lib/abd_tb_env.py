"""Two-adapter environment: clocks, resets, lane channel, AXI hosts, far memories, APB and monitors."""
import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBus, AxiRam

from abd_tb_apb import ApbDriver
from abd_tb_axi import (FIXED, INCR, WRAP, AxiHost, Burst, FarMemory, Sig, fill_write,
                        random_legal_burst)
from abd_tb_channel import LaneChannel, ReadyGaps
from abd_tb_cover import cover
from abd_tb_figure import FigureShortfall
from abd_tb_model import SIDES, AddressBook, RefModel, other

PERIOD_FS = 3_000_000
PPM_PERIOD_FS = 3_000_300
MEM_SIZE = 1 << 20

# Register map, as the software header gives it
R_ID = 0x000
R_STATUS = 0x008
R_SCRATCH = 0x090
R_UNMAPPED = 0x0FC
ID_VALUE = 0xABD20100
STATUS_STATE_MASK = 0xF
LS_ACTIVE = 5

# Outputs that must be low while a die is in reset
RESET_QUIET = ("s_axi_awready", "s_axi_wready", "s_axi_bvalid", "s_axi_arready", "s_axi_rvalid",
               "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
               "s_stream_ready", "m_stream_valid", "s_det_ready", "m_det_valid", "tp_sched_ready",
               "s_apb_pready", "tp_event")

# Outputs of the later classes, which stay idle while their inputs are idle
LATER_QUIET = ("m_stream_valid", "m_det_valid", "tp_event")


def seed_offset():
    """ABD_TB_SEED moves every seed of a test, to explore beyond the fixed default."""
    return int(os.environ.get("ABD_TB_SEED", "0"))


def soak():
    return os.environ.get("ABD_SOAK", "") not in ("", "0")


class TbEnv:
    """Both dies, the channel between them and the models around them."""

    def __init__(self, dut, seed=1, ppm=False, latency=8, memory=("far", "far"),
                 max_latency=6000, ready_gaps=(2000, 4000)):
        self.dut = dut
        self.log = logging.getLogger("cocotb.tb")
        seed += 1000 * seed_offset()
        self.rng = random.Random(seed)
        self.seed = seed
        self.period = {"a": PERIOD_FS, "b": PPM_PERIOD_FS if ppm else PERIOD_FS}
        self.clock = {"a": dut.clk_a, "b": dut.clk_b}
        self.reset_n = {"a": dut.rst_n_a, "b": dut.rst_n_b}
        self.channel = {
            "a": LaneChannel("a to b", self.period["a"], random.Random(seed * 7 + 1), latency),
            "b": LaneChannel("b to a", self.period["b"], random.Random(seed * 7 + 2), latency),
        }
        self.gaps = {side: ReadyGaps(random.Random(seed * 7 + 3 + i), *ready_gaps)
                     for i, side in enumerate(SIDES)}
        self.cycles = {side: 0 for side in SIDES}
        self.in_reset = {side: True for side in SIDES}
        self.reset_count = {side: 0 for side in SIDES}
        self.memory = {side: bytearray(random.Random(seed * 11 + i).randbytes(MEM_SIZE))
                       for i, side in enumerate(SIDES)}
        self.model = RefModel(self.memory, MEM_SIZE, min_remote=2 * latency,
                              max_latency=max_latency, log=self.log)
        self.book = {side: AddressBook(MEM_SIZE - 1) for side in SIDES}
        self.model.on_done = self._released
        self.hosts = {}
        self.far = {}
        self.apb = {side: ApbDriver(self, side) for side in SIDES}
        self.memory_kind = dict(zip(SIDES, memory))
        self.failures = []

    # Start-up
    async def start(self, reset_cycles=20):
        dut = self.dut
        for side in SIDES:
            self._idle_inputs(side)
        dut.sb_cut_ab.value = 0
        dut.sb_cut_ba.value = 0
        for side in SIDES:
            self.reset_n[side].value = 0
            getattr(dut, f"{side}_phy_tx_ready").value = 0
            getattr(dut, f"{side}_phy_rx_valid").value = 0
            getattr(dut, f"{side}_phy_rx_data").value = 0
        cocotb.start_soon(Clock(self.clock["a"], self.period["a"], unit="fs").start())
        cocotb.start_soon(Clock(self.clock["b"], self.period["b"], unit="fs").start())
        for side in SIDES:
            host = AxiHost(dut, f"{side}_s_axi", self.clock[side], self.reset_n[side],
                           self.model, random.Random(self.seed * 13 + ord(side)), side)
            self.hosts[side] = host
            if self.memory_kind[side] == "far":
                far = FarMemory(dut, f"{side}_m_axi", self.clock[side], self.reset_n[side],
                                self.memory[side], random.Random(self.seed * 17 + ord(side)),
                                f"far {side}", self.model, side)
                self.far[side] = far
            else:
                self.model.tracked[side] = False
                ram = AxiRam(AxiBus.from_prefix(dut, f"{side}_m_axi"), self.clock[side],
                             self.reset_n[side], reset_active_level=False, size=MEM_SIZE)
                ram.write(0, bytes(self.memory[side]))
                self.far[side] = ram
            self.apb[side].start()
            cocotb.start_soon(self._die_loop(side))
        for side in SIDES:
            cocotb.start_soon(self._hold_reset(side, reset_cycles))
        await ClockCycles(self.clock["a"], reset_cycles + 2)

    def _idle_inputs(self, side):
        dut = self.dut
        for name in ("s_stream_valid", "s_stream_data", "m_stream_ready", "s_det_valid",
                     "s_det_data", "tp_sched_valid", "tp_sched_idx", "tp_sched_time"):
            getattr(dut, f"{side}_{name}").value = 0
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, f"{side}_s_apb_{name}").value = 0

    async def _hold_reset(self, side, cycles):
        self.reset_n[side].value = 0
        self.in_reset[side] = True
        await ClockCycles(self.clock[side], cycles)
        self.reset_n[side].value = 1
        await RisingEdge(self.clock[side])
        self.in_reset[side] = False

    # Everything that runs on a die's clock, in one coroutine to keep Python cheap
    async def _die_loop(self, side):
        dut = self.dut
        clock = self.clock[side]
        reset = self.reset_n[side]
        tx_data = Sig(getattr(dut, f"{side}_phy_tx_data"))
        tx_ready = Sig(getattr(dut, f"{side}_phy_tx_ready"))
        rx_data = Sig(getattr(dut, f"{side}_phy_rx_data"))
        rx_valid = Sig(getattr(dut, f"{side}_phy_rx_valid"))
        outgoing = self.channel[side]
        incoming = self.channel[other(side)]
        gaps = self.gaps[side]
        host = self.hosts[side]
        far = self.far[side] if isinstance(self.far[side], FarMemory) else None
        quiet = [Sig(getattr(dut, f"{side}_{name}")) for name in RESET_QUIET]
        later = [Sig(getattr(dut, f"{side}_{name}")) for name in LATER_QUIET]
        ready = 0
        reset_edges = 0
        loud = set()
        while True:
            await RisingEdge(clock)
            now = get_sim_time("fs")
            self.cycles[side] += 1
            in_reset = not reset.value

            # Lanes
            if in_reset:
                outgoing.sender_reset()
            if ready:
                outgoing.send(tx_data.get(), now)
            ready = gaps.next()
            tx_ready.set(ready)
            word = incoming.receive(now)
            if word is None:
                rx_valid.set(0)
            else:
                rx_data.set(word)
                rx_valid.set(1)

            # AXI models
            host.step(in_reset)
            if far is not None:
                far.step(in_reset)

            # Outputs quiet in reset, checked from the second edge with reset low
            if in_reset:
                reset_edges += 1
                if reset_edges >= 2:
                    for signal in quiet:
                        if signal.get():
                            loud.add(signal.handle._name)
                    if tx_data.get():
                        loud.add(tx_data.handle._name)
                continue
            if loud:
                self._fail(f"{side}: high during reset: {sorted(loud)}")
            reset_edges = 0
            for signal in later:
                if signal.get():
                    self._fail(f"{side}: {signal.handle._name} active with idle inputs, "
                               f"cycle {self.cycles[side]}")

    def _fail(self, message):
        self.log.error(message)
        self.failures.append(message)
        raise AssertionError(message)

    def _short(self, message):
        """A measured figure missed its target, the one failure an expected-failure mark accepts."""
        self.log.error(message)
        self.failures.append(message)
        raise FigureShortfall(message)

    async def wait_cycles(self, cycles, side="a"):
        """Wait about ``cycles`` cycles of a die without waking on every edge."""
        await Timer(cycles * self.period[side], unit="fs")
        await RisingEdge(self.clock[side])

    # Reset of one die alone
    async def reset_die(self, side, cycles=16, survivor_window=20000):
        self.reset_count[side] += 1
        cover(f"reset_{side}_alone")
        survivor_cycle = self.hosts[other(side)].cycle
        self.model.flush(side, self.hosts, survivor_cycle + survivor_window)
        self.reset_n[side].value = 0
        self.in_reset[side] = True
        await ClockCycles(self.clock[side], cycles)
        self.reset_n[side].value = 1
        self.in_reset[side] = False

    # Registers
    async def read_reg(self, side, address):
        return await self.apb[side].read(address)

    async def link_state(self, side):
        return (await self.read_reg(side, R_STATUS)) & STATUS_STATE_MASK

    async def wait_link_up(self, limit=60000, poll=256):
        """Poll STATUS on both dies until both report ACTIVE."""
        start = self.cycles["a"]
        up = {side: False for side in SIDES}
        while not all(up.values()):
            if self.cycles["a"] - start > limit:
                self._fail(f"link not up after {limit} cycles, states "
                           f"{[await self.link_state(s) for s in SIDES]}")
            for side in SIDES:
                if not up[side]:
                    up[side] = (await self.link_state(side)) == LS_ACTIVE
            await self.wait_cycles(poll)
        self.log.info("link up on both dies at cycle %d", self.cycles["a"])
        return self.cycles["a"] - start

    # Traffic
    def _released(self, item):
        if getattr(item, "lines", None) is not None:
            self.book[other(item.host)].release(item)
            item.lines = None

    def try_queue(self, side, item):
        """Queue a request if the address book allows it now."""
        book = self.book[other(side)]
        if item.local_error():
            item.lines = None
            self.hosts[side].queue(item)
            return True
        lines = book.lines(item)
        if not book.can_issue(item, lines):
            return False
        book.take(item, lines)
        item.host = side
        self.hosts[side].queue(item)
        return True

    async def drain(self, limit):
        """Wait until every request has its response, then check the far memories."""
        start = self.cycles["a"]
        while any(host.pending() for host in self.hosts.values()) or self.model.outstanding_count():
            if self.cycles["a"] - start > limit:
                self.model.check_idle()
                self._fail(f"hosts still busy after {limit} cycles: "
                           f"{[h.pending() for h in self.hosts.values()]}")
            await self.wait_cycles(64)
        await self.wait_cycles(200)
        self.model.check_idle()
        self.check_memories()
        for far in self.far.values():
            if isinstance(far, FarMemory) and far.errors:
                self._fail("; ".join(far.errors[:4]))

    def check_memories(self):
        for side in SIDES:
            far = self.far[side]
            if isinstance(far, FarMemory):
                actual = far.memory
            else:
                actual = bytearray(far.read(0, MEM_SIZE))
            self.model.check_memory(side, actual)

    def summary(self):
        lines = [f"pending requests a {self.hosts['a'].pending()} b {self.hosts['b'].pending()}, "
                 f"responses outstanding {self.model.outstanding_count()}"]
        for side in SIDES:
            lat = self.model.latencies[side]
            mean = sum(lat) / len(lat) if lat else 0
            lines.append(f"{side}: {self.model.delivered[side]} responses, {self.model.read_beats[side]} "
                         f"read beats, latency mean {mean:.0f} max {max(lat) if lat else 0} cycles, "
                         f"{self.channel[side].errors_injected} bit errors injected, "
                         f"{self.gaps[side].gaps} ready gaps, channel depth {self.channel[side].max_depth}")
            if self.channel[side].monitor is not None:
                lines.append(self.channel[side].monitor.summary())
        return "\n".join(lines)


async def watchdog(env, cycles):
    """Fail the test if it runs past ``cycles`` cycles of die a."""
    await Timer(cycles * env.period["a"], unit="fs")
    env.log.error(env.summary())
    env._fail(f"watchdog: test still running after {cycles} cycles")


class RandomTraffic:
    """Random legal bursts and optional local errors from one host, within the address book."""

    def __init__(self, env, side, count, seed, ids=range(16), base=0x10000, span=0x40000,
                 write_share=0.5, max_bytes=256, bursts=None, error_share=0.0, high=0,
                 narrow=False, sparse=0.2):
        self.env = env
        self.side = side
        self.count = count
        self.rng = random.Random(seed + 1000 * seed_offset())
        self.ids = list(ids)
        self.base = base
        self.span = span
        self.write_share = write_share
        self.max_bytes = max_bytes
        self.bursts = bursts
        self.error_share = error_share
        self.high = high
        self.narrow = narrow
        self.sparse = sparse
        self.queued = 0
        self.blocked = 0

    def make(self):
        rng = self.rng
        write = rng.random() < self.write_share
        ident = rng.choice(self.ids)
        if self.error_share and rng.random() < self.error_share:
            return error_burst(rng, write, ident, self.base, self.span, self.high)
        kwargs = {}
        if self.bursts:
            kwargs["bursts"] = self.bursts
        item = random_legal_burst(rng, write, ident, self.base, self.base + self.span,
                                  self.max_bytes, **kwargs)
        if self.narrow and rng.random() < 0.5:
            item = narrow_burst(rng, write, ident, self.base, self.span)
        if write:
            fill_write(rng, item, self.sparse)
        item.addr |= self.high
        return item

    async def run(self, limit=160):
        host = self.env.hosts[self.side]
        while self.queued < self.count:
            if host.pending() >= limit:
                await self.env.wait_cycles(8, self.side)
                continue
            # A request that would overlap a conflicting one is dropped and another drawn
            if self.env.try_queue(self.side, self.make()):
                self.queued += 1
            else:
                self.blocked += 1
                if self.blocked % 8 == 0:
                    await self.env.wait_cycles(4, self.side)


def narrow_burst(rng, write, ident, base, span):
    """A 256-byte burst of narrow beats (length times size is exactly 256)."""
    size = 1 << rng.randint(0, 3)
    beats = 256 // size
    burst = INCR
    if beats <= 16 and rng.random() < 0.5:
        burst = rng.choice((WRAP, FIXED))
    while True:
        if burst == WRAP:
            addr = rng.randrange(base, base + span - 512, size)
        else:
            addr = rng.randrange(base, base + span - 512)
        item = Burst(write, ident, addr, beats, size, burst, cache=rng.randrange(16),
                     prot=rng.randrange(8), qos=rng.randrange(16), region=rng.randrange(16))
        if not item.crosses_4k():
            break
    if write:
        fill_write(rng, item)
    return item


def error_burst(rng, write, ident, base, span, high=0):
    """A burst that the near adapter must refuse: over 256 bytes or across 4 KB."""
    if rng.random() < 0.5:
        size = 1 << rng.randint(2, 6)
        beats = rng.randint(256 // size + 1, min(256, 4096 // size))
        addr = rng.randrange(base, base + span) & ~0xFFF
        item = Burst(write, ident, addr | high, beats, size, INCR)
    else:
        size = 1 << rng.randint(3, 6)
        beats = rng.randint(2, max(2, 256 // size))
        page = (rng.randrange(base, base + span) & ~0xFFF) + 0x1000
        addr = page - size * rng.randint(1, beats - 1)
        item = Burst(write, ident, addr | high, beats, size, INCR)
    assert item.local_error()
    if write:
        fill_write(rng, item)
    return item


async def run_traffic(env, count, seed, limit=None, **kwargs):
    """Random traffic from both hosts at once, then drain and check everything."""
    generators = [RandomTraffic(env, side, count, seed * 31 + i, **kwargs)
                  for i, side in enumerate(SIDES)]
    tasks = [cocotb.start_soon(g.run()) for g in generators]
    for task in tasks:
        await task
    await env.drain(limit or 40 * count + 20000)
    env.log.info(env.summary())


def backpressure(env, host_valid=0.7, host_ready=0.6, far_ready=0.7):
    """Random gaps on every AXI channel of both dies."""
    for side in SIDES:
        env.hosts[side].valid_chance = host_valid
        env.hosts[side].ready_chance = host_ready
        far = env.far[side]
        if isinstance(far, FarMemory):
            far.ready_chance = far_ready
