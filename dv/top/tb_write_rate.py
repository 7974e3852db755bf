"""Sustained 256-byte writes from die a alone, against the port rate."""
import random

import cocotb

from abd_tb_axi import INCR, Burst, fill_write
from abd_tb_det import cover, log_cover
from abd_tb_env import TbEnv, watchdog

WRITES = 600
# One 256-byte write every four cycles fills the 64-byte W port
PORT_BYTES_PER_CYCLE = 64


@cocotb.test()
async def write_rate(dut):
    env = TbEnv(dut, seed=521)
    cocotb.start_soon(watchdog(env, 200000))
    await env.start()
    far = env.far["b"]
    far.latency = (2, 10)
    far.ready_chance = 1.0
    await env.wait_link_up()

    rng = random.Random(521)
    host = env.hosts["a"]
    items = []
    for n in range(WRITES):
        item = Burst(True, rng.randrange(16), 0x10000 + 256 * (n % 2048), 4, 64, INCR)
        fill_write(rng, item, sparse=0)
        items.append(item)
        while not env.try_queue("a", item):
            await env.wait_cycles(2)
        while host.pending() >= 96:
            await env.wait_cycles(4)
    await env.drain(100000)

    # Steady state from the 64th completion to the last
    done = sorted(item.done_cycle for item in items)
    window = done[-1] - done[63]
    per_cycle = 256 * (len(done) - 64) / window
    env.log.info("writes alone: %.1f bytes a cycle (%.1f GB/s), %.2f cycles a write, up to %d writes outstanding",
                 per_cycle, per_cycle * 333.33e6 / 1e9, window / (len(done) - 64),
                 env.model.peak[("a", "write")])
    cover(env, "writes_alone_at_port_rate")
    log_cover(env)
    assert per_cycle >= 0.97 * PORT_BYTES_PER_CYCLE, \
        f"writes alone move {per_cycle:.1f} bytes a cycle against the port's {PORT_BYTES_PER_CYCLE}"
