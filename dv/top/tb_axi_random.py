"""Random reads and writes both ways at once, every burst type and size, out-of-order far memory."""
import cocotb

from abd_tb_env import TbEnv, backpressure, run_traffic, soak, watchdog


async def hold_responses(env):
    """Hold B and R ready low for a while so that both hosts reach 64 outstanding of each."""
    await env.wait_cycles(2000)
    for host in env.hosts.values():
        host.b_ready_hold = True
        host.r_ready_hold = True
    await env.wait_cycles(4000)
    for host in env.hosts.values():
        host.b_ready_hold = False
        host.r_ready_hold = False


@cocotb.test()
async def axi_random(dut):
    count = 3000 if soak() else 400
    env = TbEnv(dut, seed=101, max_latency=12000)
    cocotb.start_soon(watchdog(env, 200000 + 200 * count))
    await env.start()
    await env.wait_link_up()
    backpressure(env)
    cocotb.start_soon(hold_responses(env))
    await run_traffic(env, count, seed=101, ids=range(8), sparse=0.2, high=0x0000_7F00_0000_0000)

    # Cover points: every burst type and size both ways, and 64 requests outstanding
    assert not env.model.missing_cover(), env.model.missing_cover()
    for kind in ("read", "write"):
        peak = max(env.model.peak[(side, kind)] for side in ("a", "b"))
        assert peak == 64, f"at most {peak} {kind}s outstanding"
