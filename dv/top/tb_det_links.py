"""Deterministic class at its full rate through a degrade, a retrain and one-die resets, at L = 255 and L = 32."""
import cocotb
from cocotb.triggers import RisingEdge

from abd_tb_axi import Sig
from abd_tb_det import (FRACTION, CTRL_RETRAIN, DET_L_DEFAULT, R_CTRL, R_DET_COMMIT, R_DET_L, R_RX_MAP, R_STATUS,
                        STATUS_RX_WIDTH8, STATUS_TX_WIDTH8, DetModel, DetPort, cover, edge_index, log_cover,
                        quiet_none, read_stats, set_time_master, stat_delta, wait_until, write_reg)
from abd_tb_env import SIDES, TbEnv, watchdog
from abd_tb_model import other
from tb_det_load import Load, bring_up, check_det_stats, full_load

LS_ACTIVE = 5
LS_RETRAIN = 6
# Messages accepted this long after both dies are back in ACTIVE must be on their cycle again
SETTLE = 600


class CollectingModel(DetModel):
    """The deterministic model, with a release that breaks a rule noted and the run carried on."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.violations = []

    def release(self, receiver, data, late, edge, instant):
        try:
            super().release(receiver, data, late, edge, instant)
        except AssertionError as error:
            self.violations.append(str(error))
            if self.env.failures and self.env.failures[-1] == str(error):
                self.env.failures.pop()


class TimeEqual:
    """With a shared clock the two dies' visible times must be equal at every edge once locked."""

    def __init__(self, env):
        self.a = Sig(env.dut.a_tp_time)
        self.b = Sig(env.dut.b_tp_time)
        self.active = False
        self.differ = []

    def step(self, edge, instant):
        if self.active:
            difference = self.a.get() - self.b.get()
            if difference:
                self.differ.append((edge, difference / FRACTION))


class ReadyWatch:
    """s_det_ready of one die must stay low in every cycle in which its tp_locked is low."""

    def __init__(self, env, side):
        self.ready = Sig(getattr(env.dut, f"{side}_s_det_ready"))
        self.locked = Sig(getattr(env.dut, f"{side}_tp_locked"))
        self.edges = 0
        self.unlocked = 0
        self.open_unlocked = []
        self.was_locked = False
        self.falls = []

    def step(self, edge, instant):
        self.edges += 1
        locked = self.locked.get()
        if self.was_locked and not locked:
            self.falls.append(edge)
        self.was_locked = bool(locked)
        if not locked:
            self.unlocked += 1
            if self.ready.get():
                self.open_unlocked.append(edge)


class StatusPoll:
    """STATUS of one die read back to back, with the edges that bound each read."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.reads = []
        self.running = False

    async def run(self):
        self.running = True
        while self.running:
            start = edge_index(self.env, self.side)
            status = await self.env.read_reg(self.side, R_STATUS)
            self.reads.append((start, edge_index(self.env, self.side), status))

    def down_spans(self):
        """Edge spans in which the die was surely out of ACTIVE, from a run of reads that all saw it so.

        A read samples STATUS somewhere between its start and end, so a run is
        surely down from the end of its first read to the start of its last.
        """
        spans = []
        run = []
        for read in self.reads + [(None, None, LS_ACTIVE)]:
            if (read[2] & 0xF) != LS_ACTIVE:
                run.append(read)
                continue
            if len(run) > 1:
                spans.append((run[0][1], run[-1][0]))
            run = []
        return spans

    def first_edge(self, condition, after=0):
        for start, end, status in self.reads:
            if start >= after and condition(status):
                return end
        return None


class Group:
    """Several steppers on one die clock."""

    def __init__(self, *parts):
        self.parts = parts

    def step(self, edge, instant):
        for part in self.parts:
            part.step(edge, instant)


def accepted_while_down(port, poll, margin=2):
    """Acceptances of ``port`` inside a span in which its die was out of ACTIVE."""
    return [edge for edge in port.accept_edges
            if any(first + margin <= edge <= last - margin for first, last in poll.down_spans())]


def gap_problems(side, edges, low, what):
    gaps = [(b - a, a) for a, b in zip(edges, edges[1:])]
    bad = [(gap, edge) for gap, edge in gaps if gap < low]
    if bad:
        return [f"{side}: {len(bad)} acceptances closer than {low} cycles {what}, first {bad[0][0]} cycles "
                f"after edge {bad[0][1]}"]
    return []


def exact_after(model, receiver, from_fs):
    """Messages to ``receiver`` accepted from ``from_fs`` on that missed their cycle or came flagged."""
    return [(accepted, deviation, late) for accepted, _, deviation, late, _ in model.records[receiver]
            if accepted >= from_fs and (deviation != 0 or late)]


async def log_skew(env):
    """Skew of the lanes each receiver uses, smallest first, which sets the arrival stamp of a time flit."""
    used = {}
    for sender in SIDES:
        rx_map = await env.read_reg(other(sender), R_RX_MAP)
        lanes = [lane for lane in range(18) if rx_map >> lane & 1]
        used[sender] = sorted(env.channel[sender].skew[lane] for lane in lanes)
        env.log.info("from %s: lanes %s, skew %s", sender, lanes, [env.channel[sender].skew[lane] for lane in lanes])
    return used


async def start_messages(env, model, ports, level):
    if level != DET_L_DEFAULT:
        for side in SIDES:
            await write_reg(env, side, R_DET_L, level)
            await write_reg(env, side, R_DET_COMMIT, 1)
        await env.wait_cycles(8)
        for side in SIDES:
            shown = (await env.read_reg(side, R_DET_L) >> 8) & 0xFF
            if shown != level:
                env._fail(f"{side}: DET_L[15:8] reads {shown} after a commit of {level}")
    for port in ports.values():
        port.sending = True


async def stop_messages(env, model, ports):
    for port in ports.values():
        port.count = port.sent
    await wait_until(env, lambda: not model.outstanding(), 4000, "all deterministic messages released")


async def link_event(dut, seed, event, level=DET_L_DEFAULT, skew=None):
    """Full load and messages at the full rate both ways, then one link event in mid-traffic.

    ``degrade`` fails a third lane from a after two repairs, so a sends at 8
    lanes from then on. ``retrain`` asks a for a retrain by software. Lane
    skew is random unless ``skew`` gives it for every lane, both ways.
    """
    quiet_none()
    env = TbEnv(dut, seed=seed, max_latency=60000)
    for side in SIDES:
        if skew is None:
            env.channel[side].random_skew()
        else:
            env.channel[side].set_skew(skew[side] if isinstance(skew, dict) else skew)
    cocotb.start_soon(watchdog(env, 60000))
    model = CollectingModel(env, master="a", lenient=True)
    ports = {side: DetPort(env, side, model, 1_000_000, seed * 100 + i) for i, side in enumerate(SIDES)}
    load = Load(env, seed)
    polls = {side: StatusPoll(env, side) for side in SIDES}
    equal = TimeEqual(env)
    ready = {side: ReadyWatch(env, side) for side in SIDES}
    await bring_up(env, model, ports, load, probes={"a": Group(equal, ready["a"]), "b": ready["b"]})
    load.start()
    await env.wait_cycles(400)
    equal.active = True

    # Two lanes from a repaired onto the spares before the messages start
    if event == "degrade":
        for lane in (2, 9):
            env.channel["a"].fail_lane(lane, "stuck0")
            await env.wait_cycles(2500)
        repairs = await env.read_reg("b", 0x214)
        if repairs != 2:
            env._fail(f"b counts {repairs} repairs for two lanes lost from a")

    await start_messages(env, model, ports, level)
    await log_skew(env)
    await env.wait_cycles(2500)
    before = {side: await read_stats(env, side) for side in SIDES}
    tasks = [cocotb.start_soon(poll.run()) for poll in polls.values()]
    await env.wait_cycles(200)
    event_edge = edge_index(env, "a")
    if event == "degrade":
        env.log.info("lane 14 from a fails at edge %d with %d messages outstanding", event_edge,
                     model.outstanding())
        env.channel["a"].fail_lane(14, "stuck0")
    else:
        env.log.info("software retrain of a at edge %d with %d messages outstanding", event_edge,
                     model.outstanding())
        ctrl = await env.read_reg("a", R_CTRL)
        await write_reg(env, "a", R_CTRL, ctrl | CTRL_RETRAIN)

    # Back in ACTIVE on both dies
    def back(side):
        return polls[side].first_edge(lambda status: (status & 0xF) == LS_ACTIVE,
                                      after=min((s for s, _, status in polls[side].reads
                                                 if s > event_edge and (status & 0xF) != LS_ACTIVE),
                                                default=1 << 60))
    await wait_until(env, lambda: all(back(side) is not None for side in SIDES), 6000,
                     "both dies back in ACTIVE after the event", poll=16)
    returned = max(back(side) for side in SIDES)
    env.log.info("both dies back in ACTIVE by edge %d, %d cycles after the event", returned,
                 returned - event_edge)
    await env.wait_cycles(3000)
    skew = await log_skew(env)
    for poll in polls.values():
        poll.running = False
    for task in tasks:
        await task
    await stop_messages(env, model, ports)
    await env.wait_cycles(200)
    after = {side: await read_stats(env, side) for side in SIDES}
    status = {side: await env.read_reg(side, R_STATUS) for side in SIDES}
    await load.stop()
    env.log.info("model: %s", model.summary())

    problems = []
    if model.violations:
        problems.append(f"{len(model.violations)} releases break the rules, first: {model.violations[0]}")
        for violation in model.violations[:10]:
            env.log.info("violation: %s", violation)
    if equal.differ:
        problems.append(f"visible times of a and b differ at {len(equal.differ)} edges with a shared clock, "
                        f"first at edge {equal.differ[0][0]} by {equal.differ[0][1]:.3f} ns, last at edge "
                        f"{equal.differ[-1][0]} by {equal.differ[-1][1]:.3f} ns")
    delta = {side: stat_delta(before[side], after[side]) for side in SIDES}
    for side in SIDES:
        env.log.info("%s statistics over the event: %s", side, delta[side])
        if delta[side]["retrain"] != 1:
            problems.append(f"{side} STAT_RETRAIN rose by {delta[side]['retrain']} for one event")
    want_repair = {"a": 0, "b": 1 if event == "degrade" else 0}
    for side in SIDES:
        if delta[side]["repair"] != want_repair[side]:
            problems.append(f"{side} STAT_REPAIR rose by {delta[side]['repair']}, {want_repair[side]} expected")
    problems += check_det_stats(env, model, delta, {side: after[side]["det_slack"] for side in SIDES}, level)

    # The port stays closed while its die is out of ACTIVE or unlocked, and a retrain keeps the lock
    for side in SIDES:
        if ready[side].falls:
            problems.append(f"{side}: tp_locked fell at edges {ready[side].falls[:4]}")
        if ready[side].open_unlocked:
            problems.append(f"{side}: s_det_ready high with tp_locked low at edges {ready[side].open_unlocked[:4]}")
        spans = polls[side].down_spans()
        early = accepted_while_down(ports[side], polls[side])
        env.log.info("%s out of ACTIVE for %d cycles in %d reads", side,
                     sum(last - first for first, last in spans), len(spans))
        if not spans:
            problems.append(f"{side}: never seen out of ACTIVE")
        if early:
            problems.append(f"{side}: deterministic messages accepted out of ACTIVE at edges {early[:4]}")

    for side in SIDES:
        edges = ports[side].accept_edges
        before_event = sorted({b - a for a, b in zip(edges, edges[1:]) if b < event_edge})
        settled = sorted({b - a for a, b in zip(edges, edges[1:]) if a >= returned + SETTLE})
        env.log.info("%s: acceptance gaps before the event %s, after the return %s", side, before_event[:12],
                     settled[:12])
        # At a constant L and a shared clock the port opens exactly when the rate rule lets it
        if before_event != [8]:
            problems.append(f"{side}: acceptance gaps {before_event[:12]} before the event, 8 expected")
        steady = 16 if event == "degrade" and side == "a" else 8
        if settled != [steady]:
            problems.append(f"{side}: acceptance gaps {settled[:12]} after the return, {steady} expected")

    # Rate rule, 16 cycles apart once a message was accepted at 8 lanes
    wide = polls["a"].first_edge(lambda status: status & STATUS_TX_WIDTH8, after=event_edge)
    if event == "degrade":
        if wide is None or not status["a"] & STATUS_TX_WIDTH8 or not status["b"] & STATUS_RX_WIDTH8:
            problems.append(f"no 8-lane link from a to b after the third lane, STATUS {status}")
        else:
            narrow = [edge for edge in ports["a"].accept_edges if edge >= wide + 4]
            problems += gap_problems("a", narrow, 16, "at 8 lanes")
            problems += gap_problems("a", [e for e in ports["a"].accept_edges if e < event_edge], 8,
                                     "at 16 lanes")
        if status["a"] & STATUS_RX_WIDTH8 or status["b"] & STATUS_TX_WIDTH8:
            problems.append(f"the direction from b left 16 lanes, STATUS {status}")
    else:
        for side in SIDES:
            problems += gap_problems(side, ports[side].accept_edges, 8, "at 16 lanes")
            if status[side] & (STATUS_TX_WIDTH8 | STATUS_RX_WIDTH8):
                problems.append(f"{side}: STATUS {status[side]:#x} shows 8 lanes after a retrain")

    # Late only around the event, then every message on its cycle again
    settle_fs = (returned + SETTLE) * env.period["a"]
    event_fs = event_edge * env.period["a"]
    for receiver in SIDES:
        missed = exact_after(model, receiver, settle_fs)
        late_before = [r for r in model.records[receiver] if r[0] < event_fs - level * env.period["a"]
                       and (r[2] != 0 or r[3])]
        late = [r for r in model.records[receiver] if r[3]]
        env.log.info("%s receives %d messages, %d late, latest late accepted at edge %s", receiver,
                     len(model.records[receiver]), len(late),
                     round(max(r[0] for r in late) / env.period["a"]) if late else None)
        if missed:
            problems.append(f"{receiver}: {len(missed)} messages accepted {SETTLE} cycles after the return "
                            f"off their cycle, first accepted at edge {round(missed[0][0] / env.period['a'])}")
        if late_before:
            problems.append(f"{receiver}: {len(late_before)} messages off their cycle before the event")
        if len(model.records[receiver]) < 500:
            problems.append(f"{receiver}: only {len(model.records[receiver])} messages released")
    cover(env, f"det_{event}_in_traffic_l{level}")
    log_cover(env)
    if problems:
        env._fail("; ".join(problems[:8]))


@cocotb.test()
async def det_degrade_in_traffic(dut):
    """Skew 0, 1, 2 repeated across the lanes, so every map keeps a lane of skew 0 both ways."""
    await link_event(dut, 471, "degrade", skew=[lane % 3 for lane in range(18)])


# Skew that seed 471 draws, given here so that the case keeps it under any ABD_TB_SEED. Lanes 0 to 8 less
# lane 2 carry the 8-lane link from a, and none of them has skew 0.
SKEW_CHANGE = {
    "a": [1, 1, 1, 1, 2, 1, 2, 2, 2, 1, 0, 1, 1, 2, 1, 2, 2, 0],
    "b": [2, 0, 0, 1, 0, 1, 2, 1, 0, 1, 2, 1, 2, 2, 2, 2, 1, 2],
}


@cocotb.test()
async def det_degrade_skew_change(dut):
    """Skew where the 8 lanes left from a all have skew 1 or 2 and the lanes from b keep a 0."""
    await link_event(dut, 471, "degrade", skew=SKEW_CHANGE)


@cocotb.test()
async def det_retrain_l255(dut):
    await link_event(dut, 473, "retrain", level=255)


@cocotb.test()
async def det_release_buffer_full(dut):
    """L = 255 over a one-cycle channel with nothing else on the link, so messages wait longest."""
    quiet_none()
    count = 1200
    env = TbEnv(dut, seed=475, latency=1)
    cocotb.start_soon(watchdog(env, 40000 + 9 * count))
    model = DetModel(env, master="a")
    ports = {side: DetPort(env, side, model, count, 4750 + i) for i, side in enumerate(SIDES)}
    waiting = {side: 0 for side in SIDES}

    class Held:
        """Messages accepted by the far die and not yet released here, at every edge."""

        def __init__(self, side):
            self.side = side

        def step(self, edge, instant):
            waiting[self.side] = max(waiting[self.side], len(model.expected[self.side]))

    watches = {side: ReadyWatch(env, side) for side in SIDES}
    await bring_up(env, model, ports, probes={side: Group(Held(side), watches[side]) for side in SIDES})
    before = {side: await read_stats(env, side) for side in SIDES}
    problems = []
    for side in SIDES:
        if before[side]["det_slack"] != 0xFFFF:
            problems.append(f"{side}: STAT_DET_SLACK reads {before[side]['det_slack']:#x} before any arrival")
    await start_messages(env, model, ports, 255)
    await wait_until(env, lambda: all(p.done() for p in ports.values()), 9 * count + 2000,
                     "all deterministic messages taken", poll=64)
    await wait_until(env, lambda: not model.outstanding(), 3000, "all deterministic messages released")
    after = {side: await read_stats(env, side) for side in SIDES}
    env.log.info("model: %s", model.summary())
    env.log.info("messages in flight or held per receiver, largest: %s", waiting)

    delta = {side: stat_delta(before[side], after[side]) for side in SIDES}
    for side in SIDES:
        slack = after[side]["det_slack"] & 0xFFFF
        env.log.info("%s: STAT_DET_LATE +%d, STAT_DET_SLACK %d", side, delta[side]["det_late"], slack)
        if delta[side]["det_late"]:
            problems.append(f"{side} STAT_DET_LATE rose by {delta[side]['det_late']}")
        # An exact release needs the message 6 cycles ahead, and no path is shorter than 5 cycles
        if not 6 <= slack <= 255 - 5:
            problems.append(f"{side} STAT_DET_SLACK reads {slack}")
        if model.excess[side] and set(model.excess[side]) != {0}:
            problems.append(f"{side} receives with latency less L {dict(model.excess[side])}")
        if waiting[side] < 30:
            problems.append(f"{side}: at most {waiting[side]} messages waiting, the buffer was never near full")
        if model.released[side] != count:
            problems.append(f"{side} released {model.released[side]} of {count}")

        # At a constant L and a shared clock the port opens every 8 cycles
        gaps = {b - a for a, b in zip(ports[side].accept_edges, ports[side].accept_edges[1:])}
        env.log.info("%s: acceptance gaps %s, %d edges with tp_locked low", side, sorted(gaps),
                     watches[side].unlocked)
        if gaps != {8}:
            problems.append(f"{side}: acceptance gaps {sorted(gaps)} at the full rate, 8 expected")
        if watches[side].open_unlocked:
            problems.append(f"{side}: s_det_ready high with tp_locked low at edges {watches[side].open_unlocked[:4]}")
        if not watches[side].unlocked:
            problems.append(f"{side}: tp_locked never seen low")
    # A write of L below 32 is refused with PSLVERR and leaves the shadow as it was
    for value, refused, committed in ((255, False, 255), (10, True, 255), (31, True, 255), (32, False, 32),
                                      (0, True, 32), (96, False, 96)):
        for side in SIDES:
            await env.apb[side].write(R_DET_L, value, error_expected=refused)
            await write_reg(env, side, R_DET_COMMIT, 1)
            shown = await env.read_reg(side, R_DET_L)
            if shown != committed << 8 | committed:
                problems.append(f"{side}: DET_L reads {shown:#x} after a write of {value} and a commit, "
                                f"{committed << 8 | committed:#x} expected")
    cover(env, "det_release_buffer_near_full")
    log_cover(env)
    if problems:
        env._fail("; ".join(problems))


@cocotb.test()
async def det_l32_errors(dut):
    """L = 32 under the full load with bit errors at random words, so many messages miss their cycle."""
    quiet_none()
    count = 1500
    env = TbEnv(dut, seed=477, max_latency=60000)
    for side in SIDES:
        env.channel[side].random_skew()
    cocotb.start_soon(watchdog(env, 60000 + 12 * count))
    model = CollectingModel(env, master="a", lenient=True)
    ports = {side: DetPort(env, side, model, count, 4770 + i) for i, side in enumerate(SIDES)}
    load = Load(env, 477)
    equal = TimeEqual(env)
    ready = {side: ReadyWatch(env, side) for side in SIDES}
    await bring_up(env, model, ports, load, probes={"a": Group(equal, ready["a"]), "b": ready["b"]})
    load.start()
    await env.wait_cycles(400)
    equal.active = True
    before = {side: await read_stats(env, side) for side in SIDES}
    for side in SIDES:
        env.channel[side].error_rate = 1 / 1000
    await start_messages(env, model, ports, 32)
    await wait_until(env, lambda: all(p.done() for p in ports.values()), 12 * count + 4000,
                     "all deterministic messages taken", poll=64)
    await wait_until(env, lambda: not model.outstanding(), 3000, "all deterministic messages released")
    for side in SIDES:
        env.channel[side].error_rate = 0
    await env.wait_cycles(200)
    after = {side: await read_stats(env, side) for side in SIDES}
    await load.stop()
    env.log.info("model: %s", model.summary())

    problems = []
    if model.violations:
        problems.append(f"{len(model.violations)} releases break the rules, first: {model.violations[0]}")
    if equal.differ:
        problems.append(f"visible times differ at {len(equal.differ)} edges with a shared clock")
    delta = {side: stat_delta(before[side], after[side]) for side in SIDES}
    problems += check_det_stats(env, model, delta, {side: after[side]["det_slack"] for side in SIDES}, 32)
    for side in SIDES:
        env.log.info("%s statistics: %s", side, delta[side])
        if ready[side].open_unlocked:
            problems.append(f"{side}: s_det_ready high with tp_locked low")
        if model.released[side] != count:
            problems.append(f"{side} released {model.released[side]} of {count}")
        if not delta[side]["crc_err"]:
            problems.append(f"{side} saw no CRC error")
        gaps = {b - a for a, b in zip(ports[side].accept_edges, ports[side].accept_edges[1:])}
        env.log.info("%s: acceptance gaps %s", side, sorted(gaps)[:10])
        if min(gaps) < 8:
            problems.append(f"{side}: acceptances {min(gaps)} cycles apart")
    cover(env, "det_l32_under_errors")
    log_cover(env)
    if problems:
        env._fail("; ".join(problems[:8]))


class LossyModel(CollectingModel):
    """The deterministic model for a one-die reset: a run of messages may be lost, the rest obey the rules."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.lost = {side: [] for side in SIDES}
        self.released_at = {side: [] for side in SIDES}

    def release(self, receiver, data, late, edge, instant):
        queue = self.expected[receiver]
        index = next((i for i, item in enumerate(queue) if item.data == data), None)
        if index is not None:
            for _ in range(index):
                self.lost[receiver].append(queue.popleft())
            self.released_at[receiver].append((queue[0].accept_fs, edge, late))
        super().release(receiver, data, late, edge, instant)


async def reset_in_traffic(dut, seed, level, reset_side="b", pause=False):
    """Messages at the full rate both ways, then one die reset alone (a is the time master).

    With ``pause`` both senders stop at the reset and start again once both
    dies are locked, otherwise they offer a message in every cycle throughout.
    """
    quiet_none()
    survivor = other(reset_side)
    env = TbEnv(dut, seed=seed, max_latency=60000)
    for side in SIDES:
        env.channel[side].set_skew([lane % 3 for lane in range(18)])
    cocotb.start_soon(watchdog(env, 80000))
    model = LossyModel(env, master="a", lenient=True)
    ports = {side: DetPort(env, side, model, 1_000_000, seed * 100 + i) for i, side in enumerate(SIDES)}
    ready = {side: ReadyWatch(env, side) for side in SIDES}
    poll = StatusPoll(env, survivor)
    await bring_up(env, model, ports, probes=ready)
    await start_messages(env, model, ports, level)
    await env.wait_cycles(2000)

    task = cocotb.start_soon(poll.run())
    reset_edge = edge_index(env, "a")
    env.log.info("%s reset alone at edge %d with %d messages outstanding", reset_side, reset_edge,
                 model.outstanding())
    if pause:
        for port in ports.values():
            port.sending = False
    await env.reset_die(reset_side, cycles=24)
    ports[reset_side].driving = None

    # The master's base starts again from 0, so the model takes a new anchor for the messages accepted from now
    # on and the floor starts afresh. Those accepted before keep the release instants they were given.
    if reset_side == model.master:
        await RisingEdge(env.clock["a"])
        model.time.take_anchor()
        model.last_release = {}
        await set_time_master(env, "a")

    # Reset gives the die its default L again, so it is committed anew before the link is back
    watch = model.commit[reset_side]
    watch.shadow = watch.level = DET_L_DEFAULT
    watch.pending = []
    watch.commits.append((edge_index(env, reset_side), level, DET_L_DEFAULT))
    await write_reg(env, reset_side, R_DET_L, level)
    await write_reg(env, reset_side, R_DET_COMMIT, 1)
    sent = ports[reset_side].sent
    await env.wait_link_up(poll=16)
    await wait_until(env, lambda: all(w.was_locked for w in ready.values()), 40000, "lock after the reset", poll=4)
    back_edge = edge_index(env, "a")
    if pause:
        for port in ports.values():
            port.sending = True
    poll.running = False
    await task
    await env.wait_cycles(3000)
    for port in ports.values():
        port.count = port.sent
    await wait_until(env, lambda: not model.outstanding(), 4000, "all deterministic messages released")
    stats = {side: await read_stats(env, side) for side in SIDES}
    env.log.info("model: %s", model.summary())

    problems = []
    if model.violations:
        problems.append(f"{len(model.violations)} releases break the rules, first: {model.violations[0]}")
    period = env.period["a"]
    flush = next((end for start, end, status in poll.reads
                  if start > reset_edge and (status & 0xF) not in (LS_ACTIVE, LS_RETRAIN)), None)
    env.log.info("%s leaves ACTIVE and RETRAIN by edge %s, both dies locked again at edge %d", survivor, flush,
                 back_edge)
    if flush is None:
        problems.append(f"{survivor} never seen to lose the link")
    for receiver in SIDES:
        lost = model.lost[receiver]
        old = [(round(accepted / period), edge, late) for accepted, edge, late in model.released_at[receiver]
               if accepted < reset_edge * period and edge > reset_edge + 1]
        env.log.info("%s: %d messages lost, accepted at edges %s to %s; %d sent before the reset released after "
                     "it, the last at edge %s", receiver, len(lost),
                     round(lost[0].accept_fs / period) if lost else None,
                     round(lost[-1].accept_fs / period) if lost else None, len(old), old[-1][1] if old else None)
        for item in lost:
            accepted = round(item.accept_fs / period)
            if not reset_edge - level - 200 <= accepted <= back_edge:
                problems.append(f"{receiver}: message accepted at edge {accepted} lost, outside the reset")
                break
        if receiver == survivor and flush is not None:
            after = [entry for entry in old if entry[1] > flush + 2]
            if after:
                problems.append(f"{survivor} released {len(after)} messages from before the reset after its link "
                                f"was lost, first at edge {after[0][1]}")
        if receiver == reset_side and old:
            problems.append(f"{reset_side} released {len(old)} messages accepted before its reset after it, first "
                            f"at edge {old[0][1]}")
        settled = [r for r in model.records[receiver] if r[0] >= (back_edge + SETTLE) * period]
        missed = [r for r in settled if r[2] != 0 or r[3]]
        if missed or len(settled) < 100:
            problems.append(f"{receiver}: {len(missed)} of {len(settled)} messages accepted {SETTLE} cycles after "
                            f"the relock off their cycle")
    if stats[reset_side]["det_late"] != model.late[reset_side]:
        problems.append(f"{reset_side} STAT_DET_LATE reads {stats[reset_side]['det_late']} after its reset, "
                        f"{model.late[reset_side]} late seen")
    for side in SIDES:
        if ready[side].open_unlocked:
            problems.append(f"{side}: s_det_ready high with tp_locked low at edges {ready[side].open_unlocked[:4]}")
    if ports[reset_side].sent == sent:
        problems.append(f"{reset_side} sent nothing after its reset")
    cover(env, f"det_reset_{reset_side}_l{level}")
    log_cover(env)
    if problems:
        env._fail("; ".join(problems[:8]))


@cocotb.test()
async def det_reset_slave_l255(dut):
    await reset_in_traffic(dut, 479, 255)


@cocotb.test()
async def det_reset_slave_paused(dut):
    """The same reset with both senders quiet from the reset until both dies are locked again."""
    await reset_in_traffic(dut, 479, 255, pause=True)


@cocotb.test()
async def det_reset_master_l255(dut):
    await reset_in_traffic(dut, 481, 255, reset_side="a")


@cocotb.test()
async def det_reset_master_paused(dut):
    await reset_in_traffic(dut, 481, 255, reset_side="a", pause=True)


@cocotb.test()
async def det_load_8_ppm(dut):
    """The 8-lane load of test_top_det_load_8 with die b's clock 100 ppm slow, 1,000 messages each way."""
    await full_load(dut, 491, 1000, ppm=True, degrade=True)
