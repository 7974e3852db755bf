"""Reset of one die alone with every class running both ways, then every port used in the first cycle after."""
import random

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from abd_tb_axi import INCR, Burst, Sig, fill_write
from abd_tb_det import CTRL_TIME_MASTER, R_CTRL, R_EVT_STATUS, quiet_none, wait_locked, write_reg
from abd_tb_env import ID_VALUE, R_ID, SIDES, RandomTraffic, TbEnv, backpressure, watchdog
from abd_tb_model import other
from tb_link_window import unsettled_requests

STREAMS = 4
STREAM_BITS = 512
STREAM_MASK = (1 << STREAM_BITS) - 1
DET_BITS = 128
FRACTION = 1 << 16
EVENTS = 8


class Sequence:
    """Messages of one class and direction: sent in order, received as an ordered subsequence.

    Messages still on their way when the reset begins (from ``lossy_from``) and
    those taken before the new link is up (before ``cut``) may be lost. Every
    other message must arrive.
    """

    def __init__(self, name):
        self.name = name
        self.sent = []
        self.head = 0
        self.cut = None
        self.lossy_from = None
        self.lost = 0
        self.errors = []

    def receive(self, message, late=False):
        try:
            index = self.sent.index(message, self.head)
        except ValueError:
            self.errors.append(f"{self.name}: message {self.head} or later never sent, duplicated or "
                               f"out of order")
            return
        if index > self.head:
            # Only messages not yet delivered when the reset began, and taken before the new link, may go
            lossy = self.lossy_from is not None and self.head >= self.lossy_from
            if not lossy or (self.cut is not None and index > self.cut):
                self.errors.append(f"{self.name}: messages {self.head} to {index - 1} lost")
        self.lost += index - self.head
        self.head = index + 1
        if late and self.cut is not None and index >= self.cut:
            self.errors.append(f"{self.name}: message {index}, sent on the new link, released late")

    def missing(self):
        return len(self.sent) - self.head


class Classes:
    """Stream, deterministic and timer traffic of one die, stepped on its own clock."""

    def __init__(self, env, side, seed, flows):
        dut = env.dut
        self.env = env
        self.side = side
        self.rng = random.Random(seed)
        get = lambda name: Sig(getattr(dut, f"{side}_{name}"))
        self.st_valid, self.st_ready, self.st_data = get("s_stream_valid"), get("s_stream_ready"), get("s_stream_data")
        self.rx_valid, self.rx_ready, self.rx_data = get("m_stream_valid"), get("m_stream_ready"), get("m_stream_data")
        self.det_valid, self.det_ready, self.det_data = get("s_det_valid"), get("s_det_ready"), get("s_det_data")
        self.det_out, self.det_out_data, self.det_late = get("m_det_valid"), get("m_det_data"), get("m_det_late")
        self.sched_valid, self.sched_ready = get("tp_sched_valid"), get("tp_sched_ready")
        self.sched_idx, self.sched_time = get("tp_sched_idx"), get("tp_sched_time")
        self.time, self.event = get("tp_time"), get("tp_event")
        self.out = {"stream": [flows[(side, c)] for c in range(STREAMS)], "det": flows[(side, "det")]}
        self.incoming = {"stream": [flows[(other(side), c)] for c in range(STREAMS)],
                         "det": flows[(other(side), "det")]}
        self.sending = False
        self.stream_drive = [None] * STREAMS
        self.det_drive = None
        self.sched_drive = None
        self.sched_queue = []
        self.rx_taking = 0
        self.cycle = 0
        self.was_reset = True
        self.times = {}
        self.pulses = []
        self.arms = []
        self.first = None

    async def run(self):
        clock = self.env.clock[self.side]
        while True:
            await RisingEdge(clock)
            self.step()

    def step(self):
        # Values of the cycle that just ended
        cycle = self.cycle
        self.cycle += 1
        if self.env.in_reset[self.side]:
            self.was_reset = True
            self.stream_drive = [None] * STREAMS
            self.det_drive = self.sched_drive = None
            self.rx_taking = 0
            self.drive()
            return
        self.times[cycle] = self.time.get()
        if self.first is not None and self.first["cycle"] is None and get_sim_time("fs") > self.first["at"]:
            self.first.update(cycle=cycle, stream=self.st_ready.get(), sched=self.sched_ready.get(),
                              det=self.det_ready.get())
        event = self.event.get()
        for index in range(EVENTS):
            if event >> index & 1:
                self.pulses.append((cycle, index))

        # Handshakes
        ready = self.st_ready.get()
        for c in range(STREAMS):
            if self.stream_drive[c] is not None and ready >> c & 1:
                self.out["stream"][c].sent.append(self.stream_drive[c])
                self.stream_drive[c] = None
        if self.det_drive is not None and self.det_ready.get():
            self.out["det"].sent.append(self.det_drive)
            self.det_drive = None
        if self.sched_drive is not None and self.sched_ready.get():
            self.arms.append((cycle,) + self.sched_drive)
            self.sched_drive = None
        taken = self.rx_valid.get() & self.rx_taking
        if taken:
            data = self.rx_data.get()
            for c in range(STREAMS):
                if taken >> c & 1:
                    self.incoming["stream"][c].receive((data >> (STREAM_BITS * c)) & STREAM_MASK)
        if self.det_out.get():
            self.incoming["det"].receive(self.det_out_data.get(), self.det_late.get())

        # Next offers
        rng = self.rng
        if self.sending:
            for c in range(STREAMS):
                if self.stream_drive[c] is None and rng.random() < 0.5:
                    self.stream_drive[c] = rng.getrandbits(STREAM_BITS)
            if self.det_drive is None and rng.random() < 0.05:
                self.det_drive = rng.getrandbits(DET_BITS)
        if self.sched_drive is None and self.sched_queue:
            self.sched_drive = self.sched_queue.pop(0)
        self.rx_taking = sum(1 << c for c in range(STREAMS) if rng.random() < 0.7)
        self.drive()

    def drive(self):
        self.st_valid.set(sum(1 << c for c in range(STREAMS) if self.stream_drive[c] is not None))
        self.st_data.set(sum(d << (STREAM_BITS * c) for c, d in enumerate(self.stream_drive) if d is not None))
        self.rx_ready.set(self.rx_taking)
        self.det_valid.set(int(self.det_drive is not None))
        if self.det_drive is not None:
            self.det_data.set(self.det_drive)
        self.sched_valid.set(int(self.sched_drive is not None))
        if self.sched_drive is not None:
            self.sched_idx.set(self.sched_drive[0])
            self.sched_time.set(self.sched_drive[1])

    def offer_all(self, target):
        """Offer on every input port at once: four stream messages, a deterministic one and timer 0."""
        rng = self.rng
        self.stream_drive = [rng.getrandbits(STREAM_BITS) for _ in range(STREAMS)]
        self.det_drive = rng.getrandbits(DET_BITS)
        self.sched_drive = (0, target)
        self.first = {"cycle": None, "at": get_sim_time("fs")}
        self.drive()

    def schedule(self, index, target):
        self.sched_queue.append((index, target))

    def expected_fire(self, arm_cycle, target):
        """Cycle of the pulse for a transfer in ``arm_cycle``, from the time seen in every cycle.

        The transfer arms in the next cycle, and the timer fires two cycles after
        the first cycle from the one after the arm whose time has reached the target.
        """
        k = arm_cycle + 2
        while k in self.times:
            if self.times[k] >= target:
                return k + 2
            k += 1
        return None


async def reset_all_classes(dut, side, seed):
    quiet_none()
    env = TbEnv(dut, seed=seed, max_latency=60000)
    survivor = other(side)
    cocotb.start_soon(watchdog(env, 400000))
    flows = {(s, c): Sequence(f"{s} to {other(s)} {'stream ' + str(c) if c != 'det' else 'det'}")
             for s in SIDES for c in list(range(STREAMS)) + ["det"]}
    dies = {s: Classes(env, s, seed * 5 + i, flows) for i, s in enumerate(SIDES)}
    link = unsettled_requests(env)
    for die in dies.values():
        cocotb.start_soon(die.run())
    await env.start()
    await env.wait_link_up()
    ctrl = await env.read_reg(survivor, R_CTRL)
    await write_reg(env, survivor, R_CTRL, ctrl | CTRL_TIME_MASTER)
    await wait_locked(env)

    # Every class both ways, and timers pending on both dies
    backpressure(env)
    generators = [RandomTraffic(env, s, 250, seed * 10 + i, ids=range(8)) for i, s in enumerate(SIDES)]
    tasks = [cocotb.start_soon(g.run()) for g in generators]
    for die in dies.values():
        die.sending = True
    await env.wait_cycles(2000)
    rng = random.Random(seed)
    for index in range(1, EVENTS):
        for s in SIDES:
            now = dies[s].time.get()
            dies[s].schedule(index, now + rng.randint(200, 9000) * 3 * FRACTION)
    await env.wait_cycles(1000)

    for generator in generators:
        generator.count = generator.queued
    for s in SIDES:
        pending = await env.read_reg(s, R_EVT_STATUS)
        env.log.info("%s: timers armed %s, EVT_STATUS %#x", s, dies[s].arms, pending)
    for flow in flows.values():
        flow.lossy_from = flow.head
    reset_at = dies[side].cycle
    link["unsettled"] = True
    await env.reset_die(side, cycles=24)
    dies[side].offer_all(1000 * FRACTION)
    released = env.hosts[side].cycle
    write = Burst(True, 2, 0x3000, 2, 64, INCR)
    fill_write(rng, write, sparse=0)
    read = Burst(False, 3, 0x3400, 2, 64, INCR)
    for item in (write, read):
        assert env.try_queue(side, item)
    apb = cocotb.start_soon(env.read_reg(side, R_ID))
    await env.wait_link_up()

    # Streams must all arrive once the link is up, deterministic messages once both dies are locked
    for key, flow in flows.items():
        if key[1] != "det":
            flow.cut = len(flow.sent)
    await env.wait_cycles(500)
    link["unsettled"] = False
    await wait_locked(env)
    for key, flow in flows.items():
        if key[1] == "det":
            flow.cut = len(flow.sent)
    await env.wait_cycles(4000)
    for die in dies.values():
        die.sending = False
    for task in tasks:
        task.cancel()
    await env.drain(100000)
    await env.wait_cycles(3000)
    env.log.info(env.summary())

    problems = []
    first = dies[side].first
    env.log.info("first cycle after the reset of %s: %s", side, first)
    if first["stream"] != (1 << STREAMS) - 1:
        problems.append(f"{side}: s_stream_ready {first['stream']:#x} in the first cycle after reset")
    if first["sched"] != 1:
        problems.append(f"{side}: tp_sched_ready low in the first cycle after reset")
    if first["det"]:
        problems.append(f"{side}: s_det_ready high in the first cycle after reset, with the link down")
    if (await apb) != ID_VALUE:
        problems.append(f"{side}: ID register read wrong after reset")
    for item in (write, read):
        if item.resp != 0:
            problems.append(f"{item.describe()} from {side} after the reset ended with {item.resp}")
        elif item.issue_cycle - released < 300:
            problems.append(f"{item.describe()} taken at {item.issue_cycle - released} while the link was down")

    for flow in flows.values():
        problems += flow.errors[:3]
        if flow.missing():
            problems.append(f"{flow.name}: {flow.missing()} messages never arrived")
        env.log.info("%s: %d sent, %d before the new link, %d lost", flow.name, len(flow.sent), flow.cut,
                     flow.lost)
        if len(flow.sent) - flow.cut < 20:
            problems.append(f"{flow.name}: only {len(flow.sent) - flow.cut} messages on the new link")

    # Timers: each armed transfer fires once at its cycle, and a reset drops what was pending
    for s in SIDES:
        die = dies[s]
        expected = []
        for cycle, index, target in die.arms:
            if s == side and cycle < reset_at:
                continue
            fire = die.expected_fire(cycle, target)
            if fire is not None and fire < die.cycle - 1:
                expected.append((fire, index))
        seen = [(cycle, index) for cycle, index in die.pulses if not (s == side and cycle < reset_at)]
        if sorted(seen) != sorted(expected):
            problems.append(f"{s}: timer pulses {seen} against predicted {expected}")
        env.log.info("%s timer pulses %s, all %s", s, seen, die.pulses)
    if problems:
        env._fail("; ".join(problems))


@cocotb.test()
async def reset_a_classes(dut):
    await reset_all_classes(dut, "a", 701)


@cocotb.test()
async def reset_b_classes(dut):
    await reset_all_classes(dut, "b", 702)
