"""The far die's registers through the APB remote window, as software uses them."""
import cocotb

from abd_tb_det import (CTRL_RETRAIN, R_CTRL, R_REMOTE_ADDR, R_REMOTE_CTRL, R_REMOTE_RDATA,
                        R_REMOTE_WDATA, R_SCRATCH, R_STAT_CLEAR, REMOTE_BUSY, REMOTE_DONE, REMOTE_ERR,
                        REMOTE_GO, REMOTE_WRITE, STATS, cover, log_cover, quiet_none, write_reg)
from abd_tb_env import ID_VALUE, SIDES, RandomTraffic, TbEnv, backpressure, watchdog
from abd_tb_model import other

R_STAT_FLITS = STATS["flits"]
R_STAT_SB_ERR = STATS["sb_err"]
FRAME_CYCLES = 74 * 4
# Five sends of a request 256 bit times apart, with its frame, at the default bit time
GIVE_UP_CYCLES = 5 * (256 + 74) * 4


async def remote(env, side, address, value=None, limit=12000):
    """One access through the window of ``side``: returns (done, err, data, cycles)."""
    start = env.cycles[side]
    await write_reg(env, side, R_REMOTE_ADDR, address)
    if value is not None:
        await write_reg(env, side, R_REMOTE_WDATA, value)
    await write_reg(env, side, R_REMOTE_CTRL, REMOTE_GO | (REMOTE_WRITE if value is not None else 0))
    while True:
        ctrl = await env.read_reg(side, R_REMOTE_CTRL)
        if not ctrl & REMOTE_BUSY:
            break
        if env.cycles[side] - start > limit:
            env._fail(f"{side}: remote access to {address:#x} still busy after {limit} cycles")
        await env.wait_cycles(16, side)
    data = await env.read_reg(side, R_REMOTE_RDATA)
    return bool(ctrl & REMOTE_DONE), bool(ctrl & REMOTE_ERR), data, env.cycles[side] - start


async def expect_ok(env, side, address, value=None, expected=None):
    done, err, data, cycles = await remote(env, side, address, value)
    what = f"{side}: remote {'write' if value is not None else 'read'} of {address:#x}"
    if not done or err:
        env._fail(f"{what} ends with done {done} err {err}")
    if value is None and expected is not None and data != expected:
        env._fail(f"{what} returns {data:#x}, expected {expected:#x}")
    return data, cycles


class CounterWatch:
    """Polls a counter of one die and counts the times it falls, which only a clear does."""

    def __init__(self, env, side, address, extra=None):
        self.env = env
        self.side = side
        self.address = address
        self.extra = extra
        self.extra_values = []
        self.falls = []
        self.running = True

    async def run(self):
        last = await self.env.read_reg(self.side, self.address)
        while self.running:
            await self.env.wait_cycles(24, self.side)
            value = await self.env.read_reg(self.side, self.address)
            if value < last:
                self.falls.append((self.env.cycles[self.side], last, value))
            last = value
            if self.extra is not None and not self.falls:
                self.extra_values.append(await self.env.read_reg(self.side, self.extra))


async def cut(env, line, start, length):
    await env.wait_cycles(start)
    line.value = 1
    await env.wait_cycles(length)
    line.value = 0


async def clear_once(env, side, cut_line, cut_start, cut_length, what, damaged_at=None):
    """A remote STAT_CLEAR with one sideband frame cut: the far die must clear exactly once.

    With ``damaged_at`` the cut frame reaches that die damaged, and its STAT_SB_ERR
    must count it before the resend clears the counters.
    """
    far = other(side)
    # The far die's counters are read by one coroutine only, because the APB master is shared
    watch = CounterWatch(env, far, R_STAT_FLITS, extra=R_STAT_SB_ERR if damaged_at == far else None)
    task = cocotb.start_soon(watch.run())
    await env.wait_cycles(100)
    cutter = cocotb.start_soon(cut(env, cut_line, cut_start, cut_length))
    _, cycles = await expect_ok(env, side, R_STAT_CLEAR, 0)
    await cutter
    await env.wait_cycles(FRAME_CYCLES * 6)
    watch.running = False
    await task
    env.log.info("remote STAT_CLEAR from %s, %s: %d cycles, far counter fell %s", side, what, cycles, watch.falls)
    if len(watch.falls) != 1:
        env._fail(f"remote STAT_CLEAR from {side} with {what}: the far counter fell {len(watch.falls)} times")
    if watch.extra is not None:
        counted = max(watch.extra_values) - watch.extra_values[0]
        env.log.info("%s counts %d damaged sideband frames before the clear", far, counted)
        if counted != 1:
            env._fail(f"{far}: STAT_SB_ERR rose by {counted} for one damaged request")
    return cycles


@cocotb.test()
async def remote_registers(dut):
    quiet_none()
    env = TbEnv(dut, seed=501, max_latency=60000)
    for side in SIDES:
        env.channel[side].random_skew()
    cocotb.start_soon(watchdog(env, 90000))
    await env.start()
    await env.wait_link_up()
    backpressure(env)
    generators = [RandomTraffic(env, side, 1_000_000, 5010 + i, ids=range(8)) for i, side in enumerate(SIDES)]
    tasks = [cocotb.start_soon(g.run(limit=48)) for g in generators]

    # Reads and writes both ways while traffic runs, each checked on the far die's own APB
    times = []
    for round_ in range(3):
        for side in SIDES:
            value = env.rng.getrandbits(32)
            _, cycles = await expect_ok(env, side, R_SCRATCH, value)
            times.append(cycles)
            direct = await env.read_reg(other(side), R_SCRATCH)
            if direct != value:
                env._fail(f"{other(side)}: SCRATCH reads {direct:#x} after a remote write of {value:#x}")
            _, cycles = await expect_ok(env, side, R_SCRATCH, expected=value)
            times.append(cycles)
            await expect_ok(env, side, 0x000, expected=ID_VALUE)
    cover(env, "remote_access_under_traffic")
    env.log.info("remote accesses under traffic took %d to %d cycles", min(times), max(times))

    # The far die's own window is refused to it
    done, err, _, _ = await remote(env, "a", R_REMOTE_ADDR)
    if not done or not err:
        env._fail(f"a: remote read of the far REMOTE_ADDR ends with done {done} err {err}, expected err")
    cover(env, "remote_window_refused")

    # During a retrain started by the far die
    ctrl = await env.read_reg("b", R_CTRL)
    await write_reg(env, "b", R_CTRL, (ctrl & ~CTRL_RETRAIN) | CTRL_RETRAIN)
    value = env.rng.getrandbits(32)
    _, cycles = await expect_ok(env, "a", R_SCRATCH, value)
    await expect_ok(env, "a", R_SCRATCH, expected=value)
    env.log.info("remote write during a retrain took %d cycles", cycles)
    cover(env, "remote_access_during_retrain")
    await env.wait_cycles(3000)

    # A lost reply and a corrupted request: the resend must not clear twice
    await clear_once(env, "a", dut.sb_cut_ba, FRAME_CYCLES - 40, FRAME_CYCLES + 120, "its reply lost")
    cover(env, "remote_reply_lost_runs_once")
    await clear_once(env, "b", dut.sb_cut_ba, 12 * 4, 24 * 4, "its request corrupted", damaged_at="a")
    cover(env, "remote_request_corrupted")

    for generator in generators:
        generator.count = generator.queued
    for task in tasks:
        await task
    await env.drain(60000)

    # Refused while the far die is held in reset: every send goes unanswered
    env.reset_n["b"].value = 0
    env.in_reset["b"] = True
    before = await env.read_reg("a", R_REMOTE_RDATA)
    done, err, data, cycles = await remote(env, "a", R_SCRATCH, limit=GIVE_UP_CYCLES + 4000)
    env.log.info("remote read with b in reset: done %s err %s after %d cycles", done, err, cycles)
    if not done or not err or data != before:
        env._fail(f"a: remote read with b in reset ends done {done} err {err}, REMOTE_RDATA {data:#x} "
                  f"(was {before:#x})")
    cover(env, "remote_refused_far_reset")
    env.reset_n["b"].value = 1
    env.in_reset["b"] = False
    await env.wait_link_up()
    await expect_ok(env, "a", 0x000, expected=ID_VALUE)
    log_cover(env)
