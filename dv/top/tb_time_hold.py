"""Time sync with the clocks 100 ppm apart, under traffic, CRC errors and damaged time flits."""
import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from abd_tb_det import (FRACTION, R_STATUS, R_TIME_OFFSET, LockWatch, cover, log_cover, offsets,
                        quiet_none, read_stats, set_time_master, signed, stat_delta, start_die_clocks,
                        wait_until)
from abd_tb_env import SIDES, RandomTraffic, TbEnv, backpressure, soak, watchdog
from abd_tb_flit import KIND_TIME, FlitMonitor

LOCK_LIMIT = 20000
OFFSET_LIMIT_NS = 3.0


class TimeFlitDamage:
    """Damages the next time flit when armed, and with ``and_next`` the flit that follows it too."""

    def __init__(self):
        self.plans = []
        self.follow = False
        self.done = []

    def arm(self, count=1, and_next=False):
        self.plans.append((count, and_next))

    def __call__(self, fields, monitor):
        if self.follow:
            self.follow = False
            self.done.append(("after", fields["kind"], monitor.cycle))
            return True
        if not self.plans or fields["kind"] != KIND_TIME:
            return False
        count, and_next = self.plans[0]
        if count > 1:
            self.plans[0] = (count - 1, and_next)
        else:
            self.plans.pop(0)
            self.follow = and_next
        self.done.append(("time", fields["kind"], monitor.cycle))
        return True


@cocotb.test()
async def time_hold(dut):
    quiet_none()
    window = 300000 if soak() else 100000
    env = TbEnv(dut, seed=441, ppm=True, max_latency=40000)
    # Skew one way only, so deskew delays one path of the exchange and not the other
    env.channel["a"].set_skew([2 * (lane % 2) for lane in range(18)])
    cocotb.start_soon(watchdog(env, 40000 + LOCK_LIMIT + int(window * 1.1)))
    monitors = {side: FlitMonitor(env.channel[side].name) for side in SIDES}
    damage = {side: TimeFlitDamage() for side in SIDES}
    for side in SIDES:
        monitors[side].damage = damage[side]
    watches = {side: LockWatch(env, side) for side in SIDES}
    start_die_clocks(env, {side: [watches[side]] for side in SIDES})
    await env.start()
    await set_time_master(env, "a")
    await env.wait_link_up(poll=16)
    link_up = env.cycles["a"] - 16
    await wait_until(env, lambda: all(w.lock_edge is not None for w in watches.values()), 2 * LOCK_LIMIT,
                     "tp_locked on both dies", poll=8)
    lock = max(w.lock_edge for w in watches.values())
    env.log.info("link up about cycle %d, locked a %d b %d, lock %d cycles after link up", link_up,
                 watches["a"].lock_edge, watches["b"].lock_edge, lock - link_up)
    if lock - link_up > LOCK_LIMIT:
        env._fail(f"lock {lock - link_up} cycles after link up, limit {LOCK_LIMIT}")

    # Traffic and errors for the whole window
    await env.wait_cycles(500)
    before = {side: await read_stats(env, side) for side in SIDES}
    backpressure(env)
    generators = [RandomTraffic(env, side, 1_000_000, 4410 + i, ids=range(4)) for i, side in enumerate(SIDES)]
    tasks = [cocotb.start_soon(g.run(limit=12)) for g in generators]
    for side in SIDES:
        env.channel[side].error_rate = 1 / 1000
    for watch in watches.values():
        watch.recording = True
    start = env.cycles["a"]

    # Damaged time flits from both dies: one, two in a row, one with the flit after it
    plan = [("a", 1, False), ("b", 1, False), ("a", 2, False), ("b", 1, True), ("a", 1, True),
            ("b", 2, False)]
    step = window // (len(plan) + 1)
    # The monitor is costly, so it watches the lanes only around each damaged flit
    for side, count, and_next in plan:
        await env.wait_cycles(step)
        env.channel[side].monitor = monitors[side]
        damage[side].arm(count, and_next)
        await wait_until(env, lambda: not damage[side].plans and not damage[side].follow, 4000,
                         f"time flit from {side} damaged", poll=16)
        env.channel[side].monitor = None
        cover(env, "time_flit_after_damaged" if and_next else f"time_flits_damaged_{count}")
    await env.wait_cycles(max(1, start + window - env.cycles["a"]))
    for watch in watches.values():
        watch.recording = False
    for side in SIDES:
        env.channel[side].error_rate = 0
    for generator in generators:
        generator.count = generator.queued
    for task in tasks:
        await task
    await env.drain(40000)
    after = {side: await read_stats(env, side) for side in SIDES}

    problems = []
    measured = offsets(watches["a"].samples, watches["b"].samples)
    worst = max(measured, key=abs)
    env.log.info("offset a minus b over %d samples: mean %.3f ns, min %.3f, max %.3f", len(measured),
                 sum(measured) / len(measured), min(measured), max(measured))
    for side in SIDES:
        env.log.info("%s: damaged %s, statistics %s", side, damage[side].done,
                     stat_delta(before[side], after[side]))
        if damage[side].plans:
            problems.append(f"{side}: time flit damage left undone: {damage[side].plans}")
        if watches[side].unlocked:
            problems.append(f"{side}: tp_locked low for {watches[side].unlocked} cycles after lock")
        status = await env.read_reg(side, R_STATUS)
        offset = signed(await env.read_reg(side, R_TIME_OFFSET), 32)
        env.log.info("%s: STATUS %#x, TIME_OFFSET %d ns", side, status, offset)
        if abs(offset) > OFFSET_LIMIT_NS:
            problems.append(f"{side}: TIME_OFFSET reads {offset} ns")
    if len(measured) < window - 10:
        problems.append(f"only {len(measured)} offset samples")
    if abs(worst) > OFFSET_LIMIT_NS:
        problems.append(f"offset reached {worst:.3f} ns")
    cover(env, "time_hold_100ppm")
    cover(env, "time_one_sided_skew")
    log_cover(env)
    env.log.info(env.summary())
    if problems:
        env._fail("; ".join(problems))
