"""Mapped lanes fail in ACTIVE under AXI load: repair onto the spares, then degrade to 8 lanes."""
import random

import cocotb
from cocotb.triggers import RisingEdge

from abd_tb_env import SIDES, RandomTraffic, backpressure, watchdog
from tb_lanes_common import (IRQ_RETRAIN, R_IRQ_ENABLE, R_IRQ_STATUS, LinkEnv, SidebandLog,
                             TimedFlitMonitor, expected_maps)

REPAIR_LIMIT = 2000
MODES = ("stuck0", "stuck1", "random")


class RetrainWatch:
    """Cycle of every rise of a die's ``irq`` with only the retrain source enabled."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.rises = []
        cocotb.start_soon(self._run())

    async def _run(self):
        irq = getattr(self.env.dut, f"{self.side}_irq")
        while True:
            await RisingEdge(irq)
            self.rises.append(self.env.cycles[self.side])

    async def wait_rise(self, count, limit):
        start = self.env.cycles["a"]
        while len(self.rises) < count:
            if self.env.cycles["a"] - start > limit:
                self.env._fail(f"{self.side}: no retrain within {limit} cycles of the lane failure")
            await self.env.wait_cycles(8)
        return self.rises[count - 1]


def resume_after_pause(cycles, until):
    """First sequenced flit after the longest pause that starts before ``until``.

    The far die keeps sending until the map request reaches it, so the retrain
    shows in each direction as its own pause, and the longest one is taken.
    """
    pauses = [(y - x, y) for x, y in zip(cycles, cycles[1:]) if x < until]
    return max(pauses)[1] if pauses else None


async def fail_lanes(dut, seed, failures, measure_flits=True):
    """Fail one mapped lane from each sending die in ``failures``, one after another, and check each repair."""
    rng = random.Random(seed)
    env = LinkEnv(dut, seed=seed, max_latency=30000)
    for side in SIDES:
        env.channel[side].random_skew()
    monitors = {}
    if measure_flits:
        for side in SIDES:
            monitors[side] = TimedFlitMonitor(env, side)
            env.channel[side].monitor = monitors[side]
    cocotb.start_soon(watchdog(env, 600000))
    await env.start()
    await env.wait_active(30000)
    for side in SIDES:
        await env.write_reg(side, R_IRQ_ENABLE, IRQ_RETRAIN)
        await env.write_reg(side, R_IRQ_STATUS, 0xFF)
    watches = {side: RetrainWatch(env, side) for side in SIDES}
    sideband = {side: SidebandLog(env, side) for side in SIDES}
    backpressure(env)
    generators = [RandomTraffic(env, side, 100000, seed * 10 + i, ids=range(8))
                  for i, side in enumerate(SIDES)]
    tasks = [cocotb.start_soon(g.run()) for g in generators]

    dead = {side: set() for side in SIDES}
    for sender in failures:
        receiver = "b" if sender == "a" else "a"
        await env.wait_cycles(3000)
        rx_map, _, _ = expected_maps(dead[sender], False)
        lane = rng.choice([lane for lane in range(18) if rx_map >> lane & 1])
        mode = rng.choice(MODES)
        dead[sender].add(lane)
        before = {side: await env.stats(side) for side in SIDES}

        # The far die also retrains and raises its irq, so both are cleared before each failure
        for side in SIDES:
            await env.write_reg(side, R_IRQ_STATUS, IRQ_RETRAIN)
        await env.wait_cycles(4)
        count = len(watches[receiver].rises) + 1
        failed_at = env.cycles[receiver]
        env.channel[sender].fail_lane(lane, mode)
        env.log.info("receive lane %d from %s fails (%s) at cycle %d", lane, sender, mode, failed_at)

        # Detection is the irq rise less the three cycles of event, status and irq
        detected = await watches[receiver].wait_rise(count, 6000) - 3
        await env.wait_active(6000, poll=8)
        back = env.cycles[receiver]
        resume = {}
        if measure_flits:
            await env.wait_cycles(400)
            for side in SIDES:
                first = resume_after_pause(monitors[side].seq_cycles(detected), detected + 3000)
                resume[side] = None if first is None else first - detected
        width8 = expected_maps(dead[sender], False)[2]
        env.log.info("lane %d from %s: detected %d cycles after the failure, both ACTIVE after %d, "
                     "first sequenced flit after %s cycles, %s lanes", lane, sender, detected - failed_at,
                     back - detected, resume, 8 if width8 else 16)
        env.log.info("sideband a %s, b %s", sideband["a"].since(failed_at), sideband["b"].since(failed_at))
        await env.wait_cycles(200)
        await env.check_links(dead, {side: False for side in SIDES})
        after = {side: await env.stats(side) for side in SIDES}
        assert after[receiver]["repair"] == before[receiver]["repair"] + 1, (before, after)
        for side in SIDES:
            assert after[side]["train_fail"] == before[side]["train_fail"], after
        late = [f"{side} {value}" for side, value in resume.items() if value is None or value > REPAIR_LIMIT]
        if back - detected > REPAIR_LIMIT:
            late.append(f"both dies ACTIVE after {back - detected}")
        if late:
            env._fail(f"traffic not resumed within {REPAIR_LIMIT} cycles of detection: {late}")

    for generator in generators:
        generator.count = generator.queued
    for task in tasks:
        await task
    await env.drain(150000)
    env.log.info(env.summary())
    for side in SIDES:
        env.log.info("%s statistics %s", side, await env.stats(side))


@cocotb.test()
async def repair_one_each_way(dut):
    await fail_lanes(dut, 321, ["a", "b"])


@cocotb.test()
async def repair_two_same_way(dut):
    await fail_lanes(dut, 322, ["b", "b"])


@cocotb.test()
async def degrade_third_lane(dut):
    await fail_lanes(dut, 323, ["a", "a", "a"], measure_flits=False)
