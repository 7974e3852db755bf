"""Every flit from b to a corrupted for a while: acks and naks are lost and a must time out."""
import cocotb

from abd_tb_env import SIDES, RandomTraffic, TbEnv, backpressure, watchdog


@cocotb.test()
async def lost_acks(dut):
    env = TbEnv(dut, seed=171, max_latency=30000)
    cocotb.start_soon(watchdog(env, 500000))
    await env.start()
    await env.wait_link_up()
    backpressure(env)
    generators = [RandomTraffic(env, side, 300, 1710 + i, ids=range(8)) for i, side in enumerate(SIDES)]
    tasks = [cocotb.start_soon(g.run()) for g in generators]
    for length in (40, 120, 300):
        await env.wait_cycles(3000)
        env.channel["b"].burst_at(length)
    for task in tasks:
        await task
    await env.drain(80000)
    env.log.info(env.summary())
