"""Payload efficiency of AXI reads and writes of 256 bytes at random alignment in both directions."""
import random
from pathlib import Path

import cocotb

from abd_tb_axi import INCR, Burst, fill_write
from abd_tb_env import SIDES, watchdog
from tb_lanes_common import LinkEnv

TARGET = 0.88
RAW_BYTES_PER_CYCLE = 128
SLOT_BYTES = 16
WARM_UP = 4000
WINDOW = 20000
BASE = 0x10000
SPAN = 0x80000


def burst_256(rng, write, ident):
    """Four beats of 64 bytes from a random byte address, within one 4 KB page."""
    while True:
        addr = rng.randrange(BASE, BASE + SPAN - 320)
        item = Burst(write, ident, addr, 4, 64, INCR)
        if not item.crosses_4k():
            break
    if write:
        fill_write(rng, item, sparse=0)
    return item


async def keep_busy(env, side, rng, state):
    host = env.hosts[side]
    while state["run"]:
        if host.pending() >= 140:
            await env.wait_cycles(4, side)
            continue
        item = burst_256(rng, rng.random() < 0.5, rng.randrange(16))
        if env.try_queue(side, item):
            state["queued"][side] += 1
        else:
            await env.wait_cycles(1, side)


async def sample_outstanding(env, state):
    while state["run"]:
        for side in SIDES:
            host = env.hosts[side]
            state["samples"][side].append((host.reads_out, host.writes_out))
        await env.wait_cycles(16)


@cocotb.test()
async def efficiency(dut):
    seed = 361
    env = LinkEnv(dut, seed=seed, max_latency=20000)
    for side in SIDES:
        env.channel[side].random_skew()
    cocotb.start_soon(watchdog(env, 150000))
    await env.start()
    for side in SIDES:
        far = env.far[side]
        far.ready_chance = 1.0
        far.latency = (2, 10)
    await env.wait_active(30000)

    state = {"run": True, "queued": {side: 0 for side in SIDES}, "samples": {side: [] for side in SIDES}}
    tasks = [cocotb.start_soon(keep_busy(env, side, random.Random(seed + i), state))
             for i, side in enumerate(SIDES)]
    await env.wait_cycles(WARM_UP)
    sampler = cocotb.start_soon(sample_outstanding(env, state))
    start = {side: (await env.stats(side), env.cycles[side]) for side in SIDES}
    await env.wait_cycles(WINDOW)
    end = {side: (await env.stats(side), env.cycles[side]) for side in SIDES}
    state["run"] = False
    await sampler
    for task in tasks:
        await task
    await env.drain(60000)
    env.log.info(env.summary())

    lines = []
    short = []
    for side in SIDES:
        cycles = end[side][1] - start[side][1]
        payload = end[side][0]["payload"] - start[side][0]["payload"]
        flits = end[side][0]["flits"] - start[side][0]["flits"]
        replays = end[side][0]["replay"] - start[side][0]["replay"]
        share = payload * SLOT_BYTES / (RAW_BYTES_PER_CYCLE * cycles)
        busy = 2 * flits / cycles
        per_flit = payload / flits if flits else 0
        lines.append(f"{side} to {'b' if side == 'a' else 'a'}: payload {share:.1%} of raw over {cycles} cycles, "
                     f"{flits} sequenced flits ({busy:.1%} of cycles), {per_flit:.2f} payload slots a flit, "
                     f"{replays} replays")
        samples = state["samples"][side]
        lines.append(f"{side} host: {sum(r for r, _ in samples) / len(samples):.1f} reads and "
                     f"{sum(w for _, w in samples) / len(samples):.1f} writes outstanding on average")
        if share < TARGET:
            short.append(f"{side} {share:.1%}")
    result = "\n".join(lines)
    env.log.info("AXI only, %d and %d bursts queued\n%s", state["queued"]["a"], state["queued"]["b"], result)
    out = Path(__file__).resolve().parents[2] / "build" / "lanes_top" / "efficiency.txt"
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(result + "\n")
    if short:
        env._fail(f"payload below {TARGET:.0%} of raw: {', '.join(short)}")
