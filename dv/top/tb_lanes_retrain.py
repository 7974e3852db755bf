"""Software retrains through CTRL under AXI load, from either die and from both at once, lose nothing."""
import cocotb

from abd_tb_env import SIDES, RandomTraffic, backpressure, watchdog
from tb_lanes_common import CTRL_RETRAIN, R_CTRL, LinkEnv, SidebandLog

PLAN = [("a",), ("b",), ("a",), ("a", "b"), ("b",)]


async def request_retrain(env, side):
    ctrl = await env.read_reg(side, R_CTRL)
    await env.write_reg(side, R_CTRL, (ctrl & ~CTRL_RETRAIN) | CTRL_RETRAIN)


@cocotb.test()
async def software_retrain(dut):
    seed = 341
    env = LinkEnv(dut, seed=seed, max_latency=20000)
    for side in SIDES:
        env.channel[side].random_skew()
    env.channel["b"].reverse = True
    cocotb.start_soon(watchdog(env, 300000))
    await env.start()
    await env.wait_active(30000)
    sideband = {side: SidebandLog(env, side) for side in SIDES}
    views = {side: await env.link_view(side) for side in SIDES}
    before = {side: await env.stats(side) for side in SIDES}

    backpressure(env)
    generators = [RandomTraffic(env, side, 100000, seed * 10 + i, ids=range(8))
                  for i, side in enumerate(SIDES)]
    tasks = [cocotb.start_soon(g.run()) for g in generators]
    times = []
    for initiators in PLAN:
        await env.wait_cycles(3000)
        start = env.cycles["a"]
        writes = [cocotb.start_soon(request_retrain(env, side)) for side in initiators]
        for write in writes:
            await write
        # Wait until the retrain shows in STATUS before waiting for ACTIVE again
        await env.wait_cycles(40)
        await env.wait_active(8000, poll=8)
        cycles = env.cycles["a"] - start
        times.append(cycles)
        env.log.info("retrain from %s: both dies ACTIVE %d cycles after the CTRL write, sideband a %s, b %s",
                     "+".join(initiators), cycles, sideband["a"].since(start), sideband["b"].since(start))
    for generator in generators:
        generator.count = generator.queued
    for task in tasks:
        await task
    await env.drain(60000)
    env.log.info(env.summary())

    after = {side: await env.stats(side) for side in SIDES}
    problems = []
    for side in SIDES:
        delta = {name: after[side][name] - before[side][name] for name in after[side]}
        env.log.info("%s statistics over the run: %s", side, delta)
        if delta["retrain"] != len(PLAN):
            problems.append(f"{side} STAT_RETRAIN rose by {delta['retrain']} for {len(PLAN)} retrains")
        if delta["repair"] or delta["train_fail"]:
            problems.append(f"{side} {delta['repair']} repairs, {delta['train_fail']} training failures")
        view = await env.link_view(side)
        if (view["tx_map"], view["rx_map"]) != (views[side]["tx_map"], views[side]["rx_map"]):
            problems.append(f"{side} lane maps changed: {views[side]} to {view}")
    env.log.info("retrain times: %s cycles", times)
    if problems:
        env._fail("; ".join(problems))
