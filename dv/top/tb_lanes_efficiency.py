"""Payload efficiency of a saturated link, from the flit monitors and the statistics registers."""
import cocotb

import tb_classes
from abd_tb_env import SIDES, watchdog
from abd_tb_rate import (AxiLoad, DetLoad, StreamLoad, efficiency_report, lock_time, pair,
                         payload_monitors, read_payload_stats, step_loads, write_result)
from tb_lanes_common import LinkEnv

TARGET = 0.88
WARM_UP = 4000
WINDOW = 20000

# The monitor counts at the PHY and the registers at the packer, a few flits apart at the edges
STAT_TOLERANCE = 0.005


async def efficiency(dut, name, seed, axi_kind, classes):
    if classes:
        tb_classes.quiet_except("m_stream_valid", "m_det_valid")
    env = LinkEnv(dut, seed=seed, max_latency=30000)
    for side in SIDES:
        env.channel[side].random_skew()
    monitors = payload_monitors(env)
    cocotb.start_soon(watchdog(env, 200000))
    await env.start()
    for side in SIDES:
        far = env.far[side]
        far.ready_chance = 1.0
        far.latency = (2, 10)
    if classes:
        await env.apb["a"].write(tb_classes.R_CTRL, tb_classes.CTRL_TIME_MASTER)
    await env.wait_active(30000)
    if classes:
        await lock_time(env)

    # Saturating load on every source
    axi = {side: AxiLoad(env, side, seed + i, kind=axi_kind) for i, side in enumerate(SIDES)}
    tasks = [cocotb.start_soon(load.run()) for load in axi.values()]
    streams = dets = None
    if classes:
        streams = pair({side: StreamLoad(env, side, range(4), seed * 3 + i) for i, side in enumerate(SIDES)})
        dets = pair({side: DetLoad(env, side, seed * 5 + i) for i, side in enumerate(SIDES)})
        for side in SIDES:
            cocotb.start_soon(step_loads(env, side, [streams[side], dets[side]]))
    await env.wait_cycles(WARM_UP)

    start = {side: await read_payload_stats(env, side) for side in SIDES}
    await env.wait_cycles(WINDOW)
    end = {side: await read_payload_stats(env, side) for side in SIDES}

    # Stop, drain and check everything
    for load in axi.values():
        load.running = False
    for task in tasks:
        await task
    if classes:
        for side in SIDES:
            streams[side].sending = False
            dets[side].sending = False
    await env.drain(80000)
    if classes:
        limit = env.cycles["a"] + 20000
        while any(streams[s].outstanding() or dets[s].outstanding() for s in SIDES):
            if env.cycles["a"] > limit:
                env._fail(f"stream or deterministic messages not delivered: "
                          f"{[(streams[s].outstanding(), dets[s].outstanding()) for s in SIDES]}")
            await env.wait_cycles(32)
    env.log.info(env.summary())

    lines = []
    short = []
    problems = []
    for side in SIDES:
        decoder = monitors[side].slots
        first = start[side]["after"]
        last = end[side]["before"]
        report = efficiency_report(decoder, (start[side], end[side]), first, last)
        busy = 2 * report["flits"] / report["cycles"]
        lines.append(f"{side} to {'b' if side == 'a' else 'a'}: payload {report['share']:.1%} of raw over "
                     f"{report['cycles']} cycles ({report['payload']} slots in {report['flits']} flits, "
                     f"{report['payload'] / max(1, report['flits']):.2f} a flit, flits in {busy:.1%} of "
                     f"cycles), registers {report['reg_share']:.1%} ({report['reg_payload']} slots, "
                     f"STAT_FLITS {report['reg_flits']})")
        lines.append(f"{side} slots: {decoder.summary()}")
        if classes:
            stream = streams[side]
            lines.append(f"{side} sent {stream.sent} stream messages, {dets[side].sent} deterministic, "
                         f"{dets[other_side(side)].late} released late")
        if decoder.errors:
            problems.append(f"{side}: flit decode: {'; '.join(decoder.errors[:4])}")
        if abs(report["payload"] - report["reg_payload"]) > STAT_TOLERANCE * report["payload"] + 30:
            problems.append(f"{side}: monitor counts {report['payload']} payload slots, STAT_PAYLOAD "
                            f"{report['reg_payload']}")
        if abs(report["flits"] - report["reg_flits"]) > STAT_TOLERANCE * report["flits"] + 4:
            problems.append(f"{side}: monitor counts {report['flits']} sequenced flits, STAT_FLITS "
                            f"{report['reg_flits']}")
        if report["share"] < TARGET:
            short.append(f"{side} {report['share']:.1%}")
    result = "\n".join(lines)
    env.log.info("%s\n%s", name, result)
    write_result(f"efficiency_{name}", result)
    if problems:
        env._fail("; ".join(problems))
    if short:
        env._fail(f"payload below {TARGET:.0%} of raw: {', '.join(short)}")


def other_side(side):
    return "b" if side == "a" else "a"


@cocotb.test()
async def mixed(dut):
    """AXI of random sizes both ways, all four stream classes and deterministic messages."""
    await efficiency(dut, "mixed", 361, "random", classes=True)


@cocotb.test()
async def axi_256(dut):
    """AXI reads and writes of 256 bytes at random alignment both ways, nothing else."""
    await efficiency(dut, "axi_256", 363, "unaligned", classes=False)
