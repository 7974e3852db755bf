"""Stream classes under random gaps and back-pressure, one class held off, and credits across a one-die reset."""
import random

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from abd_tb_axi import Sig
from abd_tb_det import R_STATUS, STATUS_RX_WIDTH8, STATUS_TX_WIDTH8, cover, log_cover, quiet_none, wait_until
from abd_tb_env import SIDES, TbEnv, backpressure, run_traffic, watchdog
from abd_tb_model import other

STREAMS = 4
STREAM_BITS = 512
MASK = (1 << STREAM_BITS) - 1
R_ARB_WEIGHT = 0x01C
RECEIVE_BUFFER = 128
SEND_BUFFER = 2
# A class that accepts nothing for this long with its sink held off has used all its credits
PLATEAU_CYCLES = 600
IDLE_RETURNS = 300


class ClassFlow:
    """Messages of one class and direction, and what the far master port delivered of them.

    Each message carries its serial number in its low 32 bits and random bits
    above, so a delivery names the message it should be. Every delivery must be
    the next one, except that a reset may lose one contiguous run.
    """

    def __init__(self, name):
        self.name = name
        self.sent = []
        self.head = 0
        self.gaps = []
        self.delivered_at = []
        self.errors = []
        self.allow_gap = False

    def deliver(self, message, cycle):
        serial = message & 0xFFFFFFFF
        if serial >= len(self.sent) or self.sent[serial] != message:
            self.errors.append(f"{self.name}: delivery at cycle {cycle} was never sent")
            return
        if serial < self.head:
            self.errors.append(f"{self.name}: message {serial} delivered again or out of order at cycle "
                               f"{cycle}, {self.head} expected")
            return
        if serial > self.head:
            if not self.allow_gap:
                self.errors.append(f"{self.name}: messages {self.head} to {serial - 1} lost at cycle {cycle}")
            self.gaps.append((self.head, serial))
        self.head = serial + 1
        self.delivered_at.append(cycle)

    def outstanding(self):
        return len(self.sent) - self.head


class StreamDriver:
    """Slave and master stream ports of one die, each class with its own valid and ready chances.

    ``valid`` and ``ready`` per class are chances from 0 to 1. A class whose
    ``hold`` is set keeps its master ready low. A raised valid stays until it is
    taken, and a message on the master port must not change until it is taken.
    """

    def __init__(self, env, side, flows, seed):
        dut = env.dut
        self.env = env
        self.side = side
        self.rng = random.Random(seed)
        self.s_valid = Sig(getattr(dut, f"{side}_s_stream_valid"))
        self.s_ready = Sig(getattr(dut, f"{side}_s_stream_ready"))
        self.s_data = Sig(getattr(dut, f"{side}_s_stream_data"))
        self.m_valid = Sig(getattr(dut, f"{side}_m_stream_valid"))
        self.m_ready = Sig(getattr(dut, f"{side}_m_stream_ready"))
        self.m_data = Sig(getattr(dut, f"{side}_m_stream_data"))
        self.out = [flows[(side, c)] for c in range(STREAMS)]
        self.incoming = [flows[(other(side), c)] for c in range(STREAMS)]
        self.valid = [0.0] * STREAMS
        self.ready = [1.0] * STREAMS
        self.hold = [False] * STREAMS
        self.limit = [None] * STREAMS
        self.driving = [None] * STREAMS
        self.taking = 0
        self.held = [None] * STREAMS
        self.accepted = [0] * STREAMS
        self.last_accept = [0] * STREAMS
        self.cycle = 0

    def step(self, edge, instant):
        self.cycle = edge
        if self.env.in_reset[self.side]:
            self.driving = [None] * STREAMS
            self.held = [None] * STREAMS
            self.taking = 0
            self._drive()
            return

        # Slave handshakes
        ready = self.s_ready.get()
        for c in range(STREAMS):
            if self.driving[c] is not None and ready >> c & 1:
                self.out[c].sent.append(self.driving[c])
                self.accepted[c] += 1
                self.last_accept[c] = edge
                self.driving[c] = None

        # Master handshakes, data held until taken
        valid = self.m_valid.get()
        data = self.m_data.get() if valid else 0
        for c in range(STREAMS):
            if not valid >> c & 1:
                if self.held[c] is not None:
                    self.env._fail(f"{self.side}: class {c} valid dropped before ready, cycle {edge}")
                continue
            message = (data >> (STREAM_BITS * c)) & MASK
            if self.held[c] is not None and self.held[c] != message:
                self.env._fail(f"{self.side}: class {c} data changed while held, cycle {edge}")
            if self.taking >> c & 1:
                self.held[c] = None
                self.incoming[c].deliver(message, edge)
            else:
                self.held[c] = message

        # Next offers
        rng = self.rng
        for c in range(STREAMS):
            flow = self.out[c]
            if self.driving[c] is None and (self.limit[c] is None or len(flow.sent) < self.limit[c]) \
                    and rng.random() < self.valid[c]:
                self.driving[c] = (rng.getrandbits(STREAM_BITS - 32) << 32) | len(flow.sent)
        self.taking = sum(1 << c for c in range(STREAMS) if not self.hold[c] and rng.random() < self.ready[c])
        self._drive()

    def _drive(self):
        self.s_valid.set(sum(1 << c for c in range(STREAMS) if self.driving[c] is not None))
        self.s_data.set(sum(d << (STREAM_BITS * c) for c, d in enumerate(self.driving) if d is not None))
        self.m_ready.set(self.taking)

    def randomize(self):
        """New random source gaps and sink back-pressure per class, sometimes a held-off sink."""
        rng = self.rng
        for c in range(STREAMS):
            self.valid[c] = rng.choice((0.05, 0.3, 0.6, 1.0))
            self.ready[c] = rng.choice((0.1, 0.4, 0.8, 1.0))
            self.hold[c] = rng.random() < 0.15


def make_flows():
    return {(side, c): ClassFlow(f"{side} to {other(side)} class {c}") for side in SIDES for c in range(STREAMS)}


def flow_errors(flows):
    return [error for flow in flows.values() for error in flow.errors]


async def drain(env, drivers, flows, limit=20000):
    for driver in drivers.values():
        driver.valid = [0.0] * STREAMS
        driver.ready = [1.0] * STREAMS
        driver.hold = [False] * STREAMS
    await wait_until(env, lambda: not any(f.outstanding() for f in flows.values())
                     and not any(d is not None for drv in drivers.values() for d in drv.driving),
                     limit, "every stream message delivered", poll=16)

    # Idle until every freed unit has gone back. Credit returns go to the class with the most units waiting,
    # so a few units of a class can wait for as long as other classes keep freeing more.
    await env.wait_cycles(IDLE_RETURNS)


async def plateau(env, driver, c, limit=8000):
    """Wait until class ``c`` of ``driver`` has accepted nothing for PLATEAU_CYCLES."""
    start = env.cycles["a"]
    driver.last_accept[c] = max(driver.last_accept[c], driver.cycle)
    while driver.cycle - driver.last_accept[c] < PLATEAU_CYCLES:
        if env.cycles["a"] - start > limit:
            env._fail(f"{driver.side}: class {c} still accepting {limit} cycles into a held-off sink")
        await env.wait_cycles(64)


async def every_edge(env, side, driver):
    """Step the driver at every edge of its die, reset included, so it sees its ports go quiet."""
    clock = env.clock[side]
    period = env.period[side]
    while True:
        await RisingEdge(clock)
        instant = get_sim_time("fs")
        driver.step(round(instant / period), instant)


async def start_streams(dut, seed, watchdog_cycles):
    quiet_none()
    env = TbEnv(dut, seed=seed)
    for side in SIDES:
        env.channel[side].random_skew()
    cocotb.start_soon(watchdog(env, watchdog_cycles))
    flows = make_flows()
    drivers = {side: StreamDriver(env, side, flows, seed * 10 + i) for i, side in enumerate(SIDES)}
    for side in SIDES:
        cocotb.start_soon(every_edge(env, side, drivers[side]))
    await env.start()
    await env.wait_link_up()
    return env, flows, drivers


def window_rate(flow, first, last):
    return sum(1 for cycle in flow.delivered_at if first <= cycle < last) / (last - first)


async def head_of_line(dut, seed, degrade=False):
    """Random gaps and back-pressure per class, then each class held off in turn beside saturated others."""
    env, flows, drivers = await start_streams(dut, seed, 130000 if degrade else 90000)

    # Three lanes lost each way, so both directions run at 8 lanes
    if degrade:
        for driver in drivers.values():
            driver.randomize()
        for lane in (2, 9, 14):
            for side in SIDES:
                env.channel[side].fail_lane(lane, "stuck0")
            await env.wait_cycles(2500)
        status = {side: await env.read_reg(side, R_STATUS) for side in SIDES}
        if not all(status[side] & 0xF == 5 and status[side] & STATUS_TX_WIDTH8 and status[side] & STATUS_RX_WIDTH8
                   for side in SIDES):
            env._fail(f"not at 8 lanes both ways, STATUS {status}")
        cover(env, "stream_classes_at_8_lanes")

    # Random per-class gaps and back-pressure, redrawn every 400 cycles
    for _ in range(6):
        for driver in drivers.values():
            driver.randomize()
        await env.wait_cycles(400)
    await drain(env, drivers, flows)
    cover(env, "stream_random_gaps_and_holds")

    # Every class held at once with nothing else on the link: the plateau is the credits and the buffers ahead
    problems = []
    reference = await all_plateaus(env, drivers, flows)
    env.log.info("plateaus with every class held at once: %s", reference)
    if len(set(reference.values())) != 1 or min(reference.values()) < RECEIVE_BUFFER + SEND_BUFFER:
        problems.append(f"plateaus {reference} with every class held at once, all equal and at least "
                        f"{RECEIVE_BUFFER} credits and {SEND_BUFFER} send buffer entries expected")

    window = 1000
    plateaus = {}
    for k in range(STREAMS):
        # Baseline: class k idle, the other three saturated both ways
        for driver in drivers.values():
            driver.valid = [0.0 if c == k else 1.0 for c in range(STREAMS)]
            driver.ready = [1.0] * STREAMS
            driver.hold = [False] * STREAMS
        await env.wait_cycles(300)
        base_from = drivers["b"].cycle
        await env.wait_cycles(window)
        base_to = drivers["b"].cycle

        # Class k saturated into a held-off sink on both dies
        delivered = {side: flows[(other(side), k)].head for side in SIDES}
        for driver in drivers.values():
            driver.valid[k] = 1.0
            driver.hold[k] = True
        for side in SIDES:
            await plateau(env, drivers[other(side)], k)
        stall_from = drivers["b"].cycle
        await env.wait_cycles(window)
        stall_to = drivers["b"].cycle
        for side in SIDES:
            flow = flows[(other(side), k)]
            if flow.head != delivered[side]:
                problems.append(f"{flow.name}: {flow.head - delivered[side]} delivered with the sink held off")
            plateaus[(side, k)] = len(flow.sent) - flow.head
            sender = drivers[other(side)]
            if sender.last_accept[k] >= stall_from:
                problems.append(f"{flow.name}: accepted at cycle {sender.last_accept[k]}, after its plateau")

        # The other classes go on as before, together, and none of them starves
        for side in SIDES:
            others = [flows[(other(side), c)] for c in range(STREAMS) if c != k]
            before = sum(window_rate(flow, base_from, base_to) for flow in others)
            during = [window_rate(flow, stall_from, stall_to) for flow in others]
            env.log.info("into %s: %.3f messages a cycle with class %d idle, %.3f (%s) with it held off",
                         side, before, k, sum(during), ", ".join(f"{rate:.3f}" for rate in during))
            if sum(during) < 0.97 * before:
                problems.append(f"into {side}: the other classes deliver {sum(during):.3f} messages a cycle "
                                f"while class {k} is held off, {before:.3f} while it is idle")
            for flow, rate in zip(others, during):
                if rate < 0.5 * before / len(others):
                    problems.append(f"{flow.name}: {rate:.3f} messages a cycle while class {k} is held off")
        await drain(env, drivers, flows)
        cover(env, f"stream_class_{k}_held_off")

    # Beside saturated classes the plateau can stay a message or two short, and it must never pass the reference
    env.log.info("messages outstanding at the plateau of a class held beside three saturated ones: %s", plateaus)
    for key, value in plateaus.items():
        flow = flows[(other(key[0]), key[1])]
        if value > reference[(other(key[0]), key[1])]:
            problems.append(f"{flow.name}: {value} messages outstanding at the plateau beside saturated classes, "
                            f"{reference[(other(key[0]), key[1])]} with every class held")

    # Random again to the end
    for _ in range(3):
        for driver in drivers.values():
            driver.randomize()
        await env.wait_cycles(400)
    await drain(env, drivers, flows)
    problems += flow_errors(flows)
    for flow in flows.values():
        env.log.info("%s: %d messages delivered", flow.name, flow.head)
    log_cover(env)
    if problems:
        env._fail("; ".join(problems[:8]))


@cocotb.test()
async def stream_head_of_line(dut):
    await head_of_line(dut, 611)


@cocotb.test()
async def stream_head_of_line_8(dut):
    """The same with three lanes lost each way first, so the link runs at 8 lanes."""
    await head_of_line(dut, 613, degrade=True)


async def credits_across_reset(dut, reset_side, seed):
    """Class 0 from a into a held-off sink at b, with a part of b's buffer full when one die is reset."""
    env, flows, drivers = await start_streams(dut, seed, 90000)
    a, b = drivers["a"], drivers["b"]
    target = flows[("a", 0)]

    # Reference plateau with b's buffer empty and every credit back
    await env.wait_cycles(IDLE_RETURNS)
    for driver in drivers.values():
        driver.valid = [1.0, 0.5, 0.5, 0.5]
        driver.ready = [1.0, 0.7, 0.7, 0.7]
    b.hold[0] = True
    await plateau(env, a, 0)
    reference = target.outstanding()
    env.log.info("reference plateau of class 0 into b: %d messages", reference)
    a.valid[0] = 0.0
    b.hold[0] = False

    # Fill part of b's buffer, then reset one die with the other classes running
    await wait_until(env, lambda: target.outstanding() == 0 and a.driving[0] is None, 4000,
                     "class 0 empty", poll=16)
    held = 50
    b.hold[0] = True
    a.limit[0] = len(target.sent) + held
    a.valid[0] = 1.0
    await env.wait_cycles(800)
    if target.outstanding() != held:
        env._fail(f"{target.outstanding()} messages of class 0 outstanding, {held} expected")
    first_new = len(target.sent)
    for flow in flows.values():
        flow.allow_gap = True
    await env.reset_die(reset_side, cycles=24)
    at_reset_end = {key: len(flow.sent) for key, flow in flows.items()}
    await env.wait_link_up(poll=16)
    at_link_up = {key: len(flow.sent) for key, flow in flows.items()}
    cover(env, f"stream_credits_reset_{reset_side}")
    a.limit[0] = None
    await plateau(env, a, 0)
    after = len(target.sent) - first_new
    env.log.info("after the reset of %s: %d new messages of class 0 taken into b holding %d", reset_side,
                 after, held)

    await drain(env, drivers, flows)
    problems = flow_errors(flows)
    lost = sum(end - start for start, end in target.gaps)
    expected_held = held if reset_side == "a" else 0
    if reset_side == "a":
        # b keeps its complete messages, so it returns only its free entries
        if lost:
            problems.append(f"class 0 lost {lost} messages that b held across the reset of a")
        if expected_held + after != reference:
            problems.append(f"class 0 took {after} new messages with b holding {held}, so {held + after} "
                            f"outstanding against {reference} before the reset")
    else:
        # b's reset empties its buffers, and every credit comes back
        if lost != held:
            problems.append(f"class 0 lost {lost} messages in the reset of b, {held} were in b's buffer")
        if after != reference:
            problems.append(f"class 0 took {after} new messages after the reset of b, {reference} before it")
    for key, flow in flows.items():
        if len(flow.gaps) > 1:
            problems.append(f"{flow.name}: {len(flow.gaps)} gaps across one reset")

        # The reset die loses what it held, but keeps every message taken after its reset. The survivor's send
        # buffer fills while the link is down and keeps its two messages through the flush. Class 0 from a sits
        # at its limit through the reset, so its buffer is empty.
        if key == ("a", 0):
            continue
        kept = at_reset_end[key] if key[0] == reset_side else at_link_up[key] - SEND_BUFFER
        for start, end in flow.gaps:
            if end > kept:
                problems.append(f"{flow.name}: messages {start} to {end - 1} lost, but every message from {kept} "
                                f"on must arrive ({at_link_up[key]} taken before the link was back)")
        env.log.info("%s: %d delivered, gaps %s, %d taken when the reset ended, %d when the link was back",
                     flow.name, flow.head - sum(e - s for s, e in flow.gaps), flow.gaps, at_reset_end[key],
                     at_link_up[key])

    # Everything flows again after the reset
    for flow in flows.values():
        flow.allow_gap = False
    for _ in range(4):
        for driver in drivers.values():
            driver.randomize()
        await env.wait_cycles(400)
    await drain(env, drivers, flows)
    problems += flow_errors(flows)
    log_cover(env)
    if problems:
        env._fail("; ".join(problems[:8]))


@cocotb.test()
async def stream_credits_reset_a(dut):
    await credits_across_reset(dut, "a", 621)


@cocotb.test()
async def stream_credits_reset_b(dut):
    await credits_across_reset(dut, "b", 623)


@cocotb.test()
async def stream_held_axi(dut):
    """Every stream class saturated into held-off sinks on both dies while AXI runs both ways."""
    env, flows, drivers = await start_streams(dut, 631, 120000)
    backpressure(env)
    start = env.cycles["a"]
    await run_traffic(env, 200, seed=631, ids=range(8))
    alone = env.cycles["a"] - start

    for driver in drivers.values():
        driver.valid = [1.0] * STREAMS
        driver.hold = [True] * STREAMS
    for side in SIDES:
        for c in range(STREAMS):
            await plateau(env, drivers[side], c)
    held = {key: flow.outstanding() for key, flow in flows.items()}
    cover(env, "stream_all_classes_held_off")
    start = env.cycles["a"]
    await run_traffic(env, 200, seed=632, ids=range(8))
    beside = env.cycles["a"] - start
    env.log.info("200 AXI requests each way took %d cycles alone and %d beside held-off streams, which hold %s",
                 alone, beside, sorted(set(held.values())))

    problems = []
    for key, flow in flows.items():
        if flow.outstanding() != held[key]:
            problems.append(f"{flow.name}: {flow.outstanding()} outstanding after the AXI traffic, {held[key]} "
                            f"at the plateau")
    if beside > 1.25 * alone:
        problems.append(f"AXI took {beside} cycles beside held-off streams, {alone} alone")
    await drain(env, drivers, flows)
    problems += flow_errors(flows)
    log_cover(env)
    if problems:
        env._fail("; ".join(problems[:8]))


@cocotb.test()
async def stream_weights(dut):
    """All four classes saturated both ways with stream weights 1, 2, 3 and 4, then 4, 0, 2 and 1."""
    env, flows, drivers = await start_streams(dut, 641, 60000)
    problems = []
    window = 3000
    for weights in ((1, 2, 3, 4), (4, 0, 2, 1)):
        value = 0x111 | sum(w << (4 * (3 + c)) for c, w in enumerate(weights))
        for side in SIDES:
            await env.apb[side].write(R_ARB_WEIGHT, value)
        for driver in drivers.values():
            driver.valid = [1.0] * STREAMS
            driver.ready = [1.0] * STREAMS
            driver.hold = [False] * STREAMS
        await env.wait_cycles(500)
        first = drivers["b"].cycle
        await env.wait_cycles(window)
        last = drivers["b"].cycle
        # The weighted classes share the link by weight, and one of weight 0 only gets what they leave
        weighted = [c for c in range(STREAMS) if weights[c]]
        total = sum(weights)
        for side in SIDES:
            rates = [window_rate(flows[(other(side), c)], first, last) for c in range(STREAMS)]
            placed = sum(rates[c] for c in weighted)
            env.log.info("weights %s, into %s: %s messages a cycle", weights, side,
                         ", ".join(f"{rate:.3f}" for rate in rates))
            for c in weighted:
                share = rates[c] / placed
                target = weights[c] / total
                if abs(share - target) > 0.2 * target:
                    problems.append(f"weights {weights}, class {c} into {side}: share {share:.3f} of the stream "
                                    f"slots, {target:.3f} by weight")
            for c in range(STREAMS):
                if not weights[c] and rates[c] > 0.01:
                    problems.append(f"weights {weights}, class {c} of weight 0 into {side}: {rates[c]:.3f} "
                                    f"messages a cycle beside saturated weighted classes")
        await drain(env, drivers, flows)
        cover(env, f"stream_weights_{''.join(map(str, weights))}")
    problems += flow_errors(flows)
    log_cover(env)
    if problems:
        env._fail("; ".join(problems[:8]))


async def all_plateaus(env, drivers, flows):
    """Every class saturated into held-off sinks on both dies, then the messages each has outstanding."""
    for driver in drivers.values():
        driver.valid = [1.0] * STREAMS
        driver.hold = [True] * STREAMS
    for side in SIDES:
        for c in range(STREAMS):
            await plateau(env, drivers[side], c)
    held = {key: flow.outstanding() for key, flow in flows.items()}
    await drain(env, drivers, flows)
    return held


async def credits_through_retrains(dut, seed, degrade):
    """Plateaus of every class before and after link events under random stream traffic, which must match."""
    env, flows, drivers = await start_streams(dut, seed, 150000)
    await env.wait_cycles(IDLE_RETURNS)
    first = await all_plateaus(env, drivers, flows)
    env.log.info("plateaus before: %s", first)
    for driver in drivers.values():
        driver.randomize()
        driver.hold = [False] * STREAMS
        driver.valid = [0.6] * STREAMS
    if degrade:
        events = [("lane", lane) for lane in (2, 9, 14)]
    else:
        events = [("retrain", side) for side in ("a", "b", "a", "b")]
    for kind, what in events:
        if kind == "lane":
            for side in SIDES:
                env.channel[side].fail_lane(what, "stuck0")
        else:
            ctrl = await env.read_reg(what, 0x004)
            await env.apb[what].write(0x004, ctrl | 0x2)
        await env.wait_cycles(2500)
    status = {side: await env.read_reg(side, R_STATUS) for side in SIDES}
    env.log.info("STATUS after the events: %s", {side: hex(value) for side, value in status.items()})
    await drain(env, drivers, flows)
    second = await all_plateaus(env, drivers, flows)
    env.log.info("plateaus after: %s", second)
    problems = flow_errors(flows)
    for key in first:
        if second[key] != first[key]:
            problems.append(f"{flows[key].name}: {second[key]} messages outstanding at the plateau after the link "
                            f"events, {first[key]} before")
    cover(env, f"stream_credits_{'degrade' if degrade else 'retrains'}")
    log_cover(env)
    if problems:
        env._fail("; ".join(problems[:8]))


@cocotb.test()
async def stream_credits_retrains(dut):
    await credits_through_retrains(dut, 651, degrade=False)


@cocotb.test()
async def stream_credits_degrade(dut):
    await credits_through_retrains(dut, 653, degrade=True)
