"""Time rules under deterministic load: servo steps, lane map changes, roles, loss of lock and a master reset."""
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotb.utils import get_sim_time

from abd_tb_axi import Sig
from abd_tb_det import (CTRL_TIME_MASTER, FRACTION, R_CTRL, R_DET_COMMIT, R_DET_L, R_REPLAY_TIMEOUT, R_RX_MAP,
                        R_STATUS, R_SYNC_INTERVAL, R_TX_MAP, STATUS_TX_WIDTH8, UNIT, UNITS_PER_CYCLE, DetExpect,
                        DetModel, DetPort, cover, edge_index, log_cover, quiet_none, read_stats, set_time_master,
                        signed, start_die_clocks, stat_delta, wait_until, write_reg)
from abd_tb_env import SIDES, TbEnv, watchdog
from abd_tb_flit import KIND_TIME, FlitMonitor, header_fields
from abd_tb_model import other
from tb_det_links import SKEW_CHANGE, CollectingModel, Group, TimeEqual
from tb_det_load import Load, bring_up
from tb_det_loss import LossRun

R_TIME_INC = 0x048
TIME_INC_DEFAULT = 0x03000000
TIME_INC_SLOW = 0x02B33333
TIME_INC_FAST = 0x034CCCCD
STEP_L = 200
SYNC_DEFAULT = 256
SILENCE_INTERVALS = 16
LS_ACTIVE = 5
# Messages accepted this long after both dies are back in ACTIVE are on their cycle again
SETTLE = 600


class LockTrace:
    """tp_locked, s_det_ready and tp_time of one die at every edge."""

    def __init__(self, env, side):
        self.locked = Sig(getattr(env.dut, f"{side}_tp_locked"))
        self.ready = Sig(getattr(env.dut, f"{side}_s_det_ready"))
        self.tp_time = Sig(getattr(env.dut, f"{side}_tp_time"))
        self.apb = {name: Sig(getattr(env.dut, f"{side}_s_apb_{name}"))
                    for name in ("psel", "penable", "pwrite", "pready", "paddr")}
        self.interval_writes = []
        self.keep_time = False
        self.time = {}
        self.falls = []
        self.rises = []
        self.open_unlocked = []
        self.ready_edges = []
        self.locked_edges = []
        self.was_locked = None

    def step(self, edge, instant):
        locked = bool(self.locked.get())
        if self.was_locked is not None and locked != self.was_locked:
            (self.rises if locked else self.falls).append(edge)
        self.was_locked = locked
        if locked:
            self.locked_edges.append(edge)
        if self.ready.get():
            self.ready_edges.append(edge)
            if not locked:
                self.open_unlocked.append(edge)
        if self.keep_time:
            self.time[edge] = self.tp_time.get()

        # Access phases of SYNC_INTERVAL writes, whose value drives the port from the next cycle
        apb = self.apb
        if (apb["psel"].get() and apb["penable"].get() and apb["pwrite"].get() and apb["pready"].get()
                and apb["paddr"].get() == R_SYNC_INTERVAL):
            self.interval_writes.append(edge)

    def open_between(self, first, last):
        return [edge for edge in self.ready_edges if first <= edge <= last]


class TimeFlitDrop:
    """Damages every time flit while on, so neither die measures anything."""

    def __init__(self):
        self.on = False
        self.dropped = 0

    def __call__(self, fields, monitor):
        if self.on and fields["kind"] == KIND_TIME:
            self.dropped += 1
            return True
        return False


async def start_run(dut, seed, ppm=False, skew=None, watchdog_cycles=60000, level=None):
    quiet_none()
    env = TbEnv(dut, seed=seed, ppm=ppm, max_latency=60000)
    for side in SIDES:
        if skew is None:
            env.channel[side].set_skew([lane % 3 for lane in range(18)])
        else:
            env.channel[side].set_skew(skew[side])
    cocotb.start_soon(watchdog(env, watchdog_cycles))
    model = CollectingModel(env, master="a", tolerance=1 if ppm else 0, lenient=True)
    ports = {side: DetPort(env, side, model, 1_000_000, seed * 100 + i) for i, side in enumerate(SIDES)}
    load = Load(env, seed)
    traces = {side: LockTrace(env, side) for side in SIDES}
    equal = TimeEqual(env)
    probes = {"a": Group(traces["a"], equal), "b": traces["b"]}
    await bring_up(env, model, ports, load, probes=probes)
    load.start()
    if level is not None:
        for side in SIDES:
            await write_reg(env, side, R_DET_L, level)
            await write_reg(env, side, R_DET_COMMIT, 1)
    await env.wait_cycles(400)
    equal.active = not ppm
    for port in ports.values():
        port.sending = True
    return env, model, ports, load, traces, equal


async def end_run(env, model, ports, load, traces, equal, problems, exact_from=None):
    """Stop the messages, drain, and add the model's findings to ``problems``."""
    for port in ports.values():
        port.count = port.sent
    await wait_until(env, lambda: not model.outstanding(), 4000, "all deterministic messages released")
    await load.stop()
    env.log.info("model: %s", model.summary())
    for violation in model.violations[:10]:
        env.log.info("violation: %s", violation)
    if model.violations:
        problems.append(f"{len(model.violations)} releases break the rules, first: {model.violations[0]}")
    if equal.active and equal.differ:
        problems.append(f"visible times of a and b differ at {len(equal.differ)} edges with a shared clock, first "
                        f"at edge {equal.differ[0][0]} by {equal.differ[0][1]:.3f} ns")
    for side in SIDES:
        if traces[side].open_unlocked:
            problems.append(f"{side}: s_det_ready high with tp_locked low at edges {traces[side].open_unlocked[:4]}")
    if exact_from is not None:
        period = env.period["a"]
        for receiver in SIDES:
            settled = [r for r in model.records[receiver] if r[0] >= exact_from * period]
            missed = [r for r in settled if abs(r[2]) > model.tolerance or r[3]]
            env.log.info("%s: %d messages accepted after edge %d, %d off their cycle", receiver, len(settled),
                         exact_from, len(missed))
            if missed or len(settled) < 100:
                problems.append(f"{receiver}: {len(missed)} of {len(settled)} messages accepted after edge "
                                f"{exact_from} off their cycle or flagged")
    log_cover(env)
    if problems:
        env._fail("; ".join(problems[:8]))


async def wait_active(env, after_edge, limit=8000):
    """Both dies seen out of ACTIVE after ``after_edge`` and back in it, returns the edge of the return."""
    left = {side: False for side in SIDES}
    start = env.cycles["a"]
    while True:
        states = {side: (await env.read_reg(side, R_STATUS)) & 0xF for side in SIDES}
        for side in SIDES:
            left[side] = left[side] or states[side] != LS_ACTIVE
        if all(left.values()) and all(state == LS_ACTIVE for state in states.values()):
            return edge_index(env, "a")
        if env.cycles["a"] - start > limit:
            env._fail(f"no retrain and return to ACTIVE within {limit} cycles, states {states}")
        await env.wait_cycles(16)


# Path correction at lane map changes
async def lane_changes(dut, seed, ppm, events):
    """Lanes fail one at a time under full load, each a repair or, past the spares, a degrade."""
    env, model, ports, load, traces, equal = await start_run(dut, seed, ppm=ppm, skew=SKEW_CHANGE,
                                                              watchdog_cycles=20000 + 4000 * len(events))
    problems = []
    await env.wait_cycles(1500)
    windows = []
    for event in events:
        edge = edge_index(env, "a")
        for sender, lane in event:
            env.log.info("lane %d from %s fails at edge %d", lane, sender, edge)
            env.channel[sender].fail_lane(lane, "stuck0")
        returned = await wait_active(env, edge)
        maps = {side: await env.read_reg(other(side), R_RX_MAP) for side in SIDES}
        used = {side: sorted(env.channel[side].skew[lane] for lane in range(18) if maps[side] >> lane & 1)
                for side in SIDES}
        env.log.info("back in ACTIVE at edge %d, skew of the lanes used from a %s, from b %s", returned,
                     used["a"], used["b"])
        windows.append((edge, returned))
        await env.wait_cycles(2200)
    status = {side: await env.read_reg(side, R_STATUS) for side in SIDES}
    for side in SIDES:
        narrow = sum(1 for event in events for sender, _ in event if sender == side) >= 3
        if bool(status[side] & STATUS_TX_WIDTH8) != narrow:
            problems.append(f"{side}: STATUS {status[side]:#x}, transmit at 8 lanes expected {narrow}")

    # Between events every message on its cycle, away from the retrains themselves
    period = env.period["a"]
    for receiver in SIDES:
        for index, (edge, returned) in enumerate(windows):
            end = windows[index + 1][0] if index + 1 < len(windows) else None
            settled = [r for r in model.records[receiver] if r[0] >= (returned + SETTLE) * period
                       and (end is None or r[0] < (end - 2 * 255) * period)]
            missed = [r for r in settled if abs(r[2]) > model.tolerance or r[3]]
            if missed:
                problems.append(f"{receiver}: after event {index + 1}, {len(missed)} of {len(settled)} messages "
                                f"off their cycle, first accepted at edge {round(missed[0][0] / period)}")
        first = [r for r in model.records[receiver] if r[0] < (windows[0][0] - 2 * 255) * period]
        if any(abs(r[2]) > model.tolerance or r[3] for r in first):
            problems.append(f"{receiver}: messages off their cycle before the first event")
        excess = model.excess[receiver]
        env.log.info("%s receives: latency less L %s", receiver, dict(sorted(excess.items())))
    for side in SIDES:
        if traces[side].falls:
            problems.append(f"{side}: tp_locked fell at edges {traces[side].falls[:4]}")
    cover(env, "time_path_lane_changes_ppm" if ppm else "time_path_lane_changes")
    await end_run(env, model, ports, load, traces, equal, problems)


BOTH_MAPS = [[("a", 2), ("b", 3)], [("a", 9), ("b", 10)], [("a", 14), ("b", 13)]]
LANE_EVENTS = [[("a", 2)], [("b", 3)], [("a", 9)], [("b", 10)], [("a", 14)], [("b", 13)]]


@cocotb.test()
async def path_lane_changes(dut):
    """Two repairs and a degrade each way, the lanes left from a all skewed by a word or two."""
    await lane_changes(dut, 651, False, LANE_EVENTS)


@cocotb.test()
async def path_lane_changes_ppm(dut):
    """Two repairs and a degrade from a, then a repair from b, with b's clock 100 ppm slow."""
    await lane_changes(dut, 653, True, [[("a", 2)], [("a", 9)], [("a", 14)], [("b", 3)]])


@cocotb.test()
async def path_both_maps(dut):
    """A lane from each die at once, so one retrain changes both maps: two repairs, then both degrade."""
    await lane_changes(dut, 655, False, BOTH_MAPS)


@cocotb.test()
async def path_both_maps_ppm(dut):
    """The same pairs with b's clock 100 ppm slow."""
    await lane_changes(dut, 657, True, BOTH_MAPS)


# Moving the master role one die at a time
async def two_masters(dut, seed, first):
    """Move the master role from a to b, changing ``first`` before the other die."""
    env, model, ports, load, traces, equal = await start_run(dut, seed, watchdog_cycles=60000)
    problems = []
    await env.wait_cycles(1500)
    second = other(first)
    value = {"a": 0, "b": CTRL_TIME_MASTER}
    start = edge_index(env, first)
    await write_reg(env, first, R_CTRL, value[first])
    written = edge_index(env, first)
    env.log.info("%s CTRL written by edge %d", first, written)

    # Both claim the same role from the far die's next time flit on, at most an interval and a flight later
    await env.wait_cycles(3 * SYNC_DEFAULT)
    both_from = written + 2 * SYNC_DEFAULT + 100
    await env.wait_cycles(1000)
    until = edge_index(env, second)
    for side in SIDES:
        locked = [edge for edge in traces[side].locked_edges if both_from <= edge <= until]
        if locked:
            problems.append(f"{side}: tp_locked high at {len(locked)} edges from {locked[0] - written} cycles "
                            f"after {first} changed its role alone")
    await write_reg(env, second, R_CTRL, value[second])
    changed = edge_index(env, second)
    for side in SIDES:
        opened = traces[side].open_between(both_from, until)
        if opened:
            problems.append(f"{side}: s_det_ready high at {len(opened)} edges while both dies claimed one role, "
                            f"first {opened[0]}")
    env.log.info("%s CTRL written by edge %d, both dies held one role from edge %d to %d", second, changed,
                 start, until)
    await wait_until(env, lambda: all(traces[side].was_locked for side in SIDES), 20000,
                     "both dies locked after the role move", poll=16)
    relocked = edge_index(env, "a")
    env.log.info("both dies locked again at edge %d, %d cycles after the second write", relocked,
                 relocked - changed)
    await env.wait_cycles(2500)
    cover(env, f"time_two_masters_{first}_first")
    await end_run(env, model, ports, load, traces, equal, problems, exact_from=relocked + 8)


@cocotb.test()
async def two_masters_b_first(dut):
    """b claims master while a still does."""
    await two_masters(dut, 661, "b")


@cocotb.test()
async def two_slaves_a_first(dut):
    """a gives up master before b takes it, so both are slaves for a while."""
    await two_masters(dut, 663, "a")


# Loss of lock by silence
async def sync_zero(dut, seed, side):
    """SYNC_INTERVAL written to 0 on one die while locked, under traffic, then back to its reset value."""
    env, model, ports, load, traces, equal = await start_run(dut, seed, watchdog_cycles=60000)
    problems = []
    await env.wait_cycles(1500)
    far = other(side)
    start = edge_index(env, side)
    await write_reg(env, side, R_SYNC_INTERVAL, 0)
    written = edge_index(env, side)

    # The writing die at once, the far die 16 intervals after the last time flit it measured. The port
    # shows the 0 in the cycle after the access phase, and tm_locked is low from the cycle after that.
    await env.wait_cycles(4)
    access = traces[side].interval_writes[-1]
    await env.wait_cycles(SILENCE_INTERVALS * SYNC_DEFAULT + 2 * SYNC_DEFAULT + 400)
    near_fall = [edge for edge in traces[side].falls if edge >= start]
    far_fall = [edge for edge in traces[far].falls if edge >= start]
    env.log.info("SYNC_INTERVAL of %s written between edges %d and %d, tp_locked fell on %s at %s, on %s at %s",
                 side, start, written, side, near_fall[:2], far, far_fall[:2])
    env.log.info("%s: access phase of the write sampled at edge %d", side, access)
    if not near_fall or near_fall[0] != access + 2:
        problems.append(f"{side}: tp_locked fell at {near_fall[:1]}, at edge {access + 2} expected")
    silence = SILENCE_INTERVALS * SYNC_DEFAULT
    low, high = start + silence - SYNC_DEFAULT - 200, written + silence + 200
    if not far_fall or not low <= far_fall[0] <= high:
        problems.append(f"{far}: tp_locked fell at {far_fall[:1]}, between edges {low} and {high} expected")
    if traces[side].open_between(access + 2, edge_index(env, side)):
        problems.append(f"{side}: s_det_ready high after its interval was set to 0")
    if far_fall and traces[far].open_between(far_fall[0] + 1, edge_index(env, far)):
        problems.append(f"{far}: s_det_ready high after its lock was lost")
    await write_reg(env, side, R_SYNC_INTERVAL, SYNC_DEFAULT)
    await wait_until(env, lambda: all(traces[s].was_locked for s in SIDES), 20000,
                     "both dies locked after the interval came back", poll=16)
    relocked = edge_index(env, "a")
    await env.wait_cycles(2500)
    cover(env, f"time_sync_zero_{side}")
    await end_run(env, model, ports, load, traces, equal, problems, exact_from=relocked + 8)


@cocotb.test()
async def sync_zero_slave(dut):
    await sync_zero(dut, 671, "b")


@cocotb.test()
async def sync_zero_master(dut):
    await sync_zero(dut, 673, "a")


async def flits_dropped(dut, seed, interval):
    """Every time flit both ways damaged on the lanes, until both dies lose their lock, then none.

    Intervals of 1 to 127 act as 128, so the lock must fall 16 of those after the last measurement.
    """
    env, model, ports, load, traces, equal = await start_run(dut, seed, watchdog_cycles=60000)
    problems = []
    if interval != SYNC_DEFAULT:
        for side in SIDES:
            await write_reg(env, side, R_SYNC_INTERVAL, interval)
    period = max(interval, 128)
    drop = TimeFlitDrop()
    monitors = {side: FlitMonitor(env.channel[side].name) for side in SIDES}
    for side in SIDES:
        monitors[side].damage = drop
        env.channel[side].monitor = monitors[side]
    await env.wait_cycles(1500)
    start = edge_index(env, "a")
    drop.on = True
    silence = SILENCE_INTERVALS * period
    await env.wait_cycles(silence + 2 * period + 400)
    falls = {side: [edge for edge in traces[side].falls if edge >= start] for side in SIDES}
    env.log.info("time flits dropped from edge %d, %d so far, tp_locked fell at %s", start, drop.dropped, falls)
    low, high = start + silence - period - 200, start + silence + 2 * period + 200
    for side in SIDES:
        if not falls[side] or not low <= falls[side][0] <= high:
            problems.append(f"{side}: tp_locked fell at {falls[side][:1]}, between edges {low} and {high} "
                            f"expected")
        elif traces[side].open_between(falls[side][0] + 1, edge_index(env, side)):
            problems.append(f"{side}: s_det_ready high after its lock was lost")
    drop.on = False
    for side in SIDES:
        env.channel[side].monitor = None
    await wait_until(env, lambda: all(traces[s].was_locked for s in SIDES), 20000,
                     "both dies locked after the time flits came back", poll=16)
    relocked = edge_index(env, "a")
    await env.wait_cycles(2500)
    cover(env, f"time_flits_all_dropped_{interval}")
    await end_run(env, model, ports, load, traces, equal, problems, exact_from=relocked + 8)


@cocotb.test()
async def time_flits_dropped(dut):
    await flits_dropped(dut, 675, SYNC_DEFAULT)


@cocotb.test()
async def time_flits_dropped_short(dut):
    """An interval of 64, which acts as 128."""
    await flits_dropped(dut, 677, 64)


# Forward servo step with messages held
class BaseModel(DetModel):
    """Release rule on the dies' own bases, read from tp_time at every edge.

    The sender's base at acceptance gives the launch and the receiver's base
    gives the first cycle that reaches the release time. Deviations are
    measured against that cycle, so a die whose base runs off the other's is
    still held to the rule.
    """

    def __init__(self, env, traces):
        super().__init__(env, master="a", lenient=True)
        self.traces = traces
        self.done = {side: [] for side in SIDES}

    def accept(self, sender, data, edge, instant):
        level = self.commit[sender].level_for(edge)
        launch = -(-self.traces[sender].tp_time.get() // UNIT) & 0xFFFFFFFF
        release = (launch + UNITS_PER_CYCLE * level) & 0xFFFFFFFF
        self.expected[other(sender)].append(DetExpect(data, edge, instant, level, launch, release, None,
                                                      self.serial[sender]))
        self.serial[sender] += 1

    def release(self, receiver, data, late, edge, instant):
        queue = self.expected[receiver]
        if not queue or queue[0].data != data:
            self.env._fail(f"{receiver}: message released at edge {edge} is not the next one sent")
        item = queue.popleft()
        self.done[receiver].append((item, edge, bool(late)))
        self.released[receiver] += 1
        self.late[receiver] += bool(late)

    def due_edge(self, receiver, item):
        times = self.traces[receiver].time
        edge = item.accepted
        while edge in times:
            if signed((times[edge] >> 12) - item.release, 32) >= 0:
                return edge
            edge += 1
        return None


@cocotb.test()
async def step_over_held(dut):
    """b's increment set 10% low while locked at L = 200, so its next measurement steps its base forward.

    b's base falls about 25 cycles behind in one sync interval, so messages wait up to L + 25 cycles in b's
    release buffer, and L is kept below 255 to leave that room.
    """
    await servo_step(dut, 681, TIME_INC_SLOW)


@cocotb.test()
async def step_back_over_held(dut):
    """b's increment 10% high, so the step goes back and only delays the releases it passes."""
    await servo_step(dut, 683, TIME_INC_FAST)


async def servo_step(dut, seed, increment):
    quiet_none()
    env = TbEnv(dut, seed=seed, max_latency=60000)
    for side in SIDES:
        env.channel[side].set_skew([lane % 3 for lane in range(18)])
    cocotb.start_soon(watchdog(env, 60000))
    traces = {side: LockTrace(env, side) for side in SIDES}
    for trace in traces.values():
        trace.keep_time = True
    model = BaseModel(env, traces)
    ports = {side: DetPort(env, side, model, 1_000_000, seed * 100 + i) for i, side in enumerate(SIDES)}
    load = Load(env, seed)

    await bring_up(env, model, ports, load, probes=traces)
    load.start()
    for side in SIDES:
        await write_reg(env, side, R_DET_L, STEP_L)
        await write_reg(env, side, R_DET_COMMIT, 1)
    await env.wait_cycles(1500)
    for port in ports.values():
        port.sending = True
    await env.wait_cycles(1500)
    before = {side: await read_stats(env, side) for side in SIDES}
    change = edge_index(env, "b")
    await write_reg(env, "b", R_TIME_INC, increment)
    env.log.info("b's TIME_INC set to %#x at edge %d", increment, change)
    forward = increment < TIME_INC_DEFAULT

    # The step shows as one increment of b's time well above a cycle
    def steps():
        times = traces["b"].time
        found = []
        for edge in sorted(times):
            if edge - 1 in times and edge > change:
                increment = (times[edge] - times[edge - 1]) / FRACTION
                if increment > 5.0 or increment < 0:
                    found.append((edge, increment))
        return found

    await wait_until(env, lambda: steps(), 6000, "a step of b's base", poll=64)
    step_edge, amount = steps()[0]
    await write_reg(env, "b", R_TIME_INC, TIME_INC_DEFAULT)
    env.log.info("b's base steps by %.1f ns at edge %d", amount, step_edge)
    await env.wait_cycles(4000)
    for port in ports.values():
        port.count = port.sent
    await wait_until(env, lambda: not model.outstanding(), 4000, "all deterministic messages released")
    after = {side: await read_stats(env, side) for side in SIDES}
    await load.stop()

    problems = []
    skipped = 0

    # tp_time may show the base a fixed number of cycles after the release unit sees it, which the
    # messages to a, whose base never steps, give
    usual = {}
    for item, edge, late in model.done["a"]:
        due = model.due_edge("a", item)
        if due is not None and not late:
            usual[edge - due] = usual.get(edge - due, 0) + 1
    shift = max(usual, key=usual.get) if usual else 0
    env.log.info("release less due cycle on a, unflagged: %s, taken as the pipeline offset %d", usual, shift)
    for receiver in SIDES:
        offsets = {}
        for item, edge, late in model.done[receiver]:
            due = model.due_edge(receiver, item)
            if due is None:
                problems.append(f"{receiver}: no base trace for message {item.serial}")
                break
            offsets.setdefault(edge - due - shift, []).append((item, edge, late, due))
        env.log.info("%s: release less due cycle %s", receiver,
                     {k: (len(v), sum(x[2] for x in v)) for k, v in sorted(offsets.items())})
        for deviation, entries in offsets.items():
            for item, edge, late, due in entries:
                stepped = receiver == "b" and step_edge in (due, edge)
                what = (f"{receiver}: message {item.serial} due at edge {due}, released at {edge}, "
                        f"late flag {late}")
                if deviation < 0:
                    problems.append(f"{what}, early")
                elif stepped:
                    skipped += 1
                    if not late:
                        problems.append(f"{what}, due or released in the step cycle without the late flag")
                elif deviation > 0 and not late:
                    problems.append(f"{what}, after its cycle without the late flag")
                elif deviation == 0 and late:
                    problems.append(f"{what}, on its cycle and flagged late")
    delta = {side: stat_delta(before[side], after[side]) for side in SIDES}
    for side in SIDES:
        if delta[side]["det_late"] != model.late[side]:
            problems.append(f"{side} STAT_DET_LATE rose by {delta[side]['det_late']}, {model.late[side]} flagged")
        if traces[side].open_unlocked:
            problems.append(f"{side}: s_det_ready high with tp_locked low at edges {traces[side].open_unlocked[:4]}")
    env.log.info("%d messages from a due or released in b's step cycle, %d late on b", skipped, model.late["b"])
    if forward and not skipped:
        problems.append("no held message was due in b's step cycle, the step skipped nothing")
    if (amount > 0) != forward:
        problems.append(f"b's base stepped by {amount:.1f} ns, a step {'forward' if forward else 'back'} expected")
    cover(env, "time_step_over_held" if forward else "time_step_back_over_held")
    log_cover(env)
    if problems:
        env._fail("; ".join(problems[:8]))



# Reset of the master while the slave replays toward it
R_REPLAY_LIMIT = 0x02C
REPLAY_LIMIT_DEFAULT = 0x308
MASTER_RESET_CYCLES = 3


class QuietFlitMonitor(FlitMonitor):
    """Flit monitor that notes a flit cut short instead of failing, because a link loss may cut one."""

    def _unfitted(self, beat0, word, seen, position):
        self.dropped.append((self.cycle, header_fields(beat0 & ((1 << 64) - 1))))


class TimeFlitLog:
    """Time flits of one die as its lanes carry them: edge, flit number, master and lock flags."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.sent = []

    def flit(self, beat0, beat1, cycle):
        if beat0 & 3 != KIND_TIME:
            return
        payload = beat0 >> 64
        self.sent.append((edge_index(self.env, self.side), payload & 0xFF, payload >> 8 & 1, payload >> 11 & 1))

    def after(self, edge):
        return [entry for entry in self.sent if entry[0] > edge]


class FarLockGate:
    """a's s_det_ready from a's reset until b is locked again in the new link.

    Runs on a's clock, and reads b's tp_locked at the same instant, so the two
    dies must share one clock.
    """

    def __init__(self, env):
        self.ready = Sig(env.dut.a_s_det_ready)
        self.far_locked = Sig(env.dut.b_tp_locked)
        self.armed = None
        self.fell = None
        self.episodes = []
        self.log = env.log

    def arm(self, edge):
        self.armed = edge
        self.fell = None
        self.episodes.append({"reset": edge, "fell": None, "relocked": None, "open": []})

    def step(self, edge, instant):
        if self.armed is None:
            return
        episode = self.episodes[-1]
        locked = self.far_locked.get()
        if not locked and episode["fell"] is None:
            episode["fell"] = edge
        if locked and episode["fell"] is not None:
            episode["relocked"] = edge
            self.armed = None
            return
        if self.ready.get():
            if not episode["open"]:
                self.log.error("a: s_det_ready high at edge %d, b not locked since the link came back "
                               "(a reset at edge %d, b lost its lock at edge %s)", edge, episode["reset"],
                               episode["fell"])
            episode["open"].append(edge)


async def master_reset(dut, seed, phases):
    """a, the time master, reset alone for 3 cycles with b's sync interval ending while b replays.

    ``phases`` gives, for each reset, how many cycles after the reset b's next time flit was due on the
    sync interval seen from b's earlier time flits. b's replay timeout is written with 0 (128 cycles), so
    b replays toward a from about 130 cycles after the reset until a's SBINIT request takes its link down.
    """
    run = LossRun(dut, seed, watchdog_cycles=20000 + 12000 * len(phases))
    env, model = run.env, run.model
    gate = FarLockGate(env)
    flits = TimeFlitLog(env, "b")
    monitor = QuietFlitMonitor(env.channel["b"].name)
    monitor.slots = flits
    env.channel["b"].monitor = monitor
    start_die_clocks(env, {"a": [gate], "b": []})
    await run.start()
    await write_reg(env, "b", R_REPLAY_TIMEOUT, 0)
    for side in SIDES:
        await write_reg(env, side, R_REPLAY_LIMIT, REPLAY_LIMIT_DEFAULT)
    problems = []

    for index, phase in enumerate(phases):
        # Reset a so that b's next time flit falls due ``phase`` cycles later
        await env.wait_cycles(2 * SYNC_DEFAULT)
        last = flits.sent[-1][0]
        now = edge_index(env, "a")
        due = last + SYNC_DEFAULT * -(-(now + 16 + phase - last) // SYNC_DEFAULT)
        await ClockCycles(env.clock["a"], due - phase - now)
        run.loss_ahead()
        reset_edge = edge_index(env, "a")
        env.log.info("reset %d: a reset at edge %d, b's last time flit left at edge %d, its next due at %d",
                     index + 1, reset_edge, last, due)
        gate.arm(reset_edge)
        violations = len(model.violations)
        await env.reset_die("a", cycles=MASTER_RESET_CYCLES)
        run.ports["a"].driving = None
        run.streams["a"].held = [None] * len(run.streams["a"].held)
        await set_time_master(env, "a")

        # a's base starts again from 0, so messages accepted from now on need a new anchor
        await RisingEdge(env.clock["a"])
        model.time.take_anchor()
        model.last_release = {}
        await wait_until(env, lambda: gate.episodes[-1]["fell"] is not None, 4000, "b's link loss", poll=8)

        # Judged as soon as b locks again, because messages taken early can overflow b's release buffer later
        episode = gate.episodes[-1]
        await wait_until(env, lambda: episode["relocked"] is not None, 12000, f"b's lock after reset {index + 1}",
                         poll=8)
        sent = flits.after(episode["fell"])
        first = sent[0] if sent else None
        env.log.info("reset %d: b lost its lock at edge %d and locked again at edge %d, time flits of b from "
                     "the reset to its loss %s, first in the new link %s (edge, number, master, lock)", index + 1,
                     episode["fell"], episode["relocked"],
                     [entry for entry in flits.after(reset_edge) if entry[0] <= episode["fell"]], first)
        if episode["open"]:
            opened = episode["open"]
            problems.append(f"reset {index + 1} at edge {reset_edge}: a's s_det_ready high at {len(opened)} edges "
                            f"from edge {opened[0]} to {opened[-1]}, before b locked in the new link at edge "
                            f"{episode['relocked']}; b's first time flit of the new link {first} "
                            f"(edge, number, master, lock)")
        for violation in model.violations[violations:violations + 3]:
            problems.append(f"reset {index + 1}: {violation}")
        if problems:
            break
        await run.back_up()

    # Drain everything, then the releases and the ports once more
    if not problems:
        for port in run.ports.values():
            port.count = port.sent
        for generator, _ in run.generators:
            generator.count = generator.queued
        for port in run.streams.values():
            port.sending = False
        await env.wait_cycles(700)
        for _, task in run.generators:
            await task
        await env.drain(100000)
        await wait_until(env, lambda: not any(p.outstanding() or not p.idle() for p in run.streams.values()),
                         20000, "all stream messages delivered")
    env.log.info("model: %s", model.summary())
    if model.violations and not any("break the rules" in problem for problem in problems):
        problems.append(f"{len(model.violations)} releases break the rules, first: {model.violations[0]}")
    for side in SIDES:
        if run.ready[side].open_unlocked:
            problems.append(f"{side}: s_det_ready high with tp_locked low at edges {run.ready[side].open_unlocked[:4]}")
    cover(env, "time_master_reset_during_replay")
    log_cover(env)
    if problems:
        env._fail("; ".join(problems[:8]))


# a's SBINIT request takes b's link down about 320 cycles after the reset, and b replays from about 130
MASTER_RESET_PHASES = [250, 260, 270, 280, 290, 300, 310, 320, 330, 340]


@cocotb.test()
async def master_reset_old_time_flit(dut):
    await master_reset(dut, 691, MASTER_RESET_PHASES)


# Lane repairs in opposite directions close together, clocks 100 ppm apart
SKEW_OPPOSITE = {
    "a": [int(digit) for digit in "222201210211222112"],
    "b": [int(digit) for digit in "000211211021002210"],
}
OFFSET_LIMIT_NS = 3.0
AFTER_REPAIRS = 10000
PORT_SHARE = 0.7


class PacedPort:
    """Lets a die's deterministic sender offer a message in only a share of the port's 8-cycle slots.

    The port offers a new message when its rate is 1, so we keep the rate at 0 until the slot we drew
    after the last acceptance. This works whether this runs before or after the port on the same edge.
    """

    def __init__(self, port, share, seed):
        self.port = port
        self.share = share
        self.rng = random.Random(seed)
        self.counted = 0
        self.allowed = 0

    def step(self, edge, instant):
        port = self.port
        if len(port.accept_edges) != self.counted:
            self.counted = len(port.accept_edges)
            self.allowed = port.accept_edges[-1] + 7
            while self.rng.random() >= self.share:
                self.allowed += 8
        port.rate = 1.0 if port.driving is None and edge >= self.allowed else 0.0


class TimeSampler:
    """tp_time and tp_locked of one die at every edge."""

    def __init__(self, env, side):
        self.time = Sig(getattr(env.dut, f"{side}_tp_time"))
        self.locked = Sig(getattr(env.dut, f"{side}_tp_locked"))
        self.samples = []

    def step(self, edge, instant):
        self.samples.append((instant, self.time.get(), bool(self.locked.get())))


def locked_offsets(reference, other_samples):
    """a's visible time less b's, b's taken between its two edges around each of a's, while both are locked."""
    result = []
    index = 0
    for instant, value, locked in reference:
        while index + 1 < len(other_samples) and other_samples[index + 1][0] <= instant:
            index += 1
        if index == 0 or other_samples[index][0] > instant:
            continue
        (before, earlier, locked_before), (edge, later, locked_after) = other_samples[index - 1], other_samples[index]
        if not (locked and locked_before and locked_after):
            continue
        rate = (later - earlier) / (edge - before)
        result.append((instant, (value - (later + rate * (instant - edge))) / FRACTION))
    return result


async def repairs_close(dut, seed, pairs):
    """Lanes fail in both directions close together with b's clock 100 ppm slow, traffic at 0.7 of the rate.

    Each pair is (wait, first, gap, second): ``wait`` cycles after lock, or after the last pair settled,
    the first (sender, lane) starts to carry random words, and ``gap`` cycles later the second.
    """
    cycles = sum(wait + gap for wait, _, gap, _ in pairs) + (AFTER_REPAIRS + 3000) * len(pairs)
    env, model, ports, load, traces, equal = await start_run(dut, seed, ppm=True, skew=SKEW_OPPOSITE,
                                                              watchdog_cycles=30000 + cycles)
    samplers = {side: TimeSampler(env, side) for side in SIDES}
    pacing = {side: PacedPort(ports[side], PORT_SHARE, seed * 10 + index) for index, side in enumerate(SIDES)}
    start_die_clocks(env, {side: [samplers[side], pacing[side]] for side in SIDES})
    period = env.period["a"]
    lock_fs = max(traces[side].rises[0] * env.period[side] for side in SIDES)
    problems = []
    before = {side: await read_stats(env, side) for side in SIDES}
    settled_fs = lock_fs
    for index, (wait, first, gap, second) in enumerate(pairs):
        target = settled_fs + wait * period
        now = get_sim_time("fs")
        if target > now:
            await Timer(target - now, unit="fs")
        await RisingEdge(env.clock["a"])
        edge = edge_index(env, "a")
        for number, (sender, lane) in enumerate((first, second)):
            if number:
                await ClockCycles(env.clock["a"], gap)
                edge = edge_index(env, "a")
            env.log.info("pair %d: transmit lane %d of %s carries random words from edge %d", index + 1, lane,
                         sender, edge)
            env.channel[sender].fail_lane(lane, "random")
        returned = await wait_active(env, edge)
        maps = {side: await env.read_reg(side, R_TX_MAP) for side in SIDES}
        env.log.info("pair %d: both dies back in ACTIVE by edge %d, transmit maps a %#07x b %#07x", index + 1,
                     returned, maps["a"], maps["b"])
        for sender, lane in (first, second):
            if maps[sender] >> lane & 1:
                problems.append(f"pair {index + 1}: {sender} still transmits on lane {lane}")
        await env.wait_cycles(AFTER_REPAIRS)
        settled_fs = get_sim_time("fs")

    after = {side: await read_stats(env, side) for side in SIDES}
    for side in SIDES:
        failed = sum(1 for _, first, _, second in pairs for sender, _ in (first, second) if sender != side)
        repairs = after[side]["repair"] - before[side]["repair"]
        if repairs != failed:
            problems.append(f"{side}: STAT_REPAIR rose by {repairs}, {failed} lanes failed toward it")
        if traces[side].falls:
            problems.append(f"{side}: tp_locked fell at edges {traces[side].falls[:4]}")

    # Offset between the visible times wherever both dies report lock
    measured = locked_offsets(samplers["a"].samples, samplers["b"].samples)
    beyond = [(instant, offset) for instant, offset in measured if abs(offset) > OFFSET_LIMIT_NS]
    if measured:
        low = min(offset for _, offset in measured)
        high = max(offset for _, offset in measured)
        env.log.info("offset a less b over %d locked samples: %.3f to %.3f ns", len(measured), low, high)
    if len(measured) < AFTER_REPAIRS * len(pairs):
        problems.append(f"only {len(measured)} offset samples with both dies locked")
    if beyond:
        worst = max(beyond, key=lambda sample: abs(sample[1]))
        problems.append(f"offset a less b beyond {OFFSET_LIMIT_NS} ns with both dies locked at {len(beyond)} "
                        f"edges of a from edge {round(beyond[0][0] / period)}, worst {worst[1]:.3f} ns at edge "
                        f"{round(worst[0] / period)}")
    cover(env, "time_opposite_repairs_ppm")
    await end_run(env, model, ports, load, traces, equal, problems)


@cocotb.test()
async def repairs_opposite_ppm(dut):
    """b's lane 6, then a's lane 0 1,715 cycles later."""
    await repairs_close(dut, 693, [(2837, ("b", 6), 1715, ("a", 0))])


@cocotb.test()
async def repairs_opposite_ppm_late(dut):
    """b's lane 9, then a's lane 4 2,523 cycles later."""
    await repairs_close(dut, 695, [(2837, ("b", 9), 2523, ("a", 4))])


def random_pairs(seed):
    """Two pairs of lanes on the 16 lanes of the first map, one pair starting from each die."""
    rng = random.Random(seed)
    pairs = []
    used = {side: set() for side in SIDES}
    for first_side in ("b", "a"):
        pair = []
        for sender in (first_side, other(first_side)):
            lane = rng.choice([lane for lane in range(16) if lane not in used[sender]])
            used[sender].add(lane)
            pair.append((sender, lane))
        pairs.append((rng.randrange(1500, 3000), pair[0], rng.randrange(700, 2001), pair[1]))
    return pairs


@cocotb.test()
async def repairs_opposite_ppm_random_1(dut):
    await repairs_close(dut, 697, random_pairs(697))


@cocotb.test()
async def repairs_opposite_ppm_random_2(dut):
    await repairs_close(dut, 703, random_pairs(703))


@cocotb.test()
async def repairs_opposite_ppm_random_3(dut):
    await repairs_close(dut, 705, random_pairs(705))
