"""Saturating loads and rate measurement for the two-adapter testbench."""
import random
from collections import deque
from pathlib import Path

from cocotb.triggers import RisingEdge

from abd_tb_axi import INCR, Burst, Sig, fill_write, random_legal_burst
from abd_tb_cover import cover
from abd_tb_link_use import FlitTimeMonitor
from abd_tb_model import SIDES, other
from abd_tb_slots import SLOT_BYTES, SlotDecoder

CLOCK_HZ = 333.33e6
RAW_BYTES_PER_CYCLE = 128
PORT_BYTES_PER_CYCLE = 64
STREAMS = 4
STREAM_BITS = 512
R_CTRL = 0x004
R_STAT_FLITS = 0x224
R_STAT_PAYLOAD = 0x228
CTRL_TIME_MASTER = 0x1
RESULTS = Path(__file__).resolve().parents[2] / "build" / "rate"


def gigabytes(bytes_per_cycle):
    return bytes_per_cycle * CLOCK_HZ / 1e9


def write_result(name, text):
    RESULTS.mkdir(parents=True, exist_ok=True)
    (RESULTS / f"{name}.txt").write_text(text + "\n")


def die_clock(env, side):
    return lambda: env.cycles[side]


def payload_monitors(env):
    """A flit monitor with slot decode on each transmitter, stamped with the sender's cycles."""
    monitors = {}
    for side in SIDES:
        clock = die_clock(env, side)
        monitor = FlitTimeMonitor(env.channel[side].name, clock)
        monitor.slots = SlotDecoder(clock=clock)
        env.channel[side].monitor = monitor
        monitors[side] = monitor
    return monitors


async def read_payload_stats(env, side):
    """STAT_PAYLOAD and STAT_FLITS with the cycles just before and after the two reads."""
    before = env.cycles[side]
    payload = await env.read_reg(side, R_STAT_PAYLOAD)
    flits = await env.read_reg(side, R_STAT_FLITS)
    return dict(payload=payload, flits=flits, before=before, after=env.cycles[side])


async def lock_time(env, limit=40000):
    """Make die a the time master and wait for tp_locked on both dies."""
    await env.apb["a"].write(R_CTRL, CTRL_TIME_MASTER)
    locked = {side: Sig(getattr(env.dut, f"{side}_tp_locked")) for side in SIDES}
    start = env.cycles["a"]
    while not all(signal.get() for signal in locked.values()):
        if env.cycles["a"] - start > limit:
            env._fail(f"time not locked within {limit} cycles")
        await env.wait_cycles(32)
    return env.cycles["a"] - start


class AxiLoad:
    """Keeps one host's queue full of legal bursts, random ones or 256-byte INCR only."""

    def __init__(self, env, side, seed, kind="random", reads=0.5, depth=140, ids=range(16),
                 base=0x10000, span=0x80000):
        self.env = env
        self.side = side
        self.rng = random.Random(seed)
        self.kind = kind
        self.reads = reads
        self.depth = depth
        self.ids = list(ids)
        self.base = base
        self.span = span
        self.running = True
        self.queued = 0
        self.items = []

    def make(self):
        rng = self.rng
        write = rng.random() >= self.reads
        ident = rng.choice(self.ids)
        if self.kind == "random":
            return random_legal_burst(rng, write, ident, self.base, self.base + self.span)
        aligned = self.kind == "aligned"
        while True:
            if aligned:
                addr = self.base + 256 * rng.randrange(self.span // 256)
            else:
                addr = rng.randrange(self.base, self.base + self.span - 320)
            item = Burst(write, ident, addr, 4, 64, INCR)
            if not item.crosses_4k():
                break
        if write:
            fill_write(rng, item, sparse=0)
        return item

    async def run(self):
        host = self.env.hosts[self.side]
        while self.running:
            if host.pending() >= self.depth:
                await self.env.wait_cycles(4, self.side)
                continue
            item = self.make()
            if self.env.try_queue(self.side, item):
                self.queued += 1
                self.items.append(item)
            else:
                await self.env.wait_cycles(1, self.side)


class StreamLoad:
    """Stream classes of one die at full rate: every chosen class valid, every master ready.

    Messages of each class must arrive at the far die once and in order. The
    cycle of every delivery is kept for the rate.
    """

    def __init__(self, env, side, classes, seed, limit=None):
        dut = env.dut
        self.env = env
        self.side = side
        self.classes = list(classes)
        self.rng = random.Random(seed)
        self.limit = limit
        self.sending = True
        self.s_valid = Sig(getattr(dut, f"{side}_s_stream_valid"))
        self.s_ready = Sig(getattr(dut, f"{side}_s_stream_ready"))
        self.s_data = Sig(getattr(dut, f"{side}_s_stream_data"))
        self.m_valid = Sig(getattr(dut, f"{side}_m_stream_valid"))
        self.m_ready = Sig(getattr(dut, f"{side}_m_stream_ready"))
        self.m_data = Sig(getattr(dut, f"{side}_m_stream_data"))
        self.driving = [None] * STREAMS
        self.sent = [0] * STREAMS
        self.expected = [deque() for _ in range(STREAMS)]
        self.delivered = [[] for _ in range(STREAMS)]
        self.far = None

    def outstanding(self):
        return sum(len(queue) for queue in self.expected)

    def step(self, cycle):
        # Handshakes of the edge just passed
        ready = self.s_ready.get()
        for c in self.classes:
            if self.driving[c] is not None and ready >> c & 1:
                self.far.expected[c].append(self.driving[c])
                self.sent[c] += 1
                self.driving[c] = None
        valid = self.m_valid.get()
        if valid:
            data = self.m_data.get()
            for c in range(STREAMS):
                if valid >> c & 1:
                    self._deliver(c, (data >> (STREAM_BITS * c)) & ((1 << STREAM_BITS) - 1), cycle)

        # Next cycle: a raised valid stays until taken
        word = 0
        valid = 0
        for c in self.classes:
            if (self.driving[c] is None and self.sending
                    and (self.limit is None or self.sent[c] < self.limit)):
                self.driving[c] = self.rng.getrandbits(STREAM_BITS)
            if self.driving[c] is not None:
                word |= self.driving[c] << (STREAM_BITS * c)
                valid |= 1 << c
        if valid:
            self.s_data.set(word)
        self.s_valid.set(valid)
        self.m_ready.set((1 << STREAMS) - 1)

    def _deliver(self, c, message, cycle):
        queue = self.expected[c]
        if not queue:
            self.env._fail(f"{self.side}: stream class {c} delivered a message never sent, cycle {cycle}")
        head = queue.popleft()
        if head != message:
            later = message in queue
            self.env._fail(f"{self.side}: stream class {c} message {len(self.delivered[c])} differs "
                           f"(a later one {later}), cycle {cycle}")
        self.delivered[c].append(cycle)
        cover(f"stream_class_{c}")

    def rate(self, c, first, last):
        """Messages of class ``c`` delivered a cycle in cycles ``first`` to ``last``."""
        count = sum(1 for cycle in self.delivered[c] if first <= cycle <= last)
        return count / (last - first + 1)


class DetLoad:
    """Deterministic class of one die with valid always high, checked for order and data."""

    def __init__(self, env, side, seed):
        dut = env.dut
        self.env = env
        self.side = side
        self.rng = random.Random(seed)
        self.sending = True
        self.s_valid = Sig(getattr(dut, f"{side}_s_det_valid"))
        self.s_ready = Sig(getattr(dut, f"{side}_s_det_ready"))
        self.s_data = Sig(getattr(dut, f"{side}_s_det_data"))
        self.m_valid = Sig(getattr(dut, f"{side}_m_det_valid"))
        self.m_data = Sig(getattr(dut, f"{side}_m_det_data"))
        self.m_late = Sig(getattr(dut, f"{side}_m_det_late"))
        self.driving = None
        self.sent = 0
        self.expected = deque()
        self.released = 0
        self.late = 0
        self.far = None

    def outstanding(self):
        return len(self.expected)

    def step(self, cycle):
        if self.driving is not None and self.s_ready.get():
            self.far.expected.append(self.driving)
            self.sent += 1
            self.driving = None
        if self.m_valid.get():
            if not self.expected:
                self.env._fail(f"{self.side}: deterministic message released with none sent, cycle {cycle}")
            if self.m_data.get() != self.expected.popleft():
                self.env._fail(f"{self.side}: deterministic message {self.released} differs, cycle {cycle}")
            self.late += self.m_late.get()
            self.released += 1
            cover("det_message")
        if self.driving is None and self.sending:
            self.driving = self.rng.getrandbits(128)
            self.s_data.set(self.driving)
        self.s_valid.set(int(self.driving is not None))


def pair(loads):
    for side in SIDES:
        loads[side].far = loads[other(side)]
    return loads


async def step_loads(env, side, loads):
    """Step this die's loads once per rising edge out of reset."""
    clock = env.clock[side]
    while True:
        await RisingEdge(clock)
        if env.in_reset[side]:
            continue
        cycle = env.cycles[side]
        for load in loads:
            load.step(cycle)


def steady_rate(items, skip_first, skip_last, bytes_each=256):
    """Bytes a cycle between the completions ``skip_first`` and ``len - skip_last``."""
    done = sorted(item.done_cycle for item in items if item.done_cycle is not None)
    window = done[skip_first:len(done) - skip_last]
    if len(window) < 2:
        return 0.0, 0
    return bytes_each * (len(window) - 1) / (window[-1] - window[0]), window[-1] - window[0]


def efficiency_report(decoder, stats, first, last):
    """Payload share of raw from the monitor, and the same from the statistics registers."""
    cycles = last - first + 1
    payload = decoder.payload_between(first, last)
    flits = decoder.flits_between(first, last)
    share = payload * SLOT_BYTES / (RAW_BYTES_PER_CYCLE * cycles)
    reg_payload = stats[1]["payload"] - stats[0]["payload"]
    reg_flits = stats[1]["flits"] - stats[0]["flits"]
    reg_share = reg_payload * SLOT_BYTES / (RAW_BYTES_PER_CYCLE * cycles)
    return dict(cycles=cycles, payload=payload, flits=flits, share=share, reg_payload=reg_payload,
                reg_flits=reg_flits, reg_share=reg_share)
