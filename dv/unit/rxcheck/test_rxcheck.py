"""rxcheck: response stream parse across flits, with errors, duplicates and flushes."""
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import abd_runner
from rsp_parse import (KIND_SEQ, RUN_CTRL, RUN_IDLE, RUN_RSP, RUN_WRITE, SC_BDESC, SC_RDATA,
                       SC_RDESC, SLOT_BITS, ResponseParse, beats_of, pack_classes)

HERE = os.path.dirname(__file__)
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
CHECKERS = [os.path.join(ROOT, "rtl", "checkers", name)
            for name in ("abd_rxcheck_chk.sv", "abd_rxcheck_prop_chk.sv")]
MASK = (1 << SLOT_BITS) - 1
FLIT_LATENCY = 2


class Stream:
    """Response stream of the far master side: descriptors, each followed by its R data."""

    def __init__(self, rng):
        self.rng = rng
        self.slots = deque()

    def r_desc(self, follow, entries=None):
        rng = self.rng
        entries = entries or rng.randint(1, 12)
        value = 4 | entries << 4
        for k in range(entries):
            value |= rng.getrandbits(9) << (8 + 9 * k)
        value &= ~(0x3FF << 116) & MASK
        value |= follow << 116
        self.slots.append((SC_RDESC, value))
        for _ in range(follow):
            # data slots may look like descriptors, the parse must not care
            data = rng.getrandbits(128)
            if rng.random() < 0.3:
                data = (data & ~0xF) | rng.choice([3, 4])
            self.slots.append((SC_RDATA, data))

    def b_desc(self):
        entries = self.rng.randint(1, 15)
        value = 3 | entries << 4 | self.rng.getrandbits(8 * entries) << 8
        self.slots.append((SC_BDESC, value & MASK))

    def random_group(self):
        rng = self.rng
        if rng.random() < 0.25:
            self.b_desc()
        else:
            self.r_desc(rng.choice([0, 1, 4, 5, 16, 16, 16, rng.randint(0, 60)]))

    def take(self, count):
        while len(self.slots) < count:
            self.random_group()
        return [self.slots.popleft() for _ in range(count)]


class Sender:
    """Builds sequenced flits with random run maps around the response stream."""

    def __init__(self, rng):
        self.rng = rng
        self.stream = Stream(rng)
        self.seq = 0
        self.truth = {}

    def restart(self):
        self.seq = 0
        self.stream.slots.clear()

    def flit(self, runs=None, det=None):
        """runs: list of (type, length); a response run takes the next stream slots."""
        rng = self.rng
        seq = self.seq
        self.seq = (self.seq + 1) % 256
        det = rng.random() < 0.15 if det is None else det
        used = 14 if (det or seq % 4 == 0) else 15
        if runs is None:
            runs = []
            left = used
            for _ in range(3):
                kind = rng.choice([RUN_RSP, RUN_RSP, RUN_RSP, RUN_CTRL, RUN_WRITE, 4, RUN_IDLE])
                length = rng.randint(0, left)
                runs.append((kind, length))
                left -= length
            if left:
                runs[-1] = (runs[-1][0], runs[-1][1] + left)
        assert len(runs) <= 3 and sum(n for _, n in runs) <= used
        # the last run always reaches slot N-1
        left = used - sum(n for _, n in runs)
        if len(runs) < 3:
            runs.append((RUN_IDLE, left))
        else:
            runs[-1] = (runs[-1][0], runs[-1][1] + left)
        while len(runs) < 3:
            runs.append((RUN_IDLE, 0))
        b0 = runs[0][1]
        b1 = b0 + runs[1][1]
        header = KIND_SEQ | seq << 2 | det << 28 | b0 << 46 | b1 << 50
        header |= runs[0][0] << 54 | runs[1][0] << 57 | runs[2][0] << 60
        content = header
        truth = []
        s = 0
        for kind, length in runs:
            if kind == RUN_RSP:
                items = self.stream.take(length)
            else:
                items = [(None, rng.getrandbits(128)) for _ in range(length)]
                if kind == RUN_CTRL:
                    items = [(None, (v & ~0xF) | rng.randrange(5)) for _, v in items]
            for cls, value in items:
                content |= value << (64 + SLOT_BITS * s)
                truth.append(cls)
                s += 1
        for t in range(s, 15):
            content |= rng.getrandbits(128) << (64 + SLOT_BITS * t)
            truth.append(None)
        return {"content": content, "seq": seq, "truth": truth, "bad": 0}


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.sender = Sender(self.rng)
        self.model = ResponseParse()
        self.expected_seq = 0
        self.beats = deque()
        self.expect = deque()
        self.delivered = 0
        self.cycle = 0
        self.pacing = 1
        self.gap_prob = 0.0
        self.errors = []

    # Receiver model: which flits are accepted and with which classes
    def model_flit(self, flit):
        if flit["bad"]:
            return
        if flit["seq"] != self.expected_seq:
            return
        classes = self.model.classify(flit["content"])
        for s, want in enumerate(flit["truth"]):
            if want is not None:
                assert classes[s] == want, f"model parse differs from the stream at slot {s}"
        self.expected_seq = (self.expected_seq + 1) % 256
        self.expect.append((flit, classes))

    def queue(self, flit):
        flit = dict(flit)
        self.model_flit(flit)
        beats = beats_of(flit["content"])
        if flit["bad"] == 1:
            beats[0] ^= 1 << self.rng.randrange(992)
        elif flit["bad"] == 2:
            beats[1] ^= 1 << self.rng.randrange(992)
        self.beats.append((beats[0], 1, flit))
        self.beats.append((beats[1], 0, flit))

    async def drive(self):
        dut = self.dut
        phase = 0
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            phase += 1
            send = self.beats and phase >= self.pacing and self.rng.random() >= self.gap_prob
            if send:
                phase = 0
                data, first, flit = self.beats.popleft()
                dut.lr_beat_valid.value = 1
                dut.lr_beat_data.value = data
                dut.lr_beat_first.value = first
                if not first:
                    flit["second_cycle"] = self.cycle
            else:
                dut.lr_beat_valid.value = 0

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rx_flit_valid.value):
                continue
            assert self.expect, "flit accepted that the model drops"
            flit, classes = self.expect.popleft()
            assert int(dut.rx_flit_slots.value) == flit["content"] >> 64, "slots"
            got = int(dut.rx_flit_types.value)
            want = pack_classes(classes)
            if got != want:
                gs = [(got >> (4 * s)) & 0xF for s in range(15)]
                raise AssertionError(f"flit {flit['seq']}: classes {gs} != {classes}")
            # the cycle count moves at the falling edge, after this sample
            latency = self.cycle + 1 - flit["second_cycle"]
            assert latency == FLIT_LATENCY, f"flit {flit['seq']}: latency {latency}"
            self.delivered += 1

    async def settle(self):
        while self.beats:
            await RisingEdge(self.dut.clk)
        for _ in range(6):
            await RisingEdge(self.dut.clk)
        assert not self.expect, f"{len(self.expect)} flits not delivered"

    async def pulse(self, name):
        await self.settle()
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = 1
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = 0
        self.expected_seq = 0
        self.model.clear()
        self.sender.restart()


async def start(dut, seed):
    bench = Bench(dut, seed)
    cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())
    dut.rst_n.value = 0
    dut.ls_active.value = 1
    dut.ls_link_init.value = 0
    dut.ls_flush.value = 0
    dut.lr_beat_valid.value = 0
    dut.lr_beat_data.value = 0
    dut.lr_beat_first.value = 0
    dut.lr_beat_stamp.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    cocotb.start_soon(bench.drive())
    cocotb.start_soon(bench.monitor())
    return bench


@cocotb.test()
async def split_runs(dut):
    """Response runs cut at every slot position, descriptors as the last slot of a flit."""
    bench = await start(dut, 1)
    sender = bench.sender
    for cut in range(1, 15):
        sender.stream.r_desc(16, entries=4)
        # the descriptor ends the flit, its data follows in the next ones
        bench.queue(sender.flit([(RUN_WRITE, 14 - cut % 14), (RUN_RSP, cut % 14)], det=True))
        bench.queue(sender.flit([(RUN_RSP, cut)], det=True))
        bench.queue(sender.flit([(RUN_CTRL, 2), (RUN_RSP, 12)], det=True))
    await bench.settle()
    assert bench.delivered == 42


@cocotb.test()
async def follow_zero_and_b_between(dut):
    """R descriptors with no data, and B descriptors between R groups."""
    bench = await start(dut, 2)
    stream = bench.sender.stream
    stream.r_desc(3)
    stream.b_desc()
    stream.b_desc()
    stream.r_desc(0)
    stream.r_desc(0)
    stream.b_desc()
    stream.r_desc(2)
    stream.r_desc(0)
    stream.b_desc()
    stream.r_desc(1)
    for _ in range(4):
        bench.queue(bench.sender.flit([(RUN_RSP, 4), (RUN_CTRL, 1), (RUN_RSP, 3)]))
    for _ in range(30):
        bench.queue(bench.sender.flit())
    await bench.settle()


@cocotb.test()
async def slot14_in_a_run(dut):
    """Slot 14 reserved or holding a message inside a response run that goes on."""
    bench = await start(dut, 3)
    sender = bench.sender
    for n in range(24):
        sender.stream.r_desc(20)
        det = n % 3 == 1
        bench.queue(sender.flit([(RUN_CTRL, 1), (RUN_RSP, 13)], det=det))
        bench.queue(sender.flit([(RUN_RSP, 8), (RUN_WRITE, 6)], det=True))
    await bench.settle()


@cocotb.test()
async def errors_in_split_run(dut):
    """A bad CRC, then a duplicate, in the middle of a run split across flits."""
    bench = await start(dut, 4)
    sender = bench.sender
    for round_index in range(20):
        sender.stream.r_desc(30)
        flits = [sender.flit([(RUN_RSP, 10)], det=False) for _ in range(4)]
        bad = dict(flits[1])
        bad["bad"] = 1 + round_index % 2
        bench.queue(flits[0])
        bench.queue(bad)
        bench.queue(flits[2])
        # go-back-N: the sender resends from the damaged flit
        bench.queue(flits[1])
        bench.queue(flits[2])
        bench.queue(flits[1])
        bench.queue(flits[3])
        bench.queue(flits[3])
    await bench.settle()
    assert bench.delivered == 80


@cocotb.test()
async def flush_with_partial_descriptor(dut):
    """Flush and link initialisation with R data still owed, then a new stream."""
    bench = await start(dut, 5)
    sender = bench.sender
    for name in ("ls_flush", "ls_link_init", "ls_flush"):
        sender.stream.r_desc(40)
        bench.queue(sender.flit([(RUN_RSP, 14)], det=True))
        bench.queue(sender.flit([(RUN_RSP, 5), (RUN_CTRL, 2)]))
        await bench.pulse(name)
        for _ in range(6):
            bench.queue(sender.flit())
    await bench.settle()


@cocotb.test()
async def random_soak(dut):
    """Random runs with errors, replays and duplicates, at 16 and 8 lane pacing."""
    bench = await start(dut, 6)
    sender = bench.sender
    rng = bench.rng
    for phase in range(4):
        bench.pacing = 2 if phase % 2 else 1
        bench.gap_prob = 0.2 if phase >= 2 else 0.0
        window = []
        for _ in range(300):
            flit = sender.flit()
            window.append(flit)
            if rng.random() < 0.04 and len(window) > 2:
                damaged = dict(window[-1])
                damaged["bad"] = rng.choice([1, 2])
                bench.queue(damaged)
                # replay from the damaged flit
                for again in window[-1:]:
                    bench.queue(again)
            elif rng.random() < 0.03:
                bench.queue(flit)
                bench.queue(dict(flit))
            else:
                bench.queue(flit)
            window = window[-4:]
        await bench.settle()
    assert bench.delivered >= 1200


def test_rxcheck():
    abd_runner.run(
        toplevel="abd_rxcheck",
        test_module="test_rxcheck",
        filelists=["abd_replay.f"],
        test_dir=HERE,
        build_name="rxcheck_unit",
        extra_sources=CHECKERS,
    )
