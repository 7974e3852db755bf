"""A lane fails under AXI load: the link repairs onto a spare and nothing is lost."""
import cocotb

from abd_tb_env import R_STATUS, SIDES, RandomTraffic, TbEnv, backpressure, watchdog
from abd_tb_flit import KIND_SEQ, FlitMonitor

STATUS_TX_WIDTH8 = 1 << 6
STATUS_RX_WIDTH8 = 1 << 7


def longest_pause(monitor, after):
    """Most cycles between two sequenced flits from ``a`` after cycle ``after``."""
    cycles = [f["cycle"] for f in monitor.flits if f["kind"] == KIND_SEQ and f["cycle"] >= after]
    return max((y - x for x, y in zip(cycles, cycles[1:])), default=0)


async def lane_failure(dut, seed, failures, width8):
    env = TbEnv(dut, seed=seed, max_latency=30000)
    monitor = FlitMonitor(env.channel["a"].name)
    env.channel["a"].monitor = monitor
    cocotb.start_soon(watchdog(env, 400000))
    await env.start()
    await env.wait_link_up()
    backpressure(env)
    # Traffic runs through every failure and for a while after the last one
    generators = [RandomTraffic(env, side, 100000, seed * 10 + i, ids=range(8)) for i, side in enumerate(SIDES)]
    tasks = [cocotb.start_soon(g.run()) for g in generators]
    first = None
    for side, lane, mode in failures:
        await env.wait_cycles(3000)
        env.log.info("lane %d from %s fails (%s) at cycle %d", lane, side, mode, env.cycles["a"])
        env.channel[side].fail_lane(lane, mode)
        first = first if first is not None else env.channel["a"].words_sent
    await env.wait_cycles(8000)
    for generator in generators:
        generator.count = generator.queued
    for task in tasks:
        await task
    await env.drain(100000)
    await env.wait_link_up()
    status = {side: await env.read_reg(side, R_STATUS) for side in SIDES}
    env.log.info("STATUS a %#x b %#x", status["a"], status["b"])
    env.log.info(env.summary())
    if not width8:
        env.log.info("longest pause in sequenced flits from a after the first failure: %d words",
                     longest_pause(monitor, first))
    assert bool(status["a"] & STATUS_TX_WIDTH8) == width8
    assert bool(status["b"] & STATUS_RX_WIDTH8) == width8
    assert not status["b"] & STATUS_TX_WIDTH8 and not status["a"] & STATUS_RX_WIDTH8


@cocotb.test()
async def lane_repair(dut):
    await lane_failure(dut, 241, [("a", 5, "stuck0"), ("b", 12, "random")], width8=False)
