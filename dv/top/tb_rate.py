"""Read and write bandwidth at a 540 ns round trip, and stream class rates through the link."""
import cocotb

import tb_classes
from abd_tb_axi import INCR, Burst
from abd_tb_cover import cover
from abd_tb_env import SIDES, TbEnv, watchdog
from abd_tb_rate import (PORT_BYTES_PER_CYCLE, AxiLoad, StreamLoad, gigabytes, pair, steady_rate,
                         step_loads, write_result)

ROUND_TRIP_CYCLES = 180
TARGET_GBPS = 21.3
READ_BURSTS = 1600
# The far side holds B responses for up to 16 cycles to share a descriptor, which
# moves each edge of the write window. Over 50,000 cycles that is well inside the
# 0.16% between the port rate and the target.
WRITE_BURSTS = 13000
WRITE_WINDOW = 50000
STREAM_TARGET = 1.0
STREAM_WARM_UP = 1000
STREAM_WINDOW = 3000


async def unloaded_round_trip(env, write):
    """Cycles from AW or AR taken to B or last R beat for one 256-byte burst on an idle link."""
    item = Burst(write, 0, 0x2000, 4, 64, INCR)
    if write:
        item.data = [0] * 4
        item.strobes = [(1 << 64) - 1] * 4
    assert env.try_queue("a", item)
    await env.drain(20000)
    return item.done_cycle - item.issue_cycle


async def bandwidth(dut, write):
    kind = "write" if write else "read"
    env = TbEnv(dut, seed=215 if write else 213, max_latency=30000)
    cocotb.start_soon(watchdog(env, 300000))
    await env.start()
    far = env.far["b"]
    far.latency = (0, 0)
    far.ready_chance = 1.0
    far.interleave = False
    await env.wait_link_up()

    # Far memory latency that makes the unloaded round trip 540 ns
    base = await unloaded_round_trip(env, write)
    latency = max(0, ROUND_TRIP_CYCLES - base)
    # Flits leave every other cycle, so a latency step can move the round trip
    # from one cycle short of 180 to one over it; we accept 180 or 181, never less.
    for _ in range(6):
        far.latency = (latency, latency)
        unloaded = await unloaded_round_trip(env, write)
        if ROUND_TRIP_CYCLES <= unloaded <= ROUND_TRIP_CYCLES + 1:
            break
        latency = max(0, latency + ROUND_TRIP_CYCLES - unloaded)
    env.log.info("%s round trip %d cycles without memory latency, %d cycles (%.0f ns) with %d",
                 kind, base, unloaded, 3.0 * unloaded, latency)

    load = AxiLoad(env, "a", 2130 + write, kind="aligned", reads=0.0 if write else 1.0, depth=128)
    task = cocotb.start_soon(load.run())
    bursts = WRITE_BURSTS if write else READ_BURSTS
    while len(load.items) < bursts:
        await env.wait_cycles(64)
    load.running = False
    await task
    await env.drain(100000)

    # Steady state: skip the first 64 completions and the tail after the last full queue
    rate, window = steady_rate(load.items, 64, 128)
    peak = env.model.peak[("a", kind)]
    result = (f"{kind}s of 256 bytes, unloaded round trip {unloaded} cycles ({3.0 * unloaded:.0f} ns) with a "
              f"far memory latency of {latency} cycles, {rate:.2f} bytes a cycle ({gigabytes(rate):.3f} GB/s) "
              f"over {window} cycles, up to {peak} {kind}s outstanding, target {TARGET_GBPS} GB/s "
              f"({PORT_BYTES_PER_CYCLE} bytes a cycle)")
    env.log.info(result)
    write_result(f"{kind}_bandwidth", result)
    if write and window < WRITE_WINDOW:
        env._fail(f"steady state of {window} cycles, shorter than {WRITE_WINDOW}")
    if not ROUND_TRIP_CYCLES <= unloaded <= ROUND_TRIP_CYCLES + 1:
        env._fail(f"unloaded round trip {unloaded} cycles, not {ROUND_TRIP_CYCLES} or one more")
    if gigabytes(rate) < TARGET_GBPS:
        env._fail(f"{kind} bandwidth {gigabytes(rate):.2f} GB/s, target {TARGET_GBPS} GB/s")


@cocotb.test()
async def read_bandwidth(dut):
    await bandwidth(dut, write=False)


@cocotb.test()
async def write_bandwidth(dut):
    await bandwidth(dut, write=True)


async def streams(dut, classes, count=None):
    """Chosen classes saturated from both dies, master ports always ready, no gaps at the PHY."""
    tb_classes.quiet_except("m_stream_valid")
    env = TbEnv(dut, seed=331 + sum(1 << c for c in classes), ready_gaps=(0, 0))
    cocotb.start_soon(watchdog(env, 100000))
    loads = pair({side: StreamLoad(env, side, classes, 3310 + i, limit=count)
                  for i, side in enumerate(SIDES)})
    await env.start()
    await env.wait_link_up()
    for side in SIDES:
        cocotb.start_soon(step_loads(env, side, [loads[side]]))
    start = env.cycles["a"]
    if count is None:
        await env.wait_cycles(STREAM_WARM_UP + STREAM_WINDOW)
    else:
        while any(sum(loads[s].sent) < count * len(classes) for s in SIDES):
            if env.cycles["a"] - start > 60 * count:
                env._fail(f"stream messages still being taken after {60 * count} cycles")
            await env.wait_cycles(64)
    for side in SIDES:
        loads[side].sending = False
    limit = env.cycles["a"] + 5000
    while any(load.outstanding() for load in loads.values()):
        if env.cycles["a"] > limit:
            env._fail(f"stream messages missing: {[load.outstanding() for load in loads.values()]}")
        await env.wait_cycles(16)

    lines = []
    low = []
    for side in SIDES:
        receiver = loads["b" if side == "a" else "a"]
        delivered = receiver.delivered
        if count is None:
            first = start + STREAM_WARM_UP
            last = first + STREAM_WINDOW - 1
        else:
            first = min(delivered[c][0] for c in classes)
            last = max(delivered[c][-1] for c in classes)
        rates = {c: receiver.rate(c, first, last) for c in classes}
        lines.append(f"{side} to {receiver.side}: " + ", ".join(
            f"class {c} {rates[c]:.3f} messages a cycle ({len(delivered[c])} delivered)" for c in classes)
            + f", {sum(rates.values()):.2f} together over {last - first + 1} cycles")
        low += [f"{side} class {c} {rates[c]:.3f}" for c in classes if rates[c] < STREAM_TARGET]
    return env, lines, low


def stream_alone(c):
    async def test(dut):
        env, lines, low = await streams(dut, [c])
        result = "\n".join(lines)
        env.log.info(result)
        write_result(f"stream_class_{c}", result)
        if low:
            env._fail(f"below one message a cycle: {', '.join(low)}")
    test.__name__ = f"stream_class_{c}"
    test.__qualname__ = test.__name__
    return cocotb.test()(test)


stream_class_0 = stream_alone(0)
stream_class_1 = stream_alone(1)
stream_class_2 = stream_alone(2)
stream_class_3 = stream_alone(3)


@cocotb.test()
async def stream_all(dut):
    """All four classes at once both ways: each message once and in order."""
    env, lines, _ = await streams(dut, range(4), count=3000)
    result = "\n".join(lines)
    env.log.info(result)
    write_result("stream_all", result)
    cover("stream_all_classes")
