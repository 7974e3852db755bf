"""Short resets of one die, and resets on a queued read request or on owed R data."""
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from abd_tb_axi import INCR, Burst
from abd_tb_env import RandomTraffic, TbEnv, run_traffic, watchdog

OWED_MIN = 8


@cocotb.test()
async def reset_pulse(dut):
    """Die a reset for 1, 2 and 3 cycles on an idle link, then traffic both ways."""
    env = TbEnv(dut, seed=191)
    cocotb.start_soon(watchdog(env, 200000))
    await env.start()
    await env.wait_link_up()
    for cycles in (1, 2, 3):
        await env.wait_cycles(500)
        await env.reset_die("a", cycles=cycles)
        await env.wait_link_up()
        await run_traffic(env, 30, 191 + cycles, ids=range(8))
    assert not env.failures
    env.log.info(env.summary())


async def reset_on_queued_read(dut, side, cycles, seed):
    env = TbEnv(dut, seed=seed)
    cocotb.start_soon(watchdog(env, 300000))
    await env.start()
    await env.wait_link_up()
    generator = RandomTraffic(env, side, 400, seed, ids=range(8), write_share=0.2)
    task = cocotb.start_soon(generator.run())

    # Reset starts at the edge after one where a read request sits in the slave's AR queue
    die = getattr(dut, f"u_die_{side}")
    clock = env.clock[side]
    for _ in range(20000):
        await RisingEdge(clock)
        await ReadOnly()
        if int(die.as_ar_valid.value):
            break
    else:
        raise AssertionError(f"{side}: no read request seen in the AR queue")
    await Timer(1, unit="ps")
    generator.count = generator.queued
    await env.reset_die(side, cycles=cycles)

    await env.wait_link_up()
    task.cancel()
    await env.drain(100000)
    await run_traffic(env, 30, seed, ids=range(8))
    assert not env.failures
    env.log.info(env.summary())


@cocotb.test()
async def reset_queued_read_16(dut):
    await reset_on_queued_read(dut, "a", 16, 193)


@cocotb.test()
async def reset_queued_read_20(dut):
    await reset_on_queued_read(dut, "b", 20, 194)


async def read_bursts(env, side, rng, limit=64):
    """Aligned 256-byte reads from one host, up to ``limit`` open."""
    host = env.hosts[side]
    while True:
        if host.pending() < limit:
            item = Burst(False, rng.randrange(16), 0x10000 + 256 * rng.randrange(1024), 4, 64, INCR)
            if env.try_queue(side, item):
                continue
        await env.wait_cycles(4, side)


@cocotb.test()
async def reset_pulse_owed(dut):
    """Die b reset for one cycle, four times, while R data is owed to the last R descriptor."""
    env = TbEnv(dut, seed=195)
    cocotb.start_soon(watchdog(env, 300000))
    await env.start()
    await env.wait_link_up()
    rng = random.Random(195)
    die = dut.u_die_b
    owed = die.u_rxcheck.owed_reg
    delivered = die.rx_flit_valid
    clock = env.clock["b"]

    for round_number in range(4):
        task = cocotb.start_soon(read_bursts(env, "b", rng))

        # Reset at the edge after a delivered flit. No flit can be accepted at
        # that edge, so the count the reset clears is the one the flit left.
        for _ in range(20000):
            await RisingEdge(clock)
            await ReadOnly()
            if int(delivered.value) and int(owed.value) >= OWED_MIN:
                break
        else:
            raise AssertionError(f"round {round_number}: never {OWED_MIN} R data slots owed")
        env.log.info("round %d: reset with %d R data slots owed", round_number, int(owed.value))
        await Timer(1, unit="ps")
        task.cancel()
        await env.reset_die("b", cycles=1)

        await env.wait_link_up()
        await env.drain(100000)

    await run_traffic(env, 30, 195, ids=range(8))
    assert not env.failures
    env.log.info(env.summary())
