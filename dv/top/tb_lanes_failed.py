"""Training with dead lanes: one or two leave 16 lanes on the spares, three leave 8."""
import random

import cocotb

from abd_tb_env import SIDES, backpressure, run_traffic, watchdog
from tb_lanes_common import LinkEnv

TRAIN_LIMIT = 40000
MODES = ("stuck0", "stuck1", "random")


async def train_with_dead(dut, seed, dead_count, reversed_side=None):
    rng = random.Random(seed)
    env = LinkEnv(dut, seed=seed)
    dead = {}
    for side in SIDES:
        env.channel[side].random_skew()
        count = dead_count[side]
        lanes = rng.sample(range(18), count)
        dead[side] = set(lanes)
        for lane in lanes:
            mode = rng.choice(MODES)
            env.channel[side].fail_lane(lane, mode)
            env.log.info("receive lane %d from %s dead (%s)", lane, side, mode)
    if reversed_side:
        env.channel[reversed_side].reverse = True
    cocotb.start_soon(watchdog(env, 200000))
    await env.start()
    cycles = await env.wait_active(TRAIN_LIMIT)
    env.log.info("training time with %s dead lanes: %d cycles", dead_count, cycles + 2)
    await env.check_links(dead, {side: side == reversed_side for side in SIDES})
    backpressure(env)
    await run_traffic(env, 150, seed=seed, ids=range(8))
    for side in SIDES:
        stats = await env.stats(side)
        env.log.info("%s statistics %s", side, stats)
        assert stats["retrain"] == 0, stats


@cocotb.test()
async def one_dead_lane(dut):
    await train_with_dead(dut, 311, {"a": 1, "b": 0})


@cocotb.test()
async def one_dead_lane_each_way_reversed(dut):
    await train_with_dead(dut, 312, {"a": 1, "b": 1}, reversed_side="b")


@cocotb.test()
async def two_dead_lanes(dut):
    await train_with_dead(dut, 313, {"a": 2, "b": 0})


@cocotb.test()
async def two_dead_lanes_each_way_reversed(dut):
    await train_with_dead(dut, 314, {"a": 2, "b": 2}, reversed_side="a")


@cocotb.test()
async def three_dead_lanes(dut):
    await train_with_dead(dut, 315, {"a": 3, "b": 0})


@cocotb.test()
async def three_dead_lanes_reversed(dut):
    await train_with_dead(dut, 316, {"a": 0, "b": 3}, reversed_side="b")
