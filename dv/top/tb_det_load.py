"""Deterministic class at its full rate under full random load, skew and CRC errors."""
import os

import cocotb
from cocotb.triggers import RisingEdge

from abd_tb_det import (DET_L_DEFAULT, R_DET_COMMIT, R_DET_L, R_RX_MAP, R_STATUS, STATUS_RX_WIDTH8,
                        STATUS_TX_WIDTH8, DetModel, DetPort, ErrorMonitor, ModelStep,
                        check_error_stats, cover, log_cover, quiet_none, read_stats,
                        set_time_master, spaced_errors, start_die_clocks, stat_delta, wait_locked, wait_until,
                        write_reg)
from abd_tb_channel import MAX_SKEW
from abd_tb_env import PERIOD_FS, SIDES, RandomTraffic, TbEnv, backpressure, soak, watchdog
from abd_tb_handover import HandOverProbe
from abd_tb_model import other
from tb_classes import StreamPort

class StreamStep:
    def __init__(self, port):
        self.port = port

    def step(self, edge, instant):
        self.port.step(edge)


def message_count(default):
    """ABD_DET_COUNT overrides the messages sent each way, ABD_SOAK multiplies them by four."""
    count = int(os.environ.get("ABD_DET_COUNT", default))
    return 4 * count if soak() else count


def describe_errors(env, sender):
    channel = env.channel[sender]
    recent = [(channel.words_sent - index, label) for index, label in channel.error_log[-3:]]
    text = f"last errors from {sender}, words ago and target: {recent}"
    if channel.monitor is not None:
        text += f", {channel.monitor.rewinds} rewinds"
    return text


class Load:
    """Everything that runs beside the deterministic class: AXI both ways and four stream classes."""

    def __init__(self, env, seed, stream_count=1_000_000):
        self.env = env
        self.axi = [RandomTraffic(env, side, 1_000_000, seed * 10 + i, ids=range(8))
                    for i, side in enumerate(SIDES)]
        self.streams = {side: StreamPort(env, side, stream_count, seed * 10 + 5 + i)
                        for i, side in enumerate(SIDES)}
        for side in SIDES:
            self.streams[side].far = self.streams[other(side)]
        self.tasks = []

    def start(self):
        backpressure(self.env)
        self.tasks = [cocotb.start_soon(g.run()) for g in self.axi]

    async def stop(self, limit=60000):
        for generator in self.axi:
            generator.count = generator.queued
        for port in self.streams.values():
            port.count = max(port.sent)
        for task in self.tasks:
            await task
        await wait_until(self.env, lambda: not any(p.outstanding() for p in self.streams.values()),
                         20000, "all stream messages delivered", poll=16)
        await self.env.drain(limit)
        for side in SIDES:
            self.env.log.info("%s: stream messages received per class %s", side, self.streams[side].received)


async def bring_up(env, model, ports, load=None, monitors=None, probes=None):
    """Clocks, link, lock, then the anchor of the model's time line."""
    extra = {side: [ModelStep(model.commit[side])] for side in SIDES}
    for side in SIDES:
        if load is not None:
            extra[side].append(StreamStep(load.streams[side]))
        extra[side].append(ports[side])
        if probes:
            extra[side].append(probes[side])
    start_die_clocks(env, extra)
    await env.start()
    await set_time_master(env, model.master)
    await env.wait_link_up()
    locked = await wait_locked(env)
    env.log.info("time locked on both dies %d cycles after link up", locked)
    await RisingEdge(env.clock[model.master])
    model.time.take_anchor()


async def run_messages(env, model, ports, count, spacing):
    for port in ports.values():
        port.count = count
        port.sending = True
    taken = await wait_until(env, lambda: all(p.done() for p in ports.values()),
                             max(spacing.values()) * count + 4000, "all deterministic messages taken", poll=64)
    await wait_until(env, lambda: not model.outstanding(), 3000, "all deterministic messages released")
    for side in SIDES:
        edges = ports[side].accept_edges[-count:]
        gaps = [b - a for a, b in zip(edges, edges[1:])]
        env.log.info("%s sends %d messages in %d cycles, acceptance gap %d to %d, mean %.2f", side, count,
                     taken, min(gaps), max(gaps), sum(gaps) / len(gaps))
        if min(gaps) < spacing[side]:
            env._fail(f"{side}: two deterministic messages accepted {min(gaps)} cycles apart, "
                      f"at least {spacing[side]} expected")
    env.log.info("model: %s", model.summary())


def check_det_stats(env, model, delta, slack, level=DET_L_DEFAULT):
    problems = []
    for side in SIDES:
        if delta[side]["det_late"] != model.late[side]:
            problems.append(f"{side} STAT_DET_LATE rose by {delta[side]['det_late']}, the model saw "
                            f"{model.late[side]} late releases")
        value = slack[side] & 0xFFFF
        # An exact release needs the message 6 cycles before its cycle, and the link takes at least
        # the 8-cycle channel and 4 cycles of receive path
        low = 0 if model.late[side] else 5
        if not low <= value <= level - 12:
            problems.append(f"{side} STAT_DET_SLACK reads {value}, outside {low}..{level - 12}")
        env.log.info("%s: STAT_DET_LATE +%d, STAT_DET_SLACK %d", side, delta[side]["det_late"], value)
    return problems


async def full_load(dut, seed, count, ppm=False, degrade=False, clustered=False, level=DET_L_DEFAULT,
                    lenient=None, hand_over=None):
    quiet_none()
    env = TbEnv(dut, seed=seed, ppm=ppm, max_latency=60000)
    for side in SIDES:
        env.channel[side].random_skew()
        skew = env.channel[side].skew
        if max(skew) - min(skew) != MAX_SKEW:
            env._fail(f"{side}: lane skew {skew} does not reach {MAX_SKEW} words, choose another seed")
    per_message = 16 if degrade else 8
    cocotb.start_soon(watchdog(env, 60000 + 14 * per_message * count + (80000 if degrade else 0)))
    lenient = clustered if lenient is None else lenient
    model = DetModel(env, master="a", tolerance=1 if ppm else 0, lenient=lenient)
    ports = {side: DetPort(env, side, model, count, seed * 100 + i) for i, side in enumerate(SIDES)}
    load = Load(env, seed)
    monitors = {}
    if not degrade:
        monitors = {side: ErrorMonitor(env.channel[side].name) for side in SIDES}
        for side in SIDES:
            env.channel[side].monitor = monitors[side]
    model.context = lambda receiver, item: describe_errors(env, other(receiver))
    probes = {side: HandOverProbe.on_die(env, side) for side in SIDES} if hand_over else {}
    await bring_up(env, model, ports, load, probes=probes)
    if level != DET_L_DEFAULT:
        for side in SIDES:
            await write_reg(env, side, R_DET_L, level)
            await write_reg(env, side, R_DET_COMMIT, 1)
    load.start()

    if degrade:
        for sender, lanes in (("a", (2, 9, 14)), ("b", (3, 10, 13))):
            for lane in lanes:
                await env.wait_cycles(2500)
                env.log.info("lane %d from %s fails at cycle %d", lane, sender, env.cycles["a"])
                env.channel[sender].fail_lane(lane, "stuck0")
        start = env.cycles["a"]
        while True:
            status = {side: await env.read_reg(side, R_STATUS) for side in SIDES}
            if all((status[side] & 0xF) == 5 and status[side] & STATUS_TX_WIDTH8 for side in SIDES):
                break
            if env.cycles["a"] - start > 20000:
                env._fail(f"no 8-lane link both ways, STATUS {status}")
            await env.wait_cycles(64)
        for side in SIDES:
            assert status[side] & STATUS_RX_WIDTH8, status
            rx_map = await env.read_reg(other(side), R_RX_MAP)
            env.channel[side].error_lanes = [lane for lane in range(18) if rx_map >> lane & 1]
            env.log.info("%s sends at 8 lanes on %s from cycle %d", side, env.channel[side].error_lanes,
                         env.cycles["a"])
        cover(env, "det_at_8_lanes")
        # The replay after the last retrain holds the packer for a while at 8 lanes
        await env.wait_cycles(3000)

    before = {side: await read_stats(env, side) for side in SIDES}
    for side in SIDES:
        env.channel[side].error_log.clear()
        words_per_flit = 4 if degrade else 2
        if clustered:
            env.channel[side].error_rate = 1 / (500 * words_per_flit)
        else:
            spaced_errors(env.channel[side], env.rng, 2 * per_message * count + 4000,
                          block=500 * words_per_flit)
    await run_messages(env, model, ports, count, {side: per_message for side in SIDES})
    for side in SIDES:
        env.channel[side].error_words.clear()
        env.channel[side].error_rate = 0
    await env.wait_cycles(400)
    after = {side: await read_stats(env, side) for side in SIDES}
    await load.stop()
    env.log.info(env.summary())
    for monitor in monitors.values():
        env.log.info(monitor.summary())

    delta = {side: stat_delta(before[side], after[side]) for side in SIDES}
    for side in SIDES:
        env.log.info("%s statistics over the run: %s", side, delta[side])
    slack = {side: after[side]["det_slack"] for side in SIDES}
    problems = check_det_stats(env, model, delta, slack, level)
    for side in SIDES:
        if not degrade:
            problems += check_error_stats(env, side, delta, monitors, allow_timeouts=2 if clustered else 0)
        elif delta[side]["crc_err"] > env.channel[other(side)].errors_injected:
            problems.append(f"{side} counts {delta[side]['crc_err']} CRC errors for "
                            f"{env.channel[other(side)].errors_injected} bit errors")
        if delta[side]["retrain"] or delta[side]["repair"]:
            problems.append(f"{side}: {delta[side]['retrain']} retrains, {delta[side]['repair']} repairs")
        cover(env, "det_crc_errors", delta[side]["crc_err"])
    cover(env, "det_full_load_ppm" if ppm else "det_full_load_shared")
    if clustered:
        cover(env, "det_late_after_close_errors", sum(model.late.values()))
    log_cover(env)
    spread = {side: sorted(model.deviation[side]) for side in SIDES}
    env.log.info("release deviation from the model's cycle: %s", spread)

    # Latency against L: one value with a shared clock, one cycle either way with the clocks apart
    allowed = 1 if ppm else 0
    for side in SIDES:
        excess = model.excess[side]
        span = [(instant - accepted) / PERIOD_FS - level for accepted, instant, _, _, level in model.records[side]]
        env.log.info("%s receives: latency less L %s in cycles, %.2f to %.2f cycles of 3 ns from edge to edge",
                     side, dict(sorted(excess.items())), min(span), max(span))
        if min(excess) < -allowed or (not lenient and max(excess) > allowed):
            problems.append(f"{side} receives with latency less L from {min(excess)} to {max(excess)} cycles")
        if len(model.records[side]) != count:
            problems.append(f"{side} received {len(model.records[side])} messages, {count} sent")

    for probe in probes.values():
        probe.finish()
        problems += probe.evaluate(env.log, count)
    if problems:
        env._fail("; ".join(problems))

    # Hand-over bound
    breaches = [probe.breach for probe in probes.values() if probe.breach]
    if hand_over == "check" and breaches:
        env._short("; ".join(breaches))


@cocotb.test()
async def det_load_16(dut):
    await full_load(dut, 401, message_count(10000), hand_over="check")


@cocotb.test()
async def det_load_8(dut):
    await full_load(dut, 411, message_count(4500), degrade=True, hand_over="report")


@cocotb.test()
async def det_handover_8(dut):
    """The 8-lane load with the hand-over bound checked, shorter because it is an expected failure."""
    await full_load(dut, 411, 1000, degrade=True, hand_over="check")


@cocotb.test()
async def det_load_random_errors(dut):
    """Errors at random words, so two can fall in one replay window: late only with the flag."""
    await full_load(dut, 461, 2500, clustered=True)


@cocotb.test()
async def det_load_random_errors_l128(dut):
    """The same errors at random words with L = 128, which covers two replays in one window."""
    await full_load(dut, 461, 2500, clustered=True, level=128, lenient=False)


@cocotb.test()
async def det_load_ppm(dut):
    await full_load(dut, 421, message_count(10000), ppm=True, hand_over="check")
