"""Random traffic against the in-order RAM model on both master ports."""
import cocotb

from abd_tb_env import TbEnv, backpressure, run_traffic, soak, watchdog


@cocotb.test()
async def axi_ram(dut):
    count = 1500 if soak() else 200
    env = TbEnv(dut, seed=111, memory=("ram", "ram"))
    cocotb.start_soon(watchdog(env, 200000 + 200 * count))
    await env.start()
    await env.wait_link_up()
    backpressure(env, far_ready=1.0)
    await run_traffic(env, count, seed=111, ids=range(4))
