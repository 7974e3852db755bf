"""Time sync with the clocks 100 ppm apart under full load, CRC errors and a lane repair."""
import cocotb
from cocotb.triggers import RisingEdge

from abd_tb_det import (R_RX_MAP, R_TIME_OFFSET, DetModel, DetPort, LockWatch, ModelStep, cover, log_cover,
                        offsets, quiet_none, read_stats, set_time_master, signed, start_die_clocks, stat_delta,
                        wait_until)
from abd_tb_env import SIDES, TbEnv, soak, watchdog
from abd_tb_model import other
from tb_det_load import Load, StreamStep, check_det_stats

LOCK_LIMIT = 20000
OFFSET_LIMIT_NS = 3.0


async def time_under_load(dut, master, seed):
    quiet_none()
    window = 160000 if soak() else 40000
    env = TbEnv(dut, seed=seed, ppm=True, max_latency=60000)
    for side in SIDES:
        env.channel[side].random_skew()
    cocotb.start_soon(watchdog(env, 60000 + LOCK_LIMIT + 2 * window))
    model = DetModel(env, master=master, tolerance=1, lenient=True)
    ports = {side: DetPort(env, side, model, 1_000_000, seed * 10 + i) for i, side in enumerate(SIDES)}
    load = Load(env, seed)
    watches = {side: LockWatch(env, side) for side in SIDES}
    start_die_clocks(env, {side: [ModelStep(model.commit[side]), StreamStep(load.streams[side]), ports[side],
                                  watches[side]] for side in SIDES})
    await env.start()
    await set_time_master(env, master)
    await env.wait_link_up(poll=16)
    link_up = env.cycles["a"] - 16

    # Load and errors from link up, so the servo locks under them
    before = {side: await read_stats(env, side) for side in SIDES}
    load.start()
    for side in SIDES:
        env.channel[side].error_rate = 1 / 1000
    await wait_until(env, lambda: all(w.lock_edge is not None for w in watches.values()), 2 * LOCK_LIMIT,
                     "tp_locked on both dies", poll=4)
    for watch in watches.values():
        watch.recording = True
    lock = max(w.lock_edge for w in watches.values())
    env.log.info("link up about cycle %d, locked a %d b %d, lock %d cycles after link up", link_up,
                 watches["a"].lock_edge, watches["b"].lock_edge, lock - link_up)

    # Deterministic messages at the full rate once time is locked
    await RisingEdge(env.clock[master])
    model.time.take_anchor()
    for port in ports.values():
        port.sending = True
    start = env.cycles["a"]

    # A mapped lane from a fails halfway through
    await env.wait_cycles(window // 2)
    rx_map = await env.read_reg("b", R_RX_MAP)
    lane = [lane for lane in range(18) if rx_map >> lane & 1][5]
    env.log.info("lane %d from a fails at cycle %d with %d messages pending", lane, env.cycles["a"],
                 model.outstanding())
    env.channel["a"].fail_lane(lane, "stuck0")
    await env.wait_cycles(max(1, start + window - env.cycles["a"]))

    for watch in watches.values():
        watch.recording = False
    for side in SIDES:
        env.channel[side].error_rate = 0
    for port in ports.values():
        port.count = port.sent
    await wait_until(env, lambda: not model.outstanding(), 4000, "all deterministic messages released")
    await env.wait_cycles(400)
    after = {side: await read_stats(env, side) for side in SIDES}
    await load.stop()
    env.log.info(env.summary())
    env.log.info("model: %s", model.summary())

    problems = []
    if lock - link_up > LOCK_LIMIT:
        problems.append(f"lock {lock - link_up} cycles after link up, limit {LOCK_LIMIT}")
    measured = offsets(watches["a"].samples, watches["b"].samples)
    worst = max(measured, key=abs)
    env.log.info("offset a minus b over %d samples from lock: mean %.3f ns, min %.3f, max %.3f", len(measured),
                 sum(measured) / len(measured), min(measured), max(measured))
    if abs(worst) > OFFSET_LIMIT_NS:
        problems.append(f"offset reached {worst:.3f} ns")
    if len(measured) < window:
        problems.append(f"only {len(measured)} offset samples")
    delta = {side: stat_delta(before[side], after[side]) for side in SIDES}
    for side in SIDES:
        env.log.info("%s statistics over the run: %s", side, delta[side])
        if watches[side].unlocked:
            problems.append(f"{side}: tp_locked low for {watches[side].unlocked} cycles after lock")
        offset = signed(await env.read_reg(side, R_TIME_OFFSET), 32)
        env.log.info("%s: TIME_OFFSET %d ns", side, offset)
        if abs(offset) > OFFSET_LIMIT_NS:
            problems.append(f"{side}: TIME_OFFSET reads {offset} ns")
        if delta[side]["retrain"] != 1:
            problems.append(f"{side} STAT_RETRAIN rose by {delta[side]['retrain']} for one repair")
        if delta[side]["crc_err"] < 10:
            problems.append(f"{side} counts only {delta[side]['crc_err']} CRC errors")
        if model.released[side] < window // 10:
            problems.append(f"{side} released only {model.released[side]} deterministic messages")
    if delta["b"]["repair"] != 1 or delta["a"]["repair"]:
        problems.append(f"STAT_REPAIR rose by {delta['a']['repair']} on a and {delta['b']['repair']} on b "
                        f"for a lane lost from a to b")
    problems += check_det_stats(env, model, delta, {side: after[side]["det_slack"] for side in SIDES})
    cover(env, "time_hold_full_load_repair")
    log_cover(env)
    if problems:
        env._fail("; ".join(problems))


@cocotb.test()
async def time_load(dut):
    await time_under_load(dut, "a", 451)


@cocotb.test()
async def time_load_master_slow(dut):
    """Die b, whose clock is the slow one, is the time master."""
    await time_under_load(dut, "b", 452)
