"""Software steps and sets of the visible time during traffic, with the slave's clock 100 ppm fast."""
import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from abd_tb_axi import Sig
from abd_tb_det import (FRACTION, INC, R_DET_L, R_EVT_STATUS, R_TIME_OFFSET, STATS, TIME_SET, TIME_STEP, DetModel, DetPort, LockWatch,
                        ModelStep, cover, log_cover, quiet_none, read_stats, set_time_master, signed,
                        start_die_clocks, stat_delta, wait_until)
from abd_tb_env import PERIOD_FS, SIDES, TbEnv, watchdog
from tb_det_links import ReadyWatch
from tb_det_load import Load, StreamStep, check_det_stats
from tb_time_step import FOLLOW_LIMIT, TimeModel, TimeStep, set_or_step

LOCK_LIMIT = 20000
OFFSET_LIMIT_NS = 3.0
FAST_PERIOD_FS = PERIOD_FS - 300

# Cycles from the start of messages, die, step or set, value in cycles of 3 ns
PLAN = [
    (800, "a", TIME_STEP, 1000),
    (2400, "b", TIME_STEP, 5000),
    (3600, "a", TIME_STEP, -2000),
    (5000, "b", TIME_SET, 0),
    (6200, "a", TIME_SET, 1 << 24),
    (7600, "a", TIME_STEP, 3),
    (8200, "a", TIME_SET | TIME_STEP, -50),
]
RUN = 9000


class PpmTimeModel(TimeModel):
    """The master's visible time checked at every edge, and the timers of both dies on their own visible time.

    The slave's clock is not the master's, so its visible time is not
    predicted. Its timers must still fire on the rule, from the visible time
    it shows in each of its cycles.
    """

    def step(self, side, edge):
        if not self.active:
            return
        if side == self.master:
            super().step(side, edge)
        else:
            self._timers(side, edge, self.tp_time[side].get())


# Timer targets in cycles from the arming time, placed around the steps and sets of PLAN
TIMERS = {0: 300, 1: 1500, 2: -100, 3: 2500, 4: 4000, 5: 6000, 6: 1 << 25, 7: 20000}


def timed_offsets(reference, samples):
    """Offset in ns of the reference die's time from the other's, at each reference edge."""
    result = []
    index = 0
    for instant, value in reference:
        while index + 1 < len(samples) and samples[index + 1][0] <= instant:
            index += 1
        if index == 0 or samples[index][0] > instant:
            continue
        (before, earlier), (edge, later) = samples[index - 1], samples[index]
        rate = (later - earlier) / (edge - before)
        result.append((instant, (value - (later + rate * (instant - edge))) / FRACTION))
    return result


@cocotb.test()
async def time_steps_ppm(dut):
    quiet_none()
    seed = 481
    env = TbEnv(dut, seed=seed, max_latency=60000)
    env.period["b"] = FAST_PERIOD_FS
    env.channel["b"].sender_period_fs = FAST_PERIOD_FS
    for side in SIDES:
        env.channel[side].random_skew()
    cocotb.start_soon(watchdog(env, 50000 + LOCK_LIMIT))
    model = DetModel(env, master="a", tolerance=1)
    time_model = PpmTimeModel(env, model)
    ports = {side: DetPort(env, side, model, 1_000_000, seed * 10 + i) for i, side in enumerate(SIDES)}
    load = Load(env, seed)
    watches = {side: LockWatch(env, side) for side in SIDES}
    ready = {side: ReadyWatch(env, side) for side in SIDES}
    steps = {side: [ModelStep(model.commit[side]), StreamStep(load.streams[side]), ports[side], watches[side],
                    ready[side]] for side in SIDES}
    timers = {side: TimeStep(env, time_model, side) for side in SIDES}
    for side in SIDES:
        steps[side].append(timers[side])
    start_die_clocks(env, steps)
    await env.start()
    await set_time_master(env, "a")
    await env.wait_link_up(poll=16)
    link_up = env.cycles["a"] - 16
    load.start()
    await wait_until(env, lambda: all(w.lock_edge is not None for w in watches.values()), 2 * LOCK_LIMIT,
                     "tp_locked on both dies", poll=4)
    lock = max(w.lock_edge for w in watches.values())
    env.log.info("link up about cycle %d, locked a %d b %d, lock %d cycles after link up", link_up,
                 watches["a"].lock_edge, watches["b"].lock_edge, lock - link_up)

    # Anchor the master's base before any software change of its offset
    await env.wait_cycles(600)
    await RisingEdge(env.clock["a"])
    model.time.take_anchor()
    time_model.anchor_edge = round(model.time.t0 / env.period["a"])
    time_model.active = True
    before = {side: await read_stats(env, side) for side in SIDES}
    for watch in watches.values():
        watch.recording = True
    for port in ports.values():
        port.sending = True
    start = env.cycles["a"]
    for side in SIDES:
        now = time_model.tp_time[side].get()
        timers[side].queue.extend((index, now + cycles * INC) for index, cycles in TIMERS.items())
    await wait_until(env, lambda: all(t.idle() for t in timers.values()), 200, "timers armed", poll=4)

    changes = []
    for at, side, control, cycles in PLAN:
        await env.wait_cycles(max(1, start + at - env.cycles["a"]))
        # A set given with a step wins over it
        value = (time_model.tp_time["a"].get() + cycles * INC) if control & TIME_SET else cycles * INC
        instant = get_sim_time("fs")
        await set_or_step(env, side, value, control)
        changes.append((instant, side, control, cycles))
        env.log.info("%s: %s of %d cycles at cycle %d", side, "set" if control & TIME_SET else "step", cycles,
                     round(instant / PERIOD_FS))
    await env.wait_cycles(max(1, start + RUN - env.cycles["a"]))
    for watch in watches.values():
        watch.recording = False
    for port in ports.values():
        port.count = port.sent
    await wait_until(env, lambda: not model.outstanding(), 2000, "all deterministic messages released")
    await env.wait_cycles(200)
    after = {side: await read_stats(env, side) for side in SIDES}
    offset_reg = {side: signed(await env.read_reg(side, R_TIME_OFFSET), 32) for side in SIDES}
    await load.stop()
    env.log.info("model: %s", model.summary())

    problems = []
    if lock - link_up > LOCK_LIMIT:
        problems.append(f"lock {lock - link_up} cycles after link up, limit {LOCK_LIMIT}")

    # The dies' visible times agree within a cycle, except while the slave has yet to follow a master change
    measured = timed_offsets(watches["a"].samples, watches["b"].samples)
    master_changes = [(instant, cycles) for instant, side, _, cycles in changes if side == "a"]
    follow = []
    outside = []
    for instant, cycles in master_changes:
        window = [(t, v) for t, v in measured if instant <= t < instant + (FOLLOW_LIMIT + 20) * PERIOD_FS]
        departed = next((t for t, v in window if abs(v) > OFFSET_LIMIT_NS), None)
        settled = None if departed is None else next(
            (t for t, v in window if t > departed and abs(v) <= OFFSET_LIMIT_NS), None)
        follow.append(None if settled is None else round((settled - instant) / PERIOD_FS))
    for t, v in measured:
        if abs(v) <= OFFSET_LIMIT_NS:
            continue
        if any(instant <= t < instant + (FOLLOW_LIMIT + 20) * PERIOD_FS for instant, _ in master_changes):
            continue
        outside.append((round(t / PERIOD_FS), v))
    steady = [v for t, v in measured
              if not any(instant <= t < instant + (FOLLOW_LIMIT + 20) * PERIOD_FS for instant, _ in master_changes)]
    env.log.info("offset a minus b outside the follow windows over %d samples: %.3f to %.3f ns", len(steady),
                 min(steady), max(steady))
    env.log.info("slave followed the master's changes in %s cycles (writes included)", follow)
    if outside:
        problems.append(f"offset beyond {OFFSET_LIMIT_NS} ns at {len(outside)} edges outside the follow windows, "
                        f"first {outside[0][1]:.2f} ns at cycle {outside[0][0]}")
    for (instant, cycles), cycles_taken in zip(master_changes, follow):
        if cycles_taken is None:
            problems.append(f"the slave did not follow the master's change of {cycles} cycles at cycle "
                            f"{round(instant / PERIOD_FS)} within {FOLLOW_LIMIT + 20} cycles")
    if len(measured) < RUN - 20:
        problems.append(f"only {len(measured)} offset samples")

    # Every timer but 6 fired once, on its own die's visible time
    for side in SIDES:
        fired = sorted(index for index, _ in time_model.fired[side])
        pending = await env.read_reg(side, R_EVT_STATUS) & 0xFF
        env.log.info("%s: timers fired %s, EVT_STATUS %#x", side, sorted(time_model.fired[side]), pending)
        if fired != [0, 1, 2, 3, 4, 5, 7]:
            problems.append(f"{side}: timers fired {fired}, each of 0 to 5 and 7 must fire once")
        if pending != 0x40:
            problems.append(f"{side}: EVT_STATUS reads {pending:#x}, only timer 6 pending")

    # Locked throughout, the port closed until lock, and the measured offset small at the end
    for side in SIDES:
        env.log.info("%s: tp_locked low for %d edges out of reset", side, ready[side].unlocked)
        if ready[side].open_unlocked:
            problems.append(f"{side}: s_det_ready high with tp_locked low at edges {ready[side].open_unlocked[:4]}")
        if not ready[side].unlocked:
            problems.append(f"{side}: tp_locked never seen low")
        if watches[side].unlocked:
            problems.append(f"{side}: tp_locked low for {watches[side].unlocked} cycles after lock")
        env.log.info("%s: TIME_OFFSET %d ns", side, offset_reg[side])
        if abs(offset_reg[side]) > OFFSET_LIMIT_NS:
            problems.append(f"{side}: TIME_OFFSET reads {offset_reg[side]} ns")

    # The master's base gains exactly 384 units in 8 cycles, the fast slave's a little less, so its port
    # opens a cycle later now and then
    for side, allowed in (("a", {8}), ("b", {8, 9})):
        edges = ports[side].accept_edges
        gaps = {b - a for a, b in zip(edges, edges[1:])}
        env.log.info("%s: acceptance gaps %s", side, sorted(gaps))
        if not gaps <= allowed:
            problems.append(f"{side}: acceptance gaps {sorted(gaps)}, {sorted(allowed)} allowed")

    # Deterministic messages within a cycle of L throughout, because releases run on the base
    delta = {side: stat_delta(before[side], after[side]) for side in SIDES}
    problems += check_det_stats(env, model, delta, {side: after[side]["det_slack"] for side in SIDES})
    for side in SIDES:
        excess = model.excess[side]
        env.log.info("%s receives: latency less L %s", side, dict(sorted(excess.items())))
        if min(excess) < -1 or max(excess) > 1:
            problems.append(f"{side} receives with latency less L from {min(excess)} to {max(excess)} cycles")
        if model.released[side] < RUN // 10:
            problems.append(f"{side} released only {model.released[side]} deterministic messages")
    cover(env, "time_steps_slave_fast")
    log_cover(env)
    if problems:
        env._fail("; ".join(problems[:8]))


class LockTrace:
    """tp_locked and tp_time of one die at every edge out of reset."""

    def __init__(self, env, side):
        self.locked = Sig(getattr(env.dut, f"{side}_tp_locked"))
        self.tp_time = Sig(getattr(env.dut, f"{side}_tp_time"))
        self.now = False
        self.falls = []
        self.recording = False
        self.samples = []

    def step(self, edge, instant):
        locked = bool(self.locked.get())
        if self.now and not locked:
            self.falls.append(edge)
        self.now = locked
        if self.recording:
            self.samples.append((instant, self.tp_time.get()))


@cocotb.test()
async def time_relock_ppm(dut):
    """Lock, then the slave and then the master reset alone, with the slave's clock 100 ppm fast."""
    quiet_none()
    env = TbEnv(dut, seed=483)
    env.period["b"] = FAST_PERIOD_FS
    env.channel["b"].sender_period_fs = FAST_PERIOD_FS
    for side in SIDES:
        env.channel[side].random_skew()
    cocotb.start_soon(watchdog(env, 120000))
    traces = {side: LockTrace(env, side) for side in SIDES}
    ready = {side: ReadyWatch(env, side) for side in SIDES}
    start_die_clocks(env, {side: [traces[side], ready[side]] for side in SIDES})
    await env.start()

    problems = []
    window = 5000
    for phase, reset in (("first link", None), ("slave reset", "b"), ("master reset", "a")):
        if reset is not None:
            await env.reset_die(reset, cycles=24)
            problems += await reset_registers(env, reset)
        if reset != "b":
            await set_time_master(env, "a")
        await env.wait_link_up(poll=16)
        link_up = env.cycles["a"] - 16
        waited = await wait_until(env, lambda: all(t.now for t in traces.values()), 2 * LOCK_LIMIT,
                                  f"tp_locked on both dies after the {phase}", poll=4)
        for trace in traces.values():
            trace.falls.clear()
            trace.samples.clear()
            trace.recording = True
        await env.wait_cycles(window)
        for trace in traces.values():
            trace.recording = False
        measured = [v for _, v in timed_offsets(traces["a"].samples, traces["b"].samples)]
        lock = env.cycles["a"] - window - link_up
        env.log.info("%s: locked %d cycles after link up (within %d of the poll), offset a minus b %.3f to %.3f ns "
                     "over %d samples", phase, lock, waited, min(measured), max(measured), len(measured))
        cover(env, f"time_relock_{phase.replace(' ', '_')}")
        if lock > LOCK_LIMIT:
            problems.append(f"{phase}: lock {lock} cycles after link up")
        if max(abs(v) for v in measured) > OFFSET_LIMIT_NS:
            problems.append(f"{phase}: offset reached {max(measured, key=abs):.3f} ns")
        if len(measured) < window - 20:
            problems.append(f"{phase}: only {len(measured)} offset samples")
        for side in SIDES:
            if traces[side].falls:
                problems.append(f"{phase}: {side} tp_locked fell at edges {traces[side].falls[:4]} after lock")

    for side in SIDES:
        if ready[side].open_unlocked:
            problems.append(f"{side}: s_det_ready high with tp_locked low at edges {ready[side].open_unlocked[:4]}")
        env.log.info("%s: tp_locked low for %d edges out of reset", side, ready[side].unlocked)
    log_cover(env)
    if problems:
        env._fail("; ".join(problems[:8]))


async def reset_registers(env, side):
    """Deterministic registers of a die just out of reset, with no message sent since."""
    problems = []
    level = await env.read_reg(side, R_DET_L)
    late = await env.read_reg(side, STATS["det_late"])
    slack = await env.read_reg(side, STATS["det_slack"])
    env.log.info("%s after reset: DET_L %#x, STAT_DET_LATE %d, STAT_DET_SLACK %#x", side, level, late, slack)
    if level != 0x6060:
        problems.append(f"{side}: DET_L reads {level:#x} after reset, 0x6060 expected")
    if late:
        problems.append(f"{side}: STAT_DET_LATE reads {late} after reset")
    if slack & 0xFFFF != 0xFFFF:
        problems.append(f"{side}: STAT_DET_SLACK reads {slack:#x} after reset with no arrival")
    return problems
    if problems:
        env._fail("; ".join(problems[:8]))
