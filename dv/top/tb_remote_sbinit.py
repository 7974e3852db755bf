"""A remote STAT_CLEAR whose replies are lost, resent while the far die falls back to SBINIT."""
import cocotb

from abd_tb_det import (R_REMOTE_ADDR, R_REMOTE_CTRL, R_REMOTE_RDATA, R_STAT_CLEAR, REMOTE_BUSY,
                        REMOTE_DONE, REMOTE_ERR, REMOTE_GO, REMOTE_WRITE, STATS, quiet_none, write_reg)
from abd_tb_env import SIDES, RandomTraffic, TbEnv, backpressure, watchdog
from tb_lanes_common import SidebandFault, SidebandLog
from tb_remote_regs import expect_ok

R_IRQ_STATUS = 0x040
IRQ_REMOTE_DONE = 1 << 7
LS_RESET = 0
LS_SBINIT = 1
LS_FAILED = 7
FRAME_CYCLES = 74 * 4
WATCHED = ("flits", "marker_err", "retrain", "train_fail", "sb_err")
START_AFTER_FAILED = 40

# Eleven dead lanes leave b seven, so its retrain fails training at once
DEAD_LANES = range(11)


class FarWatch:
    """The only reader of b's registers while the access runs: its state and the counters a clear resets."""

    def __init__(self, env):
        self.env = env
        self.state = None
        self.state_log = []
        self.values = None
        self.falls = []
        self.running = True

    async def run(self):
        env = self.env
        while self.running:
            state = await env.link_state("b")
            if state != self.state:
                self.state_log.append((env.cycles["b"], state))
                self.state = state
            values = {name: await env.read_reg("b", STATS[name]) for name in WATCHED}
            if self.values is not None:
                fallen = [name for name in WATCHED if values[name] < self.values[name]]
                if fallen:
                    self.falls.append((env.cycles["b"], fallen, dict(self.values), values))
            self.values = values
            await env.wait_cycles(8, "b")

    async def wait_state(self, states, limit, what):
        start = self.env.cycles["b"]
        while self.state not in states:
            if self.env.cycles["b"] - start > limit:
                self.env._fail(f"b: {what} not reached within {limit} cycles, states {self.state_log}")
            await self.env.wait_cycles(4, "b")
        return self.env.cycles["b"]


async def start_access(env):
    await write_reg(env, "a", R_REMOTE_ADDR, R_STAT_CLEAR)
    await write_reg(env, "a", R_REMOTE_CTRL, REMOTE_GO | REMOTE_WRITE)
    return env.cycles["a"]


async def wait_access(env, limit):
    start = env.cycles["a"]
    while True:
        ctrl = await env.read_reg("a", R_REMOTE_CTRL)
        if not ctrl & REMOTE_BUSY:
            return ctrl, env.cycles["a"]
        if env.cycles["a"] - start > limit:
            env._fail(f"a: remote STAT_CLEAR still busy after {limit} cycles")
        await env.wait_cycles(8)


def frames_of(log, kind):
    return [(start, message) for start, name, _, message in log.frames if name == kind]


@cocotb.test()
async def remote_clear_across_sbinit(dut):
    quiet_none()
    env = TbEnv(dut, seed=541, max_latency=60000)
    cocotb.start_soon(watchdog(env, 150000))
    await env.start()
    await env.wait_link_up()
    sideband = {side: SidebandLog(env, side) for side in SIDES}

    # Some traffic first, so b's counters hold something a clear would reset
    backpressure(env)
    generators = [RandomTraffic(env, side, 60, 5410 + i, ids=range(4)) for i, side in enumerate(SIDES)]
    tasks = [cocotb.start_soon(g.run()) for g in generators]
    for task in tasks:
        await task
    await env.drain(40000)
    await write_reg(env, "a", R_IRQ_STATUS, 0xFFFFFFFF)
    rdata = await env.read_reg("a", R_REMOTE_RDATA)

    watch = FarWatch(env)
    watcher = cocotb.start_soon(watch.run())
    await env.wait_cycles(100)

    # Nothing from b reaches a, and the lanes to b die, so b fails training
    dut.sb_cut_ba.value = 1
    for lane in DEAD_LANES:
        env.channel["a"].fail_lane(lane, "stuck0")
    failed = await watch.wait_state((LS_FAILED,), 6000, "FAILED")

    # b still serves the window in FAILED. Starting the access here puts its fourth send about
    # 100 cycles before b leaves FAILED for SBINIT, 1,024 bit times after it entered.
    await env.wait_cycles(START_AFTER_FAILED, "b")
    sent = await start_access(env)
    env.log.info("a: lanes %s stuck, b FAILED at cycle %d, remote STAT_CLEAR started at cycle %d",
                 list(DEAD_LANES), failed, sent)

    # One damaged frame to b after the clear, which b counts in STAT_SB_ERR
    fault = SidebandFault(env, "a")
    cocotb.start_soon(fault.run(1, "corrupt"))
    sbinit = await watch.wait_state((LS_RESET, LS_SBINIT), 8000, "SBINIT after the back-off")

    # Let b's SBINIT request through, and give the link back its lanes for the new training
    env.channel["a"].heal_lanes()
    dut.sb_cut_ba.value = 0
    ctrl, ended = await wait_access(env, 12000)
    env.log.info("a: access ended at cycle %d with REMOTE_CTRL %#x, b entered SBINIT at cycle %d",
                 ended, ctrl, sbinit)
    await env.wait_link_up(limit=80000)
    await env.wait_cycles(2000)
    watch.running = False
    await watcher
    quiet_until = env.cycles["b"]
    env.log.info("b states: %s", watch.state_log)
    env.log.info("b counter falls: %s", watch.falls)

    problems = []
    if ended < sbinit:
        problems.append(f"a: access ended at cycle {ended}, before b entered SBINIT at cycle {sbinit}")
    if ctrl & (REMOTE_DONE | REMOTE_ERR) != REMOTE_DONE | REMOTE_ERR:
        problems.append(f"a: REMOTE_CTRL {ctrl:#x} after the access, expected done and err")
    if await env.read_reg("a", R_REMOTE_RDATA) != rdata:
        problems.append("a: REMOTE_RDATA changed by a write that ended in error")
    if not await env.read_reg("a", R_IRQ_STATUS) & IRQ_REMOTE_DONE:
        problems.append("a: IRQ_STATUS remote done not set")

    # Frames on the line: requests from a, replies and SBINIT requests from b
    requests = frames_of(sideband["a"], "reg req")
    replies = frames_of(sideband["b"], "reg rsp")
    sbinits = [start for start, _ in frames_of(sideband["b"], "sbinit req") if start >= sent]
    first_sbinit = min(sbinits) if sbinits else None
    env.log.info("a register requests at %s, b register replies at %s, b SBINIT requests from %s",
                 [start for start, _ in requests], [start for start, _ in replies], first_sbinit)
    if first_sbinit is None:
        problems.append("b sent no SBINIT request")
    else:
        across = [start for start, _ in requests if start < first_sbinit + FRAME_CYCLES
                  and start + FRAME_CYCLES > sbinit]
        env.log.info("a request copies on the line across b's SBINIT: %s", across)
        late = [(start, message) for start, message in replies if sbinit < start < quiet_until
                and not (message >> 49) & 1]
        if late:
            problems.append(f"b answered a register request with a run reply after its SBINIT, at cycles "
                            f"{[start for start, _ in late]}")

    # Exactly one clear on b, and the events after it survive the new training
    if len(watch.falls) != 1:
        problems.append(f"b's counters fell {len(watch.falls)} times, expected one clear: {watch.falls}")
    for name in ("sb_err",):
        value, _ = await expect_ok(env, "a", STATS[name])
        local = await env.read_reg("b", STATS[name])
        env.log.info("b %s: %d remotely, %d locally", name, value, local)
        if not value or value != local:
            problems.append(f"b STAT_{name.upper()} reads {value} remotely and {local} locally after the "
                            f"link is back, expected the count since the clear")
    if problems:
        env._fail("; ".join(problems))
