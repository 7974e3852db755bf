"""Commits of L on either die while deterministic messages are in flight, raised and lowered."""
import cocotb

from abd_tb_det import (R_DET_COMMIT, R_DET_L, DetModel, DetPort, cover, log_cover, quiet_none,
                        read_stats, stat_delta, wait_until, write_reg)
from abd_tb_env import SIDES, RandomTraffic, TbEnv, backpressure, watchdog
from tb_det_load import bring_up

# Cycles after the start of messages and the new L, per die. Two commits of a come 100 cycles
# apart, because commits may now come at any rate.
PLAN = {
    "a": [(600, 150), (1300, 40), (2000, 255), (2900, 32), (3000, 200), (3700, 96)],
    "b": [(950, 64), (1650, 255), (2500, 120), (3300, 32), (4000, 96)],
}
# Two lowerings back to back: the second must not open the port before the first allows
BACK_TO_BACK = {
    "a": [(600, 255), (1400, 100), (1400, 32), (2200, 96)],
    "b": [(700, 255), (1500, 100), (1500, 32), (2300, 96)],
}
# From the largest L to the smallest in mid-traffic
EXTREMES = {
    "a": [(600, 255), (1500, 32), (2400, 96)],
    "b": [(800, 255), (1700, 32), (2600, 96)],
}
# Below this L a message may miss its cycle under load, and must then be flagged late
TIGHT_L = 48


class CommitModel(DetModel):
    """Strict for every L that covers the link, lenient below it."""

    def release(self, receiver, data, late, edge, instant):
        head = self.expected[receiver][0] if self.expected[receiver] else None
        self.lenient = head is not None and head.level < TIGHT_L
        super().release(receiver, data, late, edge, instant)


async def commit(env, model, side, level, results):
    await write_reg(env, side, R_DET_L, level)
    await write_reg(env, side, R_DET_COMMIT, 1)
    await env.wait_cycles(4, side)
    shown = (await env.read_reg(side, R_DET_L) >> 8) & 0xFF
    results.append((side, level, shown))
    cover(env, "det_commit_lower" if level < model.commit[side].commits[-1][1] else "det_commit_raise")
    if level in (32, 255):
        cover(env, f"det_commit_to_{level}")


async def run_plan(env, model, side, start, results, plan):
    for at, level in plan[side]:
        await env.wait_cycles(max(1, start + at - env.cycles["a"]))
        await commit(env, model, side, level, results)


async def commits(dut, seed, plan, ppm=False):
    quiet_none()
    env = TbEnv(dut, seed=seed, ppm=ppm, max_latency=40000)
    for side in SIDES:
        env.channel[side].random_skew()
    cocotb.start_soon(watchdog(env, 40000))
    model = CommitModel(env, master="a", tolerance=1 if ppm else 0)
    ports = {side: DetPort(env, side, model, 1_000_000, seed * 10 + i) for i, side in enumerate(SIDES)}
    await bring_up(env, model, ports)
    before = {side: await read_stats(env, side) for side in SIDES}

    backpressure(env)
    generators = [RandomTraffic(env, side, 1_000_000, seed * 10 + 5 + i, ids=range(4))
                  for i, side in enumerate(SIDES)]
    tasks = [cocotb.start_soon(g.run(limit=40)) for g in generators]
    for port in ports.values():
        port.sending = True
    start = env.cycles["a"]
    results = []
    plans = [cocotb.start_soon(run_plan(env, model, side, start, results, plan)) for side in SIDES]
    for task in plans:
        await task
    await env.wait_cycles(800)
    for port in ports.values():
        port.count = port.sent
    await wait_until(env, lambda: not model.outstanding(), 2000, "all deterministic messages released")
    for generator in generators:
        generator.count = generator.queued
    for task in tasks:
        await task
    await env.drain(40000)
    after = {side: await read_stats(env, side) for side in SIDES}
    env.log.info("model: %s", model.summary())

    problems = []
    for side, level, shown in results:
        if shown != level:
            problems.append(f"{side}: DET_L[15:8] reads {shown} after a commit of {level}")
    for side in SIDES:
        edges = ports[side].accept_edges
        for when, previous, level in model.commit[side].commits:
            if level >= previous or not any(e >= when for e in edges):
                continue
            last = max((e for e in edges if e < when), default=None)
            first = min(e for e in edges if e >= when)
            if last is None:
                continue
            # The port must open in the first cycle that the rate rule and the release floor allow,
            # with the L in force in each cycle, so a later raise opens it at once
            watch = model.commit[side]
            floor = last + watch.level_at(last) + 8
            opens = next(t for t in range(last + 8, first + 1) if t + watch.level_at(t) >= floor)
            env.log.info("%s: L %d to %d at edge %d, last accept %d, port due open at %d, first accept %d",
                         side, previous, level, when, last, opens, first)
            if first > opens + 8:
                problems.append(f"{side}: after lowering L from {previous} to {level} the port opened at edge "
                                f"{first}, due at {opens}")
        delta = stat_delta(before[side], after[side])
        if delta["det_late"] != model.late[side]:
            problems.append(f"{side} STAT_DET_LATE rose by {delta['det_late']}, the model saw "
                            f"{model.late[side]} late releases")
    log_cover(env)
    if problems:
        env._fail("; ".join(problems))


@cocotb.test()
async def det_commit(dut):
    await commits(dut, 431, PLAN)


@cocotb.test()
async def det_commit_back_to_back(dut):
    await commits(dut, 433, BACK_TO_BACK)


@cocotb.test()
async def det_commit_ppm(dut):
    await commits(dut, 435, EXTREMES, ppm=True)
