"""Isolated bit errors in alignment markers over a long run under AXI load: counted, no lane removed."""
import random

import cocotb

from abd_tb_env import SIDES, RandomTraffic, backpressure, watchdog
from tb_lanes_common import LinkEnv, MarkerHits

HITS = 64


@cocotb.test()
async def marker_errors(dut):
    seed = 331
    env = LinkEnv(dut, seed=seed, max_latency=20000)
    hits = {}
    for i, side in enumerate(SIDES):
        env.channel[side].random_skew()
        hits[side] = MarkerHits(random.Random(seed * 3 + i), range(16))
        env.channel[side].monitor = hits[side]
    cocotb.start_soon(watchdog(env, HITS * 4 * 257 + 150000))
    await env.start()
    await env.wait_active(30000)
    views = {side: await env.link_view(side) for side in SIDES}
    before = {side: await env.stats(side) for side in SIDES}

    backpressure(env)
    generators = [RandomTraffic(env, side, 100000, seed * 10 + i, ids=range(8))
                  for i, side in enumerate(SIDES)]
    tasks = [cocotb.start_soon(g.run()) for g in generators]
    for side in SIDES:
        hits[side].armed = True
    while any(len(hits[side].hits) < HITS for side in SIDES):
        await env.wait_cycles(1000)
    for side in SIDES:
        hits[side].armed = False
    env.log.info("markers hit: %s", {side: hits[side].summary() for side in SIDES})
    for generator in generators:
        generator.count = generator.queued
    for task in tasks:
        await task
    await env.drain(60000)
    env.log.info(env.summary())

    after = {side: await env.stats(side) for side in SIDES}
    problems = []
    for sender in SIDES:
        receiver = "b" if sender == "a" else "a"
        injected = len(hits[sender].hits)
        delta = {name: after[receiver][name] - before[receiver][name] for name in after[receiver]}
        env.log.info("%s receiving %d bad markers: %s", receiver, injected, delta)
        if delta["marker_err"] != injected:
            problems.append(f"{receiver} STAT_MARKER_ERR rose by {delta['marker_err']} for {injected} bad markers")
        if delta["retrain"] or delta["repair"]:
            problems.append(f"{receiver} retrained {delta['retrain']} times, {delta['repair']} repairs")
        replays = after[sender]["replay"] - before[sender]["replay"]
        if replays > injected:
            problems.append(f"{sender} started {replays} replays for {injected} bad markers")
    for side in SIDES:
        view = await env.link_view(side)
        if (view["tx_map"], view["rx_map"], view["status"] & 0x3FF) != \
                (views[side]["tx_map"], views[side]["rx_map"], views[side]["status"] & 0x3FF):
            problems.append(f"{side} lane maps or status changed: {views[side]} to {view}")
    if problems:
        env._fail("; ".join(problems))
