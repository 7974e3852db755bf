"""Narrow bursts of 256 bytes (1 to 8 bytes a beat), INCR, WRAP and FIXED, unaligned starts."""
import cocotb

from abd_tb_env import TbEnv, backpressure, run_traffic, soak, watchdog


@cocotb.test()
async def axi_narrow(dut):
    count = 600 if soak() else 120
    # Random beat interleaving at the far memory can hold one narrow read behind many others
    env = TbEnv(dut, seed=131, max_latency=30000)
    cocotb.start_soon(watchdog(env, 300000 + 800 * count))
    await env.start()
    await env.wait_link_up()
    backpressure(env)
    await run_traffic(env, count, seed=131, ids=range(6), narrow=True)
