"""Sustained 256-byte reads from die a with a far memory latency that makes a 540 ns round trip."""
import random
from pathlib import Path

import cocotb

from abd_tb_axi import INCR, Burst
from abd_tb_env import TbEnv, watchdog

ROUND_TRIP_CYCLES = 180
READS = 600


@cocotb.test()
async def bandwidth(dut):
    env = TbEnv(dut, seed=211)
    cocotb.start_soon(watchdog(env, 400000))
    await env.start()
    far = env.far["b"]
    far.latency = (0, 0)
    far.ready_chance = 1.0
    far.interleave = False
    await env.wait_link_up()

    # Unloaded round trip with no memory latency
    probe = Burst(False, 0, 0x1000, 4, 64, INCR)
    assert env.try_queue("a", probe)
    await env.drain(20000)
    base = probe.done_cycle - probe.issue_cycle
    far.latency = (max(0, ROUND_TRIP_CYCLES - base),) * 2

    rng = random.Random(211)
    host = env.hosts["a"]
    items = []
    for n in range(READS):
        item = Burst(False, rng.randrange(16), 0x10000 + 256 * rng.randrange(1024), 4, 64, INCR)
        items.append(item)
        while not env.try_queue("a", item):
            await env.wait_cycles(2)
        while host.pending() >= 96:
            await env.wait_cycles(4)
    await env.drain(100000)

    # Steady state from the 64th completion to the last
    done = sorted(item.done_cycle for item in items)
    window = done[-1] - done[63]
    bytes_moved = 256 * (len(done) - 64)
    per_cycle = bytes_moved / window
    loaded = [item.done_cycle - item.issue_cycle for item in items[64:]]
    result = (f"read round trip without memory latency {base} cycles, memory latency "
              f"{far.latency[0]} cycles, {per_cycle:.1f} bytes a cycle, "
              f"{per_cycle * 333.33e6 / 1e9:.1f} GB/s at 333.33 MHz, loaded round trip "
              f"{sum(loaded) / len(loaded):.0f} cycles with up to "
              f"{env.model.peak[('a', 'read')]} reads outstanding")
    env.log.info(result)
    out = Path(__file__).resolve().parents[2] / "build" / "top_tb" / "bandwidth.txt"
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(result + "\n")
