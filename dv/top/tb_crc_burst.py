"""Bursts of corrupted words in each direction under AXI load."""
import cocotb

from abd_tb_env import SIDES, RandomTraffic, TbEnv, backpressure, watchdog


@cocotb.test()
async def crc_burst(dut):
    env = TbEnv(dut, seed=161, max_latency=30000)
    cocotb.start_soon(watchdog(env, 500000))
    await env.start()
    await env.wait_link_up()
    backpressure(env)
    generators = [RandomTraffic(env, side, 400, 1610 + i, ids=range(8)) for i, side in enumerate(SIDES)]
    tasks = [cocotb.start_soon(g.run()) for g in generators]
    for burst in range(12):
        await env.wait_cycles(1500)
        side = SIDES[burst % 2]
        env.channel[side].burst_at(2 + 6 * (burst % 4))
    for task in tasks:
        await task
    await env.drain(60000)
    env.log.info(env.summary())
