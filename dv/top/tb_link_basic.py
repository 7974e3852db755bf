"""Both dies reach link up, then one write and one read each way."""
import random

import cocotb

from abd_tb_axi import INCR, Burst, fill_write
from abd_tb_env import TbEnv, watchdog


async def one_each_way(env):
    rng = random.Random(5)
    for side in ("a", "b"):
        write = Burst(True, 3, 0x2000 + 0x40 * (side == "b"), 4, 64, INCR)
        fill_write(rng, write, sparse=0)
        assert env.try_queue(side, write)
    await env.drain(8000)
    for side in ("a", "b"):
        read = Burst(False, 3, 0x2000 + 0x40 * (side == "b"), 4, 64, INCR)
        assert env.try_queue(side, read)
    await env.drain(8000)
    for side in ("a", "b"):
        assert env.model.delivered[side] == 2


@cocotb.test()
async def link_basic(dut):
    env = TbEnv(dut, seed=21)
    cocotb.start_soon(watchdog(env, 120000))
    await env.start()
    cycles = await env.wait_link_up()
    env.log.info("link up after %d cycles", cycles)
    await one_each_way(env)
    env.log.info(env.summary())


@cocotb.test()
async def link_basic_ppm(dut):
    env = TbEnv(dut, seed=22, ppm=True)
    for side in ("a", "b"):
        env.channel[side].random_skew()
    env.channel["a"].reverse = True
    cocotb.start_soon(watchdog(env, 120000))
    await env.start()
    await env.wait_link_up()
    await one_each_way(env)
    env.log.info(env.summary())
