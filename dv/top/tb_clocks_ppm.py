"""Random traffic with the two clocks 100 ppm apart, lane skew both ways and one direction reversed."""
import cocotb

from abd_tb_env import SIDES, TbEnv, backpressure, run_traffic, soak, watchdog


@cocotb.test()
async def clocks_ppm(dut):
    count = 2000 if soak() else 300
    env = TbEnv(dut, seed=201, ppm=True)
    for side in SIDES:
        env.channel[side].random_skew()
    env.channel["b"].reverse = True
    cocotb.start_soon(watchdog(env, 250000 + 250 * count))
    await env.start()
    await env.wait_link_up()
    backpressure(env)
    await run_traffic(env, count, seed=201, ids=range(8))
    for side in SIDES:
        assert env.channel[side].max_depth < 2 * env.channel[side].latency + 4
