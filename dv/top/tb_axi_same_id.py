"""Same-ID writes and reads to one address against a far memory that reorders IDs."""
import random

import cocotb

from abd_tb_axi import INCR, Burst, fill_write
from abd_tb_env import SIDES, RandomTraffic, TbEnv, backpressure, watchdog


@cocotb.test()
async def axi_same_id(dut):
    env = TbEnv(dut, seed=121)
    cocotb.start_soon(watchdog(env, 400000))
    await env.start()
    await env.wait_link_up()
    backpressure(env)
    rng = random.Random(121)

    # Background traffic on other IDs and addresses keeps the far memory reordering
    background = [RandomTraffic(env, side, 150, 1210 + i, ids=range(8, 16), base=0x40000,
                                span=0x20000) for i, side in enumerate(SIDES)]
    tasks = [cocotb.start_soon(g.run()) for g in background]

    # Eight writes of one ID to one line, each with other data, then reads of the line
    for rounds in range(6):
        for side in SIDES:
            target = 0x8000 + 0x40 * rng.randrange(16)
            ident = rng.randrange(4)
            for _ in range(8):
                write = Burst(True, ident, target, 1, 64, INCR)
                fill_write(rng, write, sparse=0.3)
                assert env.try_queue(side, write)
        await env.drain(20000)
        for side in SIDES:
            for ident in range(4):
                for line in range(16):
                    read = Burst(False, ident, 0x8000 + 0x40 * line, 1, 64, INCR)
                    assert env.try_queue(side, read)
        await env.drain(20000)
    for task in tasks:
        await task
    await env.drain(40000)
    env.log.info(env.summary())
