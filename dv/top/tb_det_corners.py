"""Corner cases of the requirements with deterministic messages pending and AXI load."""
from collections import Counter

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from abd_tb_det import (CTRL_RETRAIN, R_CTRL, R_STATUS, DetModel, DetPort, ErrorMonitor,
                        check_error_stats, cover, log_cover, quiet_none, read_stats, stat_delta,
                        wait_until, write_reg)
from abd_tb_env import SIDES, RandomTraffic, TbEnv, backpressure, watchdog
from abd_tb_flit import FRAME_WORDS_MAX, KIND_SEQ, LANE_BITS, LANE_MASK, looks_like_marker
from abd_tb_model import other
from tb_det_load import bring_up, check_det_stats

LS_ACTIVE = 5


class Corner:
    """Shared set-up: both dies, lenient deterministic model, AXI load and a monitor each way."""

    def __init__(self, dut, seed, watchdog_cycles):
        quiet_none()
        self.env = env = TbEnv(dut, seed=seed, max_latency=60000)
        for side in SIDES:
            env.channel[side].random_skew()
        cocotb.start_soon(watchdog(env, watchdog_cycles))
        self.model = DetModel(env, master="a", lenient=True)
        self.ports = {side: DetPort(env, side, self.model, 1_000_000, seed * 10 + i)
                      for i, side in enumerate(SIDES)}
        self.monitors = {side: WatchedMonitor(env, side) for side in SIDES}
        for side in SIDES:
            env.channel[side].monitor = self.monitors[side]
        self.generators = []
        self.tasks = []
        self.seed = seed

    async def start(self, outstanding=32):
        env = self.env
        await bring_up(env, self.model, self.ports)
        await env.wait_cycles(300)
        self.before = {side: await read_stats(env, side) for side in SIDES}
        backpressure(env)
        self.generators = [RandomTraffic(env, side, 1_000_000, self.seed * 10 + 5 + i, ids=range(8))
                           for i, side in enumerate(SIDES)]
        self.tasks = [cocotb.start_soon(g.run(limit=outstanding)) for g in self.generators]
        for port in self.ports.values():
            port.sending = True
        await env.wait_cycles(1000)

    async def finish(self):
        env = self.env
        for port in self.ports.values():
            port.count = port.sent
        await wait_until(env, lambda: not self.model.outstanding(), 4000, "all deterministic messages released")
        for generator in self.generators:
            generator.count = generator.queued
        for task in self.tasks:
            await task
        await env.drain(60000)
        await env.wait_cycles(200)
        self.after = {side: await read_stats(env, side) for side in SIDES}
        self.delta = {side: stat_delta(self.before[side], self.after[side]) for side in SIDES}
        for side in SIDES:
            env.log.info("%s statistics over the run: %s", side, self.delta[side])
            env.log.info(self.monitors[side].summary())
        env.log.info("model: %s", self.model.summary())
        slack = {side: self.after[side]["det_slack"] for side in SIDES}
        problems = check_det_stats(env, self.model, self.delta, slack)
        if sum(self.model.released.values()) < 200:
            problems.append(f"only {dict(self.model.released)} deterministic messages released")
        return problems

    def done(self, problems):
        log_cover(self.env)
        self.env.log.info(self.env.summary())
        if problems:
            self.env._fail("; ".join(problems))


class WatchedMonitor(ErrorMonitor):
    """Error monitor with the sending die's cycle on every flit and a hook for new naks."""

    def __init__(self, env, side):
        super().__init__(env.channel[side].name)
        self.env = env
        self.side = side
        self.on_nak = None

    def _record(self, fields, second_ok):
        naks = len(self.nak_ids)
        super()._record(fields, second_ok)
        fields["now"] = self.env.cycles[self.side]
        if len(self.nak_ids) != naks and self.on_nak is not None:
            self.on_nak(fields)


class DamageSeq:
    """Damages chosen copies of sequenced flits by number: ``plan`` lists sequence numbers in order."""

    def __init__(self, plan):
        self.plan = list(plan)
        self.armed = False
        self.hits = []

    def __call__(self, fields, monitor):
        if not self.armed or not self.plan or fields["kind"] != KIND_SEQ:
            return False
        if fields["seq"] == self.plan[0]:
            self.plan.pop(0)
            self.hits.append((fields["seq"], monitor.cycle))
            return True
        return False


async def wait_active(env, limit=8000):
    start = env.cycles["a"]
    while True:
        states = [await env.read_reg(side, R_STATUS) & 0xF for side in SIDES]
        if all(state == LS_ACTIVE for state in states):
            return env.cycles["a"] - start
        if env.cycles["a"] - start > limit:
            env._fail(f"link not ACTIVE within {limit} cycles, states {states}")
        await env.wait_cycles(16)


@cocotb.test()
async def seq_wrap_replay(dut):
    """Flit 255 from a damaged, then its replay damaged again, so both replays run across the wrap."""
    corner = Corner(dut, 461, 60000)
    env = corner.env
    damage = DamageSeq([255, 255, 255, 255])
    corner.monitors["a"].damage = damage
    await corner.start()
    damage.armed = True
    await wait_until(env, lambda: len(damage.plan) <= 2, 20000, "flit 255 damaged twice", poll=16)
    damage.plan.clear()
    await env.wait_cycles(1000)
    problems = await corner.finish()
    cover(env, "seq_wrap_during_replay")
    problems += check_error_stats(env, "b", corner.delta, corner.monitors)
    if corner.delta["a"]["replay"] != 2:
        problems.append(f"a STAT_REPLAY rose by {corner.delta['a']['replay']} for flit 255 lost twice")
    env.log.info("damaged %s", damage.hits)
    corner.done(problems)


@cocotb.test()
async def nak_during_retrain(dut):
    """A nak from b on its way to a while a starts a retrain, at several delays."""
    corner = Corner(dut, 471, 80000)
    env = corner.env
    damage = DamageSeq([])
    corner.monitors["a"].damage = damage
    seen = []
    corner.monitors["b"].on_nak = lambda fields: seen.append(env.cycles["a"])
    await corner.start()
    rounds = []
    damage.armed = True
    for delay in range(0, 12, 2):
        replays = await env.read_reg("a", 0x208)
        retrains = await env.read_reg("a", 0x210)
        seen.clear()
        target = None
        # Damage the next sequenced flit from a, whatever its number
        await RisingEdge(env.clock["a"])
        damage.plan = [corner.monitors["a"].last_seq + 3 & 0xFF]
        await wait_until(env, lambda: seen, 2000, "nak from b on the wire", poll=1)
        for _ in range(delay):
            await RisingEdge(env.clock["a"])
        ctrl = await env.read_reg("a", R_CTRL)
        await write_reg(env, "a", R_CTRL, (ctrl & ~CTRL_RETRAIN) | CTRL_RETRAIN)
        target = env.cycles["a"]
        await env.wait_cycles(40)
        await wait_active(env)
        await env.wait_cycles(600)
        replays = await env.read_reg("a", 0x208) - replays
        retrains = await env.read_reg("a", 0x210) - retrains
        rounds.append((delay, replays, retrains))
        env.log.info("nak seen on b's lanes, retrain of a %d cycles later at %d: %d replays, %d retrains",
                     delay, target, replays, retrains)
        if replays == 1:
            cover(env, "nak_during_retrain")
        await env.wait_cycles(1500)
    problems = await corner.finish()
    for delay, replays, retrains in rounds:
        if retrains != 1 or not 1 <= replays <= 2:
            problems.append(f"retrain {delay} cycles after the nak: {replays} replays, {retrains} retrains")
    for side in SIDES:
        if corner.delta[side]["retrain"] != len(rounds):
            problems.append(f"{side} STAT_RETRAIN rose by {corner.delta[side]['retrain']} for {len(rounds)}")
    if corner.delta["b"]["nak_sent"] < len(rounds):
        problems.append(f"b started {corner.delta['b']['nak_sent']} naks for {len(rounds)} damaged flits")
    corner.done(problems)


@cocotb.test()
async def lane_fail_det_pending(dut):
    """A mapped lane from a fails while messages are pending both ways: repaired, none lost or early."""
    corner = Corner(dut, 481, 60000)
    env = corner.env
    await corner.start()
    env.log.info("lane 5 from a fails at cycle %d with %d messages pending", env.cycles["a"],
                 corner.model.outstanding())
    if corner.model.outstanding():
        cover(env, "lane_fail_det_pending")
    env.channel["a"].fail_lane(5, "stuck0")
    await env.wait_cycles(3000)
    await wait_active(env)
    await env.wait_cycles(2000)
    problems = await corner.finish()
    late = sum(corner.model.late.values())
    env.log.info("%d messages released late and flagged", late)
    cover(env, "det_late_after_repair", late)
    for side in SIDES:
        if corner.delta[side]["retrain"] != 1:
            problems.append(f"{side} STAT_RETRAIN rose by {corner.delta[side]['retrain']} for one repair")
    # Each sender replays once per nak it saw, once per timeout and at most once after the retrain
    for side in SIDES:
        far = corner.monitors[other(side)]
        naks = far.new_naks
        extra = corner.delta[side]["replay"] - naks - corner.delta[side]["timeout"]
        if corner.delta[other(side)]["nak_sent"] != far.id_toggles or extra not in (0, 1):
            problems.append(f"{side}: {corner.delta[side]['replay']} replays and {corner.delta[side]['timeout']} "
                            f"timeouts for {naks} naks on the far lanes, which counted "
                            f"{corner.delta[other(side)]['nak_sent']}")
    if corner.delta["b"]["repair"] != 1 or corner.delta["a"]["repair"]:
        problems.append(f"STAT_REPAIR rose by {corner.delta['a']['repair']} on a and "
                        f"{corner.delta['b']['repair']} on b for a lane lost from a to b")
    corner.done(problems)


@cocotb.test()
async def lost_ack_timeout(dut):
    """Every word from b to a damaged for 300 words: a loses its acks and must time out and replay."""
    corner = Corner(dut, 491, 60000)
    env = corner.env
    await corner.start()
    env.channel["b"].burst_at(300)
    await env.wait_cycles(3000)
    problems = await corner.finish()
    cover(env, "lost_ack_replay_timeout")
    timeouts = corner.delta["a"]["timeout"]
    if timeouts < 1:
        problems.append("a counts no replay timeout with its acks lost for 300 words")
    for side in SIDES:
        problems += check_error_stats(env, side, corner.delta, corner.monitors, allow_timeouts=8)
    if corner.delta["a"]["crc_err"] < 100:
        problems.append(f"a counts {corner.delta['a']['crc_err']} CRC errors for 300 damaged words")
    corner.done(problems)


class WindowDamage:
    """Damages chosen copies of sequenced flits and, when asked, the first flit that carries a new nak.

    ``plan`` lists (sequence number, copy) in order, copy 0 being the first send after ``arm``.
    """

    def __init__(self):
        self.plan = []
        self.copies = Counter()
        self.nak = False
        self.hits = []

    def arm(self, plan):
        self.plan = list(plan)
        self.copies.clear()

    def pending(self):
        return bool(self.plan) or self.nak

    def __call__(self, fields, monitor):
        if self.nak and fields["nak"] and fields["nak_id"] != monitor.last_nak_id:
            self.nak = False
            self.hits.append(("nak", fields["kind"], fields["seq"], get_sim_time("fs")))
            return True
        if not self.plan or fields["kind"] != KIND_SEQ:
            return False
        seq = fields["seq"]
        copy = self.copies[seq]
        self.copies[seq] += 1
        if (seq, copy) != self.plan[0]:
            return False
        self.plan.pop(0)
        self.hits.append(("seq", copy, seq, get_sim_time("fs")))
        return True


class WindowMonitor(WatchedMonitor):
    """Also stamps every sequenced flit as new (never sent before) or sent again."""

    def __init__(self, env, side):
        super().__init__(env, side)
        self.newest = None
        self.new_flits = []
        self.resent = []

    def _record(self, fields, second_ok):
        super()._record(fields, second_ok)
        if fields["kind"] != KIND_SEQ:
            return
        seq = fields["seq"]
        if self.newest is None or seq == (self.newest + 1) & 0xFF:
            self.newest = seq
            self.new_flits.append(get_sim_time("fs"))
        else:
            self.resent.append(get_sim_time("fs"))


WINDOW_PATTERNS = {
    # Both copies of one flit lost, so the receiver naks the same number twice
    "replay_lost": lambda target: [(target, 0), (target, 1)],
    # The replay gets the first flit through and loses a later one of the same replay
    "later_replay_lost": lambda target: [(target, 0), ((target + 2) & 0xFF, 1)],
    # The flit lost and then the first flit that carries the nak for it the other way
    "nak_lost": lambda target: [(target, 0)],
}


def window_round(model, sender, start, end, recovered):
    """Late messages of one round and the messages from ``sender`` due on time after the recovery.

    A message accepted up to L cycles before the round can still be in flight when the first flit is
    damaged, so the round takes messages from 200 cycles before its start.
    """
    start -= 200 * model.env.period[sender]
    records = [r for r in model.records[other(sender)] if start <= r[0] < end]
    late = [r for r in records if r[3] or r[2] > 0]
    after = [r for r in records if r[0] >= recovered]
    wrong = [r for r in after if r[3] or r[2] != 0]
    return records, late, after, wrong


@cocotb.test()
async def double_error_window(dut):
    """Two errors inside one replay window, each way: late only with the flag, on time again after the replays."""
    corner = Corner(dut, 501, 90000)
    env = corner.env
    damage = {side: WindowDamage() for side in SIDES}
    for side in SIDES:
        corner.monitors[side] = WindowMonitor(env, side)
        corner.monitors[side].damage = damage[side]
        env.channel[side].monitor = corner.monitors[side]
    await corner.start()

    rounds = []
    for sender in SIDES:
        receiver = other(sender)
        monitor = corner.monitors[sender]
        for pattern, make_plan in WINDOW_PATTERNS.items():
            counts = {side: await read_stats(env, side) for side in SIDES}
            hits = {side: len(damage[side].hits) for side in SIDES}
            start = get_sim_time("fs")
            await RisingEdge(env.clock[sender])
            damage[sender].arm(make_plan((monitor.last_seq + 3) & 0xFF))
            damage[receiver].nak = pattern == "nak_lost"
            await wait_until(env, lambda: not damage[sender].pending() and not damage[receiver].pending(),
                             4000, f"{pattern} from {sender} placed", poll=4)
            first = min(hit[3] for hit in damage[sender].hits[hits[sender]:])
            await env.wait_cycles(1500)
            end = get_sim_time("fs")
            last_resent = max([t for t in monitor.resent if t >= first], default=first)
            recovered = min(t for t in monitor.new_flits if t > last_resent)
            after = {side: await read_stats(env, side) for side in SIDES}
            delta = {side: stat_delta(counts[side], after[side]) for side in SIDES}
            rounds.append((sender, pattern, start, end, first, recovered, delta))
            env.log.info("%s from %s: damaged %s, back to new flits %.0f cycles after the first loss, "
                         "replays %d, timeouts %d, naks from %s %d", pattern, sender,
                         damage[sender].hits[hits[sender]:] + damage[receiver].hits[hits[receiver]:],
                         (recovered - first) / env.period[sender], delta[sender]["replay"],
                         delta[sender]["timeout"], receiver, delta[receiver]["nak_sent"])
            await env.wait_cycles(500)

    problems = await corner.finish()
    for side in SIDES:
        problems += check_error_stats(env, side, corner.delta, corner.monitors, allow_timeouts=len(WINDOW_PATTERNS))
    placed = 0
    for sender, pattern, start, end, first, recovered, delta in rounds:
        records, late, after, wrong = window_round(corner.model, sender, start, end, recovered)
        placed += len(late)
        worst = max((r[2] for r in late), default=0)
        env.log.info("%s from %s: %d messages, %d late by up to %d cycles, %d accepted after the recovery, "
                     "%d of them off their cycle", pattern, sender, len(records), len(late), worst,
                     len(after), len(wrong))
        cover(env, "det_late_two_errors_one_window", len(late))
        if pattern != "nak_lost" and delta[sender]["replay"] != 2:
            problems.append(f"{pattern} from {sender}: {delta[sender]['replay']} replays for two losses")
        if len(after) < 20:
            problems.append(f"{pattern} from {sender}: only {len(after)} messages after the recovery")
        if wrong:
            problems.append(f"{pattern} from {sender}: {len(wrong)} messages accepted after the replays "
                            f"ended are off their cycle, the first {(wrong[0][0] - recovered) / env.period[sender]:.0f} "
                            f"cycles after")
    if placed != sum(corner.model.late.values()):
        problems.append(f"{sum(corner.model.late.values())} late messages, {placed} of them in a round")
    corner.done(problems)


class FillerMonitor(WatchedMonitor):
    """Flips one bit of the first filler slot on the mapped lanes once armed."""

    def __init__(self, env, side):
        super().__init__(env, side)
        self.filler_armed = False
        self.filler_hits = []

    def observe(self, word, cycle):
        position = self.position
        if (self.filler_armed and self.order is not None and position is not None
                and 0 <= position < FRAME_WORDS_MAX and position % 2 == 0
                and not looks_like_marker(word & LANE_MASK)
                and not self._logical(word ^ self.keys[position], self.order)):
            self.filler_armed = False
            word ^= 1 << (LANE_BITS * self.order[0] + 9)
            self.filler_hits.append((position, get_sim_time("fs")))
        return super().observe(word, cycle)


@cocotb.test()
async def filler_bit_error(dut):
    """One bit error in a filler slot that a replay leaves: recovered by replay, none early or lost."""
    corner = Corner(dut, 511, 60000)
    env = corner.env
    monitor = FillerMonitor(env, "a")
    corner.monitors["a"] = monitor
    env.channel["a"].monitor = monitor
    damage = DamageSeq([])
    monitor.damage = damage
    await corner.start()
    for _ in range(3):
        monitor.filler_armed = True
        damage.plan = [(monitor.last_seq + 3) & 0xFF]
        damage.armed = True
        await wait_until(env, lambda: not monitor.filler_armed, 4000, "a filler slot from a damaged", poll=4)
        env.log.info("filler word %d of its frame damaged", monitor.filler_hits[-1][0])
        await env.wait_cycles(1500)
    problems = await corner.finish()
    cover(env, "filler_bit_error", len(monitor.filler_hits))

    # The lanes page lets a damaged filler beat upset the rest of its frame, so the CRC count is open
    naks = corner.monitors["b"].new_naks
    replays = corner.delta["a"]["replay"]
    env.log.info("b counts %d CRC errors for 3 damaged flits and 3 damaged filler slots, a replays %d times "
                 "for %d naks and %d timeouts", corner.delta["b"]["crc_err"], replays, naks,
                 corner.delta["a"]["timeout"])
    if replays != naks + corner.delta["a"]["timeout"]:
        problems.append(f"a STAT_REPLAY rose by {replays} for {naks} naks on b's lanes")
    if corner.delta["b"]["crc_err"] < 3:
        problems.append(f"b counts {corner.delta['b']['crc_err']} CRC errors for three damaged flits")
    corner.done(problems)
