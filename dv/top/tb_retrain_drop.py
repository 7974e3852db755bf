"""Software retrain requests written outside ACTIVE: counted as refused, and no retrain follows."""
import cocotb

from abd_tb_env import SIDES, RandomTraffic, backpressure, watchdog
from abd_tb_model import other
from tb_lanes_common import CTRL_RETRAIN, R_CTRL, LinkEnv

R_STAT_RETRAIN = 0x210
R_STAT_RETRAIN_DROP = 0x23C
LS_ACTIVE = 5
LS_RETRAIN = 6
STATE_NAMES = ("RESET", "SBINIT", "LANETEST", "MAP", "DESKEW", "ACTIVE", "RETRAIN", "FAILED")


async def counters(env):
    return {side: (await env.read_reg(side, R_STAT_RETRAIN), await env.read_reg(side, R_STAT_RETRAIN_DROP))
            for side in SIDES}


async def request_retrain(env, side):
    ctrl = await env.read_reg(side, R_CTRL)
    await env.write_reg(side, R_CTRL, (ctrl & ~CTRL_RETRAIN) | CTRL_RETRAIN)


async def request_outside_active(env, side, states, limit=6000):
    """Wait for ``side`` to be in one of ``states``, write the request, and check the state held."""
    start = env.cycles[side]
    while True:
        before = await env.link_state(side)
        if before in states:
            break
        if env.cycles[side] - start > limit:
            env._fail(f"{side}: none of {[STATE_NAMES[s] for s in states]} within {limit} cycles")
        await env.wait_cycles(4, side)
    await request_retrain(env, side)
    after = await env.link_state(side)
    if after == LS_ACTIVE or after not in states:
        env._fail(f"{side}: request written in {STATE_NAMES[before]} but the die read {STATE_NAMES[after]} "
                  f"right after, so the case is not placed")
    env.log.info("%s: retrain requested in %s at cycle %d", side, STATE_NAMES[before], env.cycles[side])
    return before


def check_rises(env, before, after, retrains, drops, when):
    problems = []
    for side in SIDES:
        rose = (after[side][0] - before[side][0], after[side][1] - before[side][1])
        if rose != (retrains[side], drops[side]):
            problems.append(f"{side} {when}: STAT_RETRAIN rose by {rose[0]} (expected {retrains[side]}), "
                            f"STAT_RETRAIN_DROP by {rose[1]} (expected {drops[side]})")
    return problems


@cocotb.test()
async def retrain_outside_active(dut):
    env = LinkEnv(dut, seed=631, max_latency=20000)
    cocotb.start_soon(watchdog(env, 200000))
    zero = {side: (0, 0) for side in SIDES}
    await env.start()

    # During the first training, on die a only
    await request_outside_active(env, "a", (1, 2, 3, 4))
    await env.wait_link_up()
    await env.wait_cycles(3000)
    trained = await counters(env)
    problems = check_rises(env, zero, trained, {"a": 0, "b": 0}, {"a": 1, "b": 0}, "during training")

    # In RETRAIN on the die that asked and on the die that follows, under AXI load
    backpressure(env)
    generators = [RandomTraffic(env, side, 100000, 6310 + i, ids=range(8)) for i, side in enumerate(SIDES)]
    tasks = [cocotb.start_soon(g.run()) for g in generators]
    for initiator in SIDES:
        await env.wait_cycles(2000)
        before = await counters(env)
        await request_retrain(env, initiator)
        await request_outside_active(env, initiator, (LS_RETRAIN,))
        await request_outside_active(env, other(initiator), (LS_RETRAIN,))
        await env.wait_active(8000, poll=8)
        await env.wait_cycles(4000)
        after = await counters(env)
        problems += check_rises(env, before, after, {"a": 1, "b": 1}, {"a": 1, "b": 1},
                                f"with a retrain from {initiator}")

    for generator in generators:
        generator.count = generator.queued
    for task in tasks:
        await task
    await env.drain(60000)
    env.log.info(env.summary())
    final = await counters(env)
    env.log.info("STAT_RETRAIN and STAT_RETRAIN_DROP at the end: %s", final)
    if problems:
        env._fail("; ".join(problems))
