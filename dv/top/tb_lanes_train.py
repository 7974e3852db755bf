"""Both dies train to ACTIVE with random lane skew and one direction reversed, then carry AXI traffic."""
import cocotb

from abd_tb_env import SIDES, backpressure, run_traffic, watchdog
from tb_lanes_common import LinkEnv

TRAIN_LIMIT = 30000


async def train_and_run(dut, seed, ppm, reversed_side):
    env = LinkEnv(dut, seed=seed, ppm=ppm)
    for side in SIDES:
        env.channel[side].random_skew()
    env.channel[reversed_side].reverse = True
    env.log.info("skew a to b %s, b to a %s, %s to %s reversed", env.channel["a"].skew,
                 env.channel["b"].skew, reversed_side, "b" if reversed_side == "a" else "a")
    cocotb.start_soon(watchdog(env, 200000))
    await env.start()
    cycles = await env.wait_active(TRAIN_LIMIT)
    env.log.info("training time: both dies ACTIVE %d cycles after reset", cycles + 2)
    await env.check_links({"a": set(), "b": set()}, {side: side == reversed_side for side in SIDES})
    backpressure(env)
    await run_traffic(env, 250, seed=seed, ids=range(8))
    for side in SIDES:
        stats = await env.stats(side)
        env.log.info("%s statistics %s", side, stats)
        assert stats["retrain"] == 0 and stats["train_fail"] == 0, stats
    return cycles


@cocotb.test()
async def train_shared_clock(dut):
    await train_and_run(dut, seed=301, ppm=False, reversed_side="a")


@cocotb.test()
async def train_ppm(dut):
    await train_and_run(dut, seed=302, ppm=True, reversed_side="b")
