"""Reset of one die alone in mid-traffic, with the other die's buffers full and its consumers stalled."""
import random

import cocotb

from abd_tb_axi import INCR, Burst, fill_write
from abd_tb_env import ID_VALUE, R_ID, SIDES, RandomTraffic, TbEnv, backpressure, watchdog
from abd_tb_model import other


async def reset_one(dut, side, seed):
    env = TbEnv(dut, seed=seed)
    survivor = other(side)
    cocotb.start_soon(watchdog(env, 600000))
    await env.start()
    await env.wait_link_up()
    backpressure(env)
    generators = [RandomTraffic(env, s, 250, seed * 10 + i, ids=range(8)) for i, s in enumerate(SIDES)]
    tasks = [cocotb.start_soon(g.run()) for g in generators]
    await env.wait_cycles(3000)

    # Stall the survivor's own consumers so its buffers fill
    far = env.far[survivor]
    host = env.hosts[survivor]
    far.stall = True
    far.ready_chance = 0.0
    host.b_ready_hold = True
    host.r_ready_hold = True
    await env.wait_cycles(3000)

    for generator in generators:
        generator.count = generator.queued
    await env.reset_die(side, cycles=24)

    # An AXI write and read and an APB read in the first cycle after reset ends
    released = env.hosts[side].cycle
    rng = random.Random(seed)
    write = Burst(True, 2, 0x3000, 2, 64, INCR)
    fill_write(rng, write, sparse=0)
    read = Burst(False, 3, 0x3400, 2, 64, INCR)
    for item in (write, read):
        assert env.try_queue(side, item)
    apb = cocotb.start_soon(env.read_reg(side, R_ID))

    await env.wait_cycles(2000)
    far.stall = False
    far.ready_chance = 0.8
    host.b_ready_hold = False
    host.r_ready_hold = False
    for task in tasks:
        task.cancel()
    await env.wait_link_up()
    await env.drain(100000)
    env.log.info(env.summary())

    # The requests waited for the new link and then completed normally
    for item in (write, read):
        assert item.issue_cycle - released > 300, f"{item.describe()} taken while the link was down"
        assert item.resp == 0, f"{item.describe()} ended with {item.resp}"
    assert (await apb) == ID_VALUE

    # The link carries fresh traffic both ways after the reset
    more = [RandomTraffic(env, s, 60, seed * 20 + i, ids=range(8)) for i, s in enumerate(SIDES)]
    for generator in more:
        await generator.run()
    await env.drain(40000)


@cocotb.test()
async def reset_a(dut):
    await reset_one(dut, "a", 181)
