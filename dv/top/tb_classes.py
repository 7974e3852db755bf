"""Stream, deterministic and time-sync traffic between the two dies."""
import random

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

import abd_tb_env
from abd_tb_axi import Sig
from abd_tb_env import SIDES, TbEnv, backpressure, run_traffic, soak, watchdog
from abd_tb_model import other

STREAMS = 4
STREAM_BITS = 512
R_CTRL = 0x004
R_STAT_DET_LATE = 0x21C
R_STAT_DET_SLACK = 0x220
CTRL_TIME_MASTER = 0x1
DET_L = 96
UNITS_PER_CYCLE = 48
COUNT_MASK = (1 << 32) - 1


def quiet_except(*names):
    """Drop the idle check of the classes a test drives, keep it for the rest."""
    abd_tb_env.LATER_QUIET = tuple(name for name in ("m_stream_valid", "m_det_valid", "tp_event")
                                   if name not in names)


def signed32(value):
    value &= COUNT_MASK
    return value - (1 << 32) if value & (1 << 31) else value


def time_count(tp_time):
    return (tp_time >> 12) & COUNT_MASK


class StreamPort:
    """Four stream classes of one die: random senders at the slave port, random ready at the master."""

    def __init__(self, env, side, count, seed, valid_chance=0.6, ready_chance=0.6):
        dut = env.dut
        self.env = env
        self.side = side
        self.rng = random.Random(seed)
        self.count = count
        self.valid_chance = valid_chance
        self.ready_chance = ready_chance
        self.s_valid = Sig(getattr(dut, f"{side}_s_stream_valid"))
        self.s_ready = Sig(getattr(dut, f"{side}_s_stream_ready"))
        self.s_data = Sig(getattr(dut, f"{side}_s_stream_data"))
        self.m_valid = Sig(getattr(dut, f"{side}_m_stream_valid"))
        self.m_ready = Sig(getattr(dut, f"{side}_m_stream_ready"))
        self.m_data = Sig(getattr(dut, f"{side}_m_stream_data"))
        self.sent = [0] * STREAMS
        self.driving = [None] * STREAMS
        self.ready = 0
        self.received = [0] * STREAMS
        self.held = [None] * STREAMS
        self.expected = [[] for _ in range(STREAMS)]
        self.heads = [0] * STREAMS
        self.far = None

    def done_sending(self):
        return all(sent == self.count for sent in self.sent)

    def outstanding(self):
        return sum(len(queue) - head for queue, head in zip(self.expected, self.heads))

    def step(self, cycle):
        rng = self.rng

        # Slave side handshakes
        ready = self.s_ready.get()
        for c in range(STREAMS):
            if self.driving[c] is not None and ready >> c & 1:
                self.far.expected[c].append(self.driving[c])
                self.sent[c] += 1
                self.driving[c] = None

        # Master side handshakes and held data
        valid = self.m_valid.get()
        if valid:
            data = self.m_data.get()
            for c in range(STREAMS):
                if not valid >> c & 1:
                    if self.held[c] is not None:
                        self.env._fail(f"{self.side}: class {c} valid dropped before ready, "
                                       f"cycle {cycle}")
                    continue
                message = (data >> (STREAM_BITS * c)) & ((1 << STREAM_BITS) - 1)
                if self.held[c] is not None and self.held[c] != message:
                    self.env._fail(f"{self.side}: class {c} data changed while held, cycle {cycle}")
                if self.ready >> c & 1:
                    self.held[c] = None
                    self._deliver(c, message, cycle)
                else:
                    self.held[c] = message
        elif any(held is not None for held in self.held):
            self.env._fail(f"{self.side}: stream valid dropped before ready, cycle {cycle}")

        # Next cycle, a raised valid stays until taken
        changed = False
        for c in range(STREAMS):
            if (self.driving[c] is None and self.sent[c] < self.count
                    and rng.random() < self.valid_chance):
                self.driving[c] = rng.getrandbits(STREAM_BITS)
                changed = True
        if changed:
            word = 0
            for c in range(STREAMS):
                if self.driving[c] is not None:
                    word |= self.driving[c] << (STREAM_BITS * c)
            self.s_data.set(word)
        self.s_valid.set(sum(1 << c for c in range(STREAMS) if self.driving[c] is not None))
        self.ready = sum(1 << c for c in range(STREAMS) if rng.random() < self.ready_chance)
        self.m_ready.set(self.ready)

    def _deliver(self, c, message, cycle):
        queue = self.expected[c]
        head = self.heads[c]
        if head >= len(queue):
            self.env._fail(f"{self.side}: class {c} delivered a message that was never sent, "
                           f"cycle {cycle}")
        if queue[head] != message:
            later = message in queue[head + 1:]
            earlier = message in queue[:head]
            self.env._fail(f"{self.side}: class {c} message {self.received[c]} differs "
                           f"(a later one {later}, an earlier one {earlier}), cycle {cycle}")
        self.heads[c] += 1
        self.received[c] += 1


class DetPort:
    """Deterministic sender and receiver of one die, with its visible time sampled every cycle."""

    def __init__(self, env, side, count, seed, level=DET_L):
        dut = env.dut
        self.env = env
        self.side = side
        self.rng = random.Random(seed)
        self.count = count
        self.level = level
        self.s_valid = Sig(getattr(dut, f"{side}_s_det_valid"))
        self.s_ready = Sig(getattr(dut, f"{side}_s_det_ready"))
        self.s_data = Sig(getattr(dut, f"{side}_s_det_data"))
        self.m_valid = Sig(getattr(dut, f"{side}_m_det_valid"))
        self.m_data = Sig(getattr(dut, f"{side}_m_det_data"))
        self.m_late = Sig(getattr(dut, f"{side}_m_det_late"))
        self.tp_time = Sig(getattr(dut, f"{side}_tp_time"))
        self.sending = False
        self.driving = None
        self.sent = 0
        self.accept_cycles = []
        self.expected = []
        self.head = 0
        self.latencies = []
        self.late = 0
        self.previous_count = None
        self.far = None

    def start(self):
        self.sending = True

    def outstanding(self):
        return len(self.expected) - self.head

    def step(self, cycle):
        tp_time = self.tp_time.get()
        now = time_count(tp_time)

        # Acceptance stamps the launch from this cycle's time, rounded up
        if self.driving is not None and self.s_ready.get():
            launch = (-(-tp_time // 4096)) & COUNT_MASK
            deadline = (launch + UNITS_PER_CYCLE * self.level) & COUNT_MASK
            self.far.expected.append((self.driving, deadline, cycle))
            self.accept_cycles.append(cycle)
            self.sent += 1
            self.driving = None

        # Release
        if self.m_valid.get():
            self._release(now, cycle)
        self.previous_count = now

        # Full rate: valid stays high and the port paces itself
        if self.sending and self.driving is None and self.sent < self.count:
            self.driving = self.rng.getrandbits(128)
            self.s_data.set(self.driving)
        self.s_valid.set(int(self.driving is not None))

    def _release(self, now, cycle):
        if self.head >= len(self.expected):
            self.env._fail(f"{self.side}: deterministic message released with none sent, cycle {cycle}")
        message, deadline, accepted = self.expected[self.head]
        data = self.m_data.get()
        if data != message:
            self.env._fail(f"{self.side}: deterministic message {self.head} differs, cycle {cycle}")
        if self.m_late.get():
            self.late += 1
            self.env._fail(f"{self.side}: m_det_late on message {self.head}, cycle {cycle}")
        if signed32(now - deadline) < 0:
            self.env._fail(f"{self.side}: message {self.head} released early, "
                           f"{-signed32(now - deadline)} units before its deadline, cycle {cycle}")
        if self.previous_count is not None and signed32(self.previous_count - deadline) >= 0:
            self.env._fail(f"{self.side}: message {self.head} released after the first cycle "
                           f"at its deadline, cycle {cycle}")
        self.latencies.append(cycle - accepted)
        self.head += 1


async def die_clock(env, side, ports):
    """Step this die's ports once per rising edge, on the same cycle count for both dies."""
    clock = env.clock[side]
    period = env.period[side]
    while True:
        await RisingEdge(clock)
        if env.in_reset[side]:
            continue
        cycle = round(get_sim_time("fs") / period)
        for port in ports:
            port.step(cycle)


async def set_time_master(env, side):
    await env.apb[side].write(R_CTRL, CTRL_TIME_MASTER)
    readback = await env.read_reg(side, R_CTRL)
    assert readback & CTRL_TIME_MASTER, f"{side}: CTRL reads {readback:#x}"


async def wait_until(env, condition, limit, what, poll=32):
    start = env.cycles["a"]
    while not condition():
        if env.cycles["a"] - start > limit:
            env._fail(f"{what} not reached in {limit} cycles")
        await env.wait_cycles(poll)
    return env.cycles["a"] - start


class LockWatch:
    """tp_locked of both dies and their visible time, sampled at every edge of the die."""

    def __init__(self, env, side):
        self.side = side
        self.locked = Sig(getattr(env.dut, f"{side}_tp_locked"))
        self.tp_time = Sig(getattr(env.dut, f"{side}_tp_time"))
        self.lock_cycle = None
        self.unlocked_cycles = 0
        self.recording = False
        self.samples = []
        self.period = env.period[side]

    def step(self, cycle):
        locked = self.locked.get()
        if locked and self.lock_cycle is None:
            self.lock_cycle = cycle
        if not locked and self.lock_cycle is not None:
            self.unlocked_cycles += 1
        if self.recording:
            self.samples.append((get_sim_time("fs"), self.tp_time.get()))


def offsets(reference, other_samples):
    """Offset in ns of one die's time from the other's at each reference sample.

    The other die's time is advanced from its last edge to the reference instant
    at the rate it showed over its last cycle, so the sampling phase between the
    two clocks does not count as offset.
    """
    result = []
    index = 0
    for instant, value in reference:
        while index + 1 < len(other_samples) and other_samples[index + 1][0] <= instant:
            index += 1
        if index == 0 or other_samples[index][0] > instant:
            continue
        (before, earlier), (edge, later) = other_samples[index - 1], other_samples[index]
        rate = (later - earlier) / (edge - before)
        estimate = later + rate * (instant - edge)
        result.append((value - estimate) / 65536)
    return result


@cocotb.test()
async def streams(dut):
    quiet_except("m_stream_valid")
    count = 2000 if soak() else 500
    env = TbEnv(dut, seed=301)
    cocotb.start_soon(watchdog(env, 60000 + 60 * count))
    ports = {side: StreamPort(env, side, count, 3010 + i) for i, side in enumerate(SIDES)}
    for side in SIDES:
        ports[side].far = ports[other(side)]
    await env.start()
    await env.wait_link_up()

    # Light AXI load alongside
    backpressure(env)
    axi = cocotb.start_soon(run_traffic(env, 60, seed=301, ids=range(4)))
    for side in SIDES:
        cocotb.start_soon(die_clock(env, side, [ports[side]]))

    taken = await wait_until(env, lambda: all(p.done_sending() for p in ports.values()), 40 * count,
                             "all stream messages taken", poll=8)
    delivered = await wait_until(env, lambda: not any(p.outstanding() for p in ports.values()), 20000,
                                 "all stream messages delivered", poll=8)
    env.log.info("%d messages a class each way taken in %d cycles, delivered %d cycles later",
                 count, taken, delivered)
    await axi
    await env.wait_cycles(500)
    for side in SIDES:
        port = ports[side]
        assert port.received == [count] * STREAMS, f"{side}: received {port.received}"
        assert not port.outstanding()
        env.log.info("%s: %s messages received per class", side, port.received)
    env.log.info(env.summary())


@cocotb.test()
async def deterministic(dut):
    quiet_except("m_det_valid")
    count = 40000 if soak() else 10000
    env = TbEnv(dut, seed=311)
    cocotb.start_soon(watchdog(env, 80000 + 10 * count))
    ports = {side: DetPort(env, side, count, 3110 + i) for i, side in enumerate(SIDES)}
    watches = {side: LockWatch(env, side) for side in SIDES}
    for side in SIDES:
        ports[side].far = ports[other(side)]
        cocotb.start_soon(die_clock(env, side, [watches[side], ports[side]]))
    await env.start()
    await set_time_master(env, "a")
    await env.wait_link_up()
    await wait_until(env, lambda: all(w.lock_cycle is not None for w in watches.values()), 40000,
                     "tp_locked on both dies")
    env.log.info("locked at cycles %s", {s: w.lock_cycle for s, w in watches.items()})

    for side in SIDES:
        ports[side].start()
    await wait_until(env, lambda: all(p.sent == count for p in ports.values()), 10 * count + 2000,
                     "all deterministic messages taken")
    await wait_until(env, lambda: not any(p.outstanding() for p in ports.values()), 2 * DET_L + 400,
                     "all deterministic messages released")
    await env.wait_cycles(2 * DET_L)

    for side in SIDES:
        port = ports[side]
        gaps = [b - a for a, b in zip(port.far.accept_cycles, port.far.accept_cycles[1:])]
        spread = sorted(set(port.latencies))
        env.log.info("%s: %d released, latency %s cycles, acceptance gaps %d to %d, mean %.2f",
                     side, len(port.latencies), spread, min(gaps), max(gaps), sum(gaps) / len(gaps))
        assert len(port.latencies) == count
        assert min(gaps) >= 8, f"{other(side)}: two messages accepted {min(gaps)} cycles apart"
        assert len(spread) == 1, f"{side}: latency varies over {spread}"
        late = await env.read_reg(side, R_STAT_DET_LATE)
        slack = await env.read_reg(side, R_STAT_DET_SLACK) & 0xFFFF
        env.log.info("%s: STAT_DET_LATE %d, STAT_DET_SLACK %d", side, late, slack)
        assert late == 0, f"{side}: STAT_DET_LATE reads {late}"
        assert watches[side].unlocked_cycles == 0, \
            f"{side}: tp_locked low for {watches[side].unlocked_cycles} cycles after lock"


@cocotb.test()
async def time_sync(dut):
    quiet_except()
    window = 60000 if soak() else 20000
    env = TbEnv(dut, seed=321, ppm=True)
    cocotb.start_soon(watchdog(env, 60000 + window))
    watches = {side: LockWatch(env, side) for side in SIDES}
    for side in SIDES:
        cocotb.start_soon(die_clock(env, side, [watches[side]]))
    await env.start()
    reset_end = round(get_sim_time("fs") / env.period["a"])
    await set_time_master(env, "a")
    await env.wait_link_up(poll=16)
    link_up = round(get_sim_time("fs") / env.period["a"]) - 16
    await wait_until(env, lambda: all(w.lock_cycle is not None for w in watches.values()), 30000,
                     "tp_locked on both dies", poll=8)
    lock = max(w.lock_cycle for w in watches.values())
    env.log.info("reset ends at cycle %d, link up about %d, locked a %d b %d, lock %d cycles "
                 "after link up", reset_end, link_up, watches["a"].lock_cycle,
                 watches["b"].lock_cycle, lock - link_up)

    for watch in watches.values():
        watch.recording = True
    await env.wait_cycles(window)
    for watch in watches.values():
        watch.recording = False

    measured = offsets(watches["a"].samples, watches["b"].samples)
    worst = max(measured, key=abs)
    env.log.info("offset a minus b over %d samples: mean %.3f ns, min %.3f, max %.3f",
                 len(measured), sum(measured) / len(measured), min(measured), max(measured))
    for side in SIDES:
        assert watches[side].unlocked_cycles == 0, \
            f"{side}: tp_locked low for {watches[side].unlocked_cycles} cycles after lock"
    assert len(measured) >= window - 10
    assert lock - link_up <= 20000, f"lock {lock - link_up} cycles after link up"
    assert abs(worst) <= 3.0, f"offset reached {worst:.3f} ns"
