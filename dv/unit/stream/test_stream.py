"""Stream bridge unit tests against the reference model in stream_model.py."""
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import abd_runner
from stream_model import (BUFFER_MSGS, CLASSES, MSG_SLOTS, SC_ST0, SLOT_BITS,
                          ReceiveModel, SendModel, message_slots)

HERE = os.path.dirname(__file__)
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))

MSG_BITS = 512
SLOTS = 15
FREE_W = 4
USED_W = 10
SC_IDLE = 0
SC_DET = 12
OTHER_TYPES = [1, 2, 3, 4, 5, 6]     # control, W data and R data slots
WATCHDOG = 200000
ROUND_TRIP = 90


def field(value, width, index):
    return (value >> (width * index)) & ((1 << width) - 1)


class FarSender:
    """The far die's packer for the four classes: one credit per message, charged at its first slot."""

    def __init__(self, rng):
        self.rng = rng
        self.credits = [BUFFER_MSGS] * CLASSES
        self.current = [[] for _ in range(CLASSES)]
        self.enabled = [True] * CLASSES
        # Credit round trip in cycles, and the far source's message rate
        # (None: a message whenever credit allows)
        self.credit_delay = 0
        self.returns = []
        self.source_rate = None
        self.ready_msgs = [0] * CLASSES

    def has_slot(self, c):
        if not self.enabled[c]:
            return False
        if self.current[c]:
            return True
        ready = self.source_rate is None or self.ready_msgs[c] > 0
        return ready and self.credits[c] > 0

    def next_slot(self, c):
        if not self.current[c]:
            self.credits[c] -= 1
            if self.source_rate is not None:
                self.ready_msgs[c] -= 1
            self.current[c] = message_slots(self.rng.getrandbits(MSG_BITS))
        return self.current[c].pop(0)

    def credit_back(self, c, cycle):
        self.returns.append((cycle + self.credit_delay, c))

    def tick(self, cycle):
        """Credits whose round trip has ended, and the source's new messages."""
        while self.returns and self.returns[0][0] <= cycle:
            self.credits[self.returns.pop(0)[1]] += 1
        if self.source_rate is not None:
            for c in range(CLASSES):
                self.ready_msgs[c] = min(self.ready_msgs[c] + self.source_rate, 4)

    def restart(self, held):
        """Link loss: partly sent messages are abandoned and credits come back for free entries."""
        self.current = [[] for _ in range(CLASSES)]
        self.returns = []
        self.credits = [BUFFER_MSGS - held[c] for c in range(CLASSES)]

    def build_flit(self, single=None):
        """Up to three runs over the slots, streams filled while they have slots and credit."""
        rng = self.rng
        slots = [0] * SLOTS
        types = [SC_IDLE] * SLOTS
        last = SLOTS
        if single is None and rng.random() < 0.25:
            last = SLOTS - 1
            types[SLOTS - 1] = SC_DET
            slots[SLOTS - 1] = rng.getrandbits(SLOT_BITS)
        if single is not None:
            runs = [(0, last, SC_ST0 + single)]
        else:
            b0 = rng.randint(0, last)
            b1 = rng.randint(b0, last)
            choices = [SC_ST0 + c for c in range(CLASSES)] * 3 + OTHER_TYPES + [SC_IDLE]
            runs = [(0, b0, rng.choice(choices)), (b0, b1, rng.choice(choices)),
                    (b1, last, rng.choice(choices))]
        for start, end, kind in runs:
            for s in range(start, end):
                if kind >= SC_ST0 and kind < SC_ST0 + CLASSES:
                    c = kind - SC_ST0
                    if self.has_slot(c):
                        types[s] = kind
                        slots[s] = self.next_slot(c)
                elif kind != SC_IDLE:
                    types[s] = kind
                    slots[s] = rng.getrandbits(SLOT_BITS)
        return slots, types


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.send = [SendModel() for _ in range(CLASSES)]
        self.recv = [ReceiveModel() for _ in range(CLASSES)]
        self.far = FarSender(self.rng)
        self.pending = [None] * CLASSES
        self.last_flit = -10
        self.accepted = [0] * CLASSES
        self.delivered = [0] * CLASSES
        self.max_used = [0] * CLASSES
        self.ready_log = []
        self.valid_log = []
        self.count_log = []
        self.forced_flit = None
        self.flit_log = []
        # knobs
        self.send_rate = [0.5] * CLASSES
        self.full_take = False
        self.flit_rate = 0.5
        self.flit_gap = 2
        self.single = None
        self.ready_rate = [0.7] * CLASSES
        self.flush_at = set()
        self.reset_at = set()

    async def start(self):
        d = self.dut
        cocotb.start_soon(Clock(d.clk, 3, unit="ns").start())
        d.rst_n.value = 0
        self.idle_inputs()
        for _ in range(4):
            await RisingEdge(d.clk)

    def idle_inputs(self):
        d = self.dut
        d.s_stream_valid.value = 0
        d.s_stream_data.value = 0
        d.m_stream_ready.value = 0
        d.ls_flush.value = 0
        d.pk_st_take.value = 0
        d.rx_flit_valid.value = 0
        d.rx_flit_slots.value = 0
        d.rx_flit_types.value = 0

    def reset_models(self):
        self.send = [SendModel() for _ in range(CLASSES)]
        self.recv = [ReceiveModel() for _ in range(CLASSES)]
        self.far.restart([0] * CLASSES)

    async def step(self):
        """One clock cycle: drive at the falling edge, check at the end of the cycle."""
        d = self.dut
        rng = self.rng
        t = self.cycle
        await FallingEdge(d.clk)
        in_reset = t in self.reset_at
        d.rst_n.value = 0 if in_reset else 1
        flush = (t in self.flush_at) and not in_reset

        # slave ports, valid held until accepted
        valid = 0
        data = 0
        for c in range(CLASSES):
            if self.pending[c] is None and rng.random() < self.send_rate[c]:
                self.pending[c] = rng.getrandbits(MSG_BITS)
            if self.pending[c] is not None:
                valid |= 1 << c
                data |= self.pending[c] << (MSG_BITS * c)
        d.s_stream_valid.value = valid
        d.s_stream_data.value = data

        # packer take
        count_all = int(d.st_tx_count.value)
        take_all = 0
        takes = []
        for c in range(CLASSES):
            count = field(count_all, 3, c)
            take = count if self.full_take else rng.randint(0, count)
            take = 0 if in_reset else take
            takes.append(take)
            take_all |= take << (3 * c)
        d.pk_st_take.value = take_all

        # receive flit bus
        self.far.tick(t)
        flit = None
        if not in_reset and t - self.last_flit >= self.flit_gap and self.forced_flit is not None:
            flit = self.forced_flit
            self.forced_flit = None
        elif not in_reset and t - self.last_flit >= self.flit_gap and rng.random() < self.flit_rate:
            flit = self.far.build_flit(self.single)
        if flit is not None:
            self.last_flit = t
            slots_value = 0
            types_value = 0
            for s in range(SLOTS):
                slots_value |= flit[0][s] << (SLOT_BITS * s)
                types_value |= flit[1][s] << (4 * s)
            d.rx_flit_valid.value = 1
            d.rx_flit_slots.value = slots_value
            d.rx_flit_types.value = types_value
        else:
            d.rx_flit_valid.value = 0

        ready = 0
        for c in range(CLASSES):
            if rng.random() < self.ready_rate[c]:
                ready |= 1 << c
        d.m_stream_ready.value = ready
        d.ls_flush.value = int(flush)

        await ReadOnly()
        s_ready = int(d.s_stream_ready.value)
        self.ready_log.append(s_ready)
        self.flit_log.append(flit is not None)
        self.valid_log.append(int(d.m_stream_valid.value))
        self.count_log.append(int(d.st_tx_count.value))
        m_valid = int(d.m_stream_valid.value)
        m_data = int(d.m_stream_data.value)
        free_all = int(d.st_rcv_free.value)
        used_all = int(d.st_rcv_used.value)
        slots_all = int(d.st_tx_slots.value)

        if in_reset:
            count_all = int(d.st_tx_count.value)
            assert s_ready == 0 and m_valid == 0 and count_all == 0, f"cycle {t}: port active in reset"
            assert free_all == 0, f"cycle {t}: credit freed in reset"
            self.reset_models()
            self.cycle += 1
            return

        for c in range(CLASSES):
            # send side
            count = field(count_all, 3, c)
            head = self.send[c].expected_head_slots()
            want_count = 0 if head is None else len(head)
            assert count == want_count, f"cycle {t} class {c}: count {count} want {want_count}"
            offered = [field(field(slots_all, MSG_BITS, c), SLOT_BITS, k) for k in range(count)]
            assert offered == head[:count] if head else True, f"cycle {t} class {c}: offered slots"
            if flush:
                self.send[c].flush()
            elif takes[c]:
                error = self.send[c].take(offered[:takes[c]])
                assert error is None, f"cycle {t} class {c}: {error}"
            if (valid >> c) & 1 and (s_ready >> c) & 1:
                self.send[c].accept(self.pending[c])
                self.pending[c] = None
                self.accepted[c] += 1

            # receive side
            used = field(used_all, USED_W, c)
            want_used = self.recv[c].used(t)
            assert used == want_used, f"cycle {t} class {c}: used {used} want {want_used}"
            assert used <= BUFFER_MSGS, f"cycle {t} class {c}: buffer overflow"
            self.max_used[c] = max(self.max_used[c], used)
            pop = (m_valid >> c) & 1 and (ready >> c) & 1
            assert field(free_all, FREE_W, c) == pop, f"cycle {t} class {c}: free"
            if pop:
                error = self.recv[c].deliver(field(m_data, MSG_BITS, c))
                assert error is None, f"cycle {t} class {c}: {error}"
                self.far.credit_back(c, t)
                self.delivered[c] += 1

        if flit is not None:
            for s in range(SLOTS):
                kind = flit[1][s]
                if SC_ST0 <= kind < SC_ST0 + CLASSES:
                    self.recv[kind - SC_ST0].slot(flit[0][s], s, t)
        if flush:
            for c in range(CLASSES):
                self.recv[c].flush()
            self.far.restart([self.recv[c].held() for c in range(CLASSES)])
        self.cycle += 1

    async def run(self, cycles):
        assert cycles < WATCHDOG
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=2000):
        """Stop new traffic and wait until every complete message has left."""
        self.send_rate = [0.0] * CLASSES
        self.flit_rate = 0.0
        self.ready_rate = [1.0] * CLASSES
        self.full_take = True
        for _ in range(limit):
            if all(not r.complete for r in self.recv) and all(not s.accepted for s in self.send) \
                    and all(p is None for p in self.pending):
                break
            await self.step()
        for c in range(CLASSES):
            assert not self.recv[c].complete, f"class {c}: {len(self.recv[c].complete)} never delivered"
            assert not self.send[c].accepted, f"class {c}: {len(self.send[c].accepted)} never sent"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def random_traffic(dut):
    """All four classes both ways, random take, random flits and backpressure."""
    bench = Bench(dut, 11)
    await bench.start()
    await bench.run(6000)
    await bench.drain()
    dut._log.info("accepted %s delivered %s max used %s", bench.accepted, bench.delivered, bench.max_used)
    assert min(bench.delivered) > 200 and min(bench.accepted) > 200


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def full_load(dut):
    """Every slave port at full rate with full take, a flit every two cycles, light backpressure."""
    bench = Bench(dut, 19)
    bench.send_rate = [1.0] * CLASSES
    bench.full_take = True
    bench.flit_rate = 1.0
    bench.ready_rate = [0.9] * CLASSES
    await bench.start()
    await bench.run(3000)
    assert min(bench.accepted) >= 2990, f"accepted {bench.accepted}"
    await bench.drain()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def eight_lanes(dut):
    """A flit every four cycles at most, as at 8 lanes, with flushes."""
    bench = Bench(dut, 20)
    bench.flit_gap = 4
    bench.flit_rate = 0.8
    bench.flush_at = {700, 1401, 2102}
    await bench.start()
    await bench.run(3000)
    await bench.drain()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def stalled_master_fills_buffer(dut):
    """One master port stalls until its buffer is full while the others keep flowing."""
    bench = Bench(dut, 12)
    bench.flit_rate = 1.0
    bench.ready_rate = [1.0, 0.0, 0.9, 0.5]
    await bench.start()
    await bench.run(1500)
    assert bench.max_used[1] == BUFFER_MSGS, f"class 1 reached {bench.max_used[1]}"
    assert bench.delivered[1] == 0
    assert min(bench.delivered[0], bench.delivered[2], bench.delivered[3]) > 100
    bench.ready_rate = [1.0] * CLASSES
    await bench.run(500)
    await bench.drain()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def flush_under_traffic(dut):
    """Flushes at random cycles, on a flit and in the cycle after one."""
    bench = Bench(dut, 13)
    bench.flit_rate = 0.7
    await bench.start()
    rng = random.Random(5)
    bench.flush_at = set(rng.sample(range(100, 5900), 40))
    await bench.run(6000)
    await bench.drain()
    lost = [r.lost_partials for r in bench.recv]
    dut._log.info("partial messages dropped by flush %s", lost)
    assert sum(lost) > 10


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def flush_beside_flit(dut):
    """A flush on a flit cycle and one cycle after keeps the whole flit."""
    bench = Bench(dut, 14)
    bench.flit_rate = 1.0
    await bench.start()
    await bench.run(50)
    for offset in range(6):
        await bench.step()
        bench.flush_at = {bench.last_flit + 2 + offset % 2}
        await bench.run(30)
    await bench.drain()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def reset_under_traffic(dut):
    """Reset in mid-traffic, then a transfer in the first cycle after it."""
    bench = Bench(dut, 15)
    bench.flit_rate = 1.0
    bench.send_rate = [1.0] * CLASSES
    await bench.start()
    bench.reset_at = set(range(1000, 1004)) | set(range(2500, 2501))
    await bench.run(4000)
    for first in (1004, 2501):
        assert bench.ready_log[first] == (1 << CLASSES) - 1, f"cycle {first}: slave ports not ready"
        assert bench.flit_log[first], f"cycle {first}: no flit"
    await bench.drain()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def send_full_rate(dut):
    """Every class accepts a message a cycle with full take."""
    bench = Bench(dut, 16)
    bench.send_rate = [1.0] * CLASSES
    bench.full_take = True
    bench.flit_rate = 0.0
    await bench.start()
    await bench.run(10)
    before = list(bench.accepted)
    await bench.run(400)
    rate = [(a - b) / 400 for a, b in zip(bench.accepted, before)]
    dut._log.info("send rate per class %s", rate)
    assert min(rate) == 1.0, f"send rate {rate}"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def receive_full_rate(dut):
    """Full flits of one class every other cycle, delivered at a message a cycle."""
    bench = Bench(dut, 17)
    bench.send_rate = [0.0] * CLASSES
    bench.single = 2
    bench.flit_rate = 1.0
    bench.ready_rate = [1.0] * CLASSES
    await bench.start()
    await bench.run(40)
    before = bench.delivered[2]
    await bench.run(400)
    rate = (bench.delivered[2] - before) / 400
    dut._log.info("receive rate %.3f, max used %d", rate, bench.max_used[2])
    assert rate == 1.0, f"receive rate {rate}"
    await bench.drain()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def credit_round_trip_rate(dut):
    """Each class alone at one message a cycle through a 90-cycle credit round trip."""
    bench = Bench(dut, 21)
    bench.send_rate = [0.0] * CLASSES
    bench.flit_rate = 1.0
    bench.ready_rate = [1.0] * CLASSES
    bench.far.credit_delay = ROUND_TRIP
    bench.far.source_rate = 1
    await bench.start()
    rates = []
    for c in range(CLASSES):
        bench.single = c
        await bench.run(300)
        before = bench.delivered[c]
        await bench.run(600)
        rates.append((bench.delivered[c] - before) / 600)
    dut._log.info("receive rate per class with a %d-cycle credit round trip: %s, max used %s",
                  ROUND_TRIP, rates, bench.max_used)
    assert min(rates) >= 0.99, f"receive rates {rates}"
    bench.far.credit_delay = 0
    await bench.drain()


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def latency(dut):
    """Idle-path latency at both sides, as the specification states it."""
    bench = Bench(dut, 18)
    bench.send_rate = [0.0] * CLASSES
    bench.flit_rate = 0.0
    bench.ready_rate = [1.0] * CLASSES
    await bench.start()
    await bench.run(10)
    for first_slot, want in ((0, 3), (4, 3), (7, 4), (11, 4)):
        slots = [bench.rng.getrandbits(SLOT_BITS) for _ in range(SLOTS)]
        types = [SC_IDLE] * SLOTS
        for s in range(first_slot, first_slot + MSG_SLOTS):
            types[s] = SC_ST0 + 1
        bench.forced_flit = (slots, types)
        start = bench.cycle
        await bench.run(12)
        flit_cycle = bench.flit_log.index(True, start)
        valid_cycle = next(t for t in range(flit_cycle, bench.cycle) if (bench.valid_log[t] >> 1) & 1)
        assert valid_cycle - flit_cycle == want, \
            f"message in slots {first_slot}..{first_slot + 3}: {valid_cycle - flit_cycle} cycles"
    bench.send_rate = [1.0, 0.0, 0.0, 0.0]
    start = bench.cycle
    await bench.run(1)
    bench.send_rate = [0.0] * CLASSES
    await bench.run(4)
    assert bench.count_log[start] & 7 == 0 and bench.count_log[start + 1] & 7 == 4, "send offer latency"
    await bench.drain()


def test_stream():
    abd_runner.run(
        toplevel="abd_stream",
        test_module="test_stream",
        filelists=["abd_stream.f"],
        test_dir=HERE,
        build_name="stream_unit",
        extra_sources=[os.path.join(ROOT, "rtl", "checkers", "abd_stream_chk.sv")],
    )
