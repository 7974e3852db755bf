"""Local error responses (over 256 bytes, across 4 KB) and far SLVERR and DECERR, in per-ID order."""
import cocotb

from abd_tb_axi import DECERR, SLVERR
from abd_tb_env import SIDES, TbEnv, backpressure, run_traffic, watchdog


@cocotb.test()
async def axi_errors(dut):
    env = TbEnv(dut, seed=141)
    cocotb.start_soon(watchdog(env, 400000))
    await env.start()
    for side in SIDES:
        regions = [(0x20000, 0x22000, SLVERR), (0x22000, 0x24000, DECERR)]
        env.far[side].error_regions = regions
        env.model.error_regions[side] = regions
    await env.wait_link_up()
    backpressure(env)
    await run_traffic(env, 300, seed=141, ids=range(4), base=0x18000, span=0x10000,
                      error_share=0.25)
    for side in SIDES:
        assert env.model.local_errors > 0
