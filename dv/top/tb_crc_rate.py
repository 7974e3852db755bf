"""Bit errors at about one flit in 500 under AXI load in both directions."""
import cocotb

from abd_tb_env import SIDES, TbEnv, backpressure, run_traffic, soak, watchdog


@cocotb.test()
async def crc_rate(dut):
    count = 3000 if soak() else 400
    env = TbEnv(dut, seed=151, max_latency=20000)
    for side in SIDES:
        # A flit is two words at 16 lanes
        env.channel[side].error_rate = 1 / 1000
    cocotb.start_soon(watchdog(env, 300000 + 300 * count))
    await env.start()
    await env.wait_link_up()
    backpressure(env)
    await run_traffic(env, count, seed=151, ids=range(8))
