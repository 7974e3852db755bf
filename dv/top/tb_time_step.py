"""A step and a set of the master's time while event timers are pending on both dies."""
import cocotb
from cocotb.triggers import RisingEdge

from abd_tb_axi import Sig
from abd_tb_det import (EVT_ARM, EVT_CANCEL, INC, R_EVT_CTRL, R_EVT_STATUS, R_EVT_TIME_HI,
                        R_EVT_TIME_LO, R_TIME_CTRL, R_TIME_VALUE_HI, R_TIME_VALUE_LO, TIME_MASK,
                        TIME_SET, TIME_STEP, DetModel, DetPort, cover, log_cover, quiet_none,
                        wait_until, write_reg)
from abd_tb_env import SIDES, TbEnv, watchdog
from abd_tb_model import other
from tb_det_load import bring_up

TIMERS = 8
# The slave takes the master's offset from the next time flit, one sync interval at most plus the path
FOLLOW_LIMIT = 256 + 96


class TimeModel:
    """Visible time and event timers of both dies, edge by edge, with a shared clock.

    The master's visible time is its nominal base plus the offset that set and
    step give it. The slave's base equals the master's at every edge once
    locked, so its offset is read from its tp_time and must always be one the
    master has had. Timers fire two cycles after the first cycle from the one
    after their arm in which the visible time reaches the target.
    """

    def __init__(self, env, model, master="a"):
        self.env = env
        self.master = master
        self.slave = other(master)
        self.time = model.time
        self.watch = model.commit
        self.seen_writes = {side: 0 for side in SIDES}
        self.value = 0
        self.evt_time = {side: 0 for side in SIDES}
        self.offset = 0
        self.offset_changes = []
        self.history = [0]
        self.slave_offset = 0
        self.follow = []
        self.timers = {side: {} for side in SIDES}
        self.cancels = {side: [] for side in SIDES}
        self.fired = {side: [] for side in SIDES}
        self.tp_time = {side: Sig(getattr(env.dut, f"{side}_tp_time")) for side in SIDES}
        self.tp_event = {side: Sig(getattr(env.dut, f"{side}_tp_event")) for side in SIDES}
        self.active = False

    def arm(self, side, index, target, cycle):
        """An arm acting in ``cycle``: pending from the next cycle on."""
        self.timers[side][index] = {"target": target, "from": cycle + 1, "fire": None, "armed": cycle}

    def _writes(self, side, edge):
        writes = self.watch[side].writes
        while self.seen_writes[side] < len(writes):
            when, address, data, strobe = writes[self.seen_writes[side]]
            self.seen_writes[side] += 1
            if address == R_TIME_VALUE_LO:
                self.value = (self.value & ~0xFFFFFFFF) | data
            elif address == R_TIME_VALUE_HI:
                self.value = (self.value & 0xFFFFFFFF) | data << 32
            elif address == R_EVT_TIME_LO:
                self.evt_time[side] = (self.evt_time[side] & ~0xFFFFFFFF) | data
            elif address == R_EVT_TIME_HI:
                self.evt_time[side] = (self.evt_time[side] & 0xFFFFFFFF) | data << 32
            elif address == R_TIME_CTRL and side == self.master:
                pulse = when + 1
                if data & TIME_SET:
                    mono = self.time.v0 + (pulse + 1 - self.anchor_edge) * INC
                    self.offset_changes.append((pulse + 2, (self.value - mono) & TIME_MASK))
                elif data & TIME_STEP:
                    previous = self.offset_changes[-1][1] if self.offset_changes else self.offset
                    self.offset_changes.append((pulse + 2, (previous + self.value) & TIME_MASK))
            elif address == R_EVT_CTRL:
                pulse = when + 1
                index = data & 7
                if data & EVT_CANCEL:
                    self.cancels[side].append((pulse, index))
                elif data & EVT_ARM:
                    self.arm(side, index, self.evt_time[side], pulse)

    def step(self, side, edge):
        if not self.active:
            return
        self._writes(side, edge)
        mono = self.time.v0 + (edge - self.anchor_edge) * INC
        visible = self.tp_time[side].get()
        if side == self.master:
            while self.offset_changes and edge >= self.offset_changes[0][0]:
                self.offset = self.offset_changes.pop(0)[1]
                self.history.append(self.offset)
                self.follow.append((edge, self.offset))
            expected = (mono + self.offset) & TIME_MASK
            if visible != expected:
                self.env._fail(f"{side}: tp_time {visible:#x} at edge {edge}, expected {expected:#x}")
        else:
            offset = (visible - mono) & TIME_MASK
            if offset != self.slave_offset:
                if offset not in self.history:
                    self.env._fail(f"{side}: visible time offset {offset:#x} at edge {edge} is none the "
                                   f"master has had")
                self.slave_offset = offset
                for when, value in self.follow:
                    if value == offset:
                        self.env.log.info("%s follows the master's offset %d cycles later", side, edge - when)
                        if edge - when > FOLLOW_LIMIT:
                            self.env._fail(f"{side} took {edge - when} cycles to follow the master's time")
        self._timers(side, edge, visible)

    def _timers(self, side, edge, visible):
        timers = self.timers[side]
        for when, index in list(self.cancels[side]):
            if edge >= when:
                self.cancels[side].remove((when, index))
                timer = timers.get(index)
                if timer is not None and timer["armed"] < when and (timer["fire"] is None or timer["fire"] >= when):
                    del timers[index]
        for index, timer in timers.items():
            if timer["fire"] is None and edge >= timer["from"] and visible >= timer["target"]:
                timer["fire"] = edge + 2
        pulses = self.tp_event[side].get()
        for index in range(TIMERS):
            timer = timers.get(index)
            fired = pulses >> index & 1
            due = timer is not None and timer["fire"] == edge
            if fired and not due:
                self.env._fail(f"{side}: timer {index} fired at edge {edge}, "
                               f"expected {timer['fire'] if timer else 'none pending'}")
            if due and not fired:
                self.env._fail(f"{side}: timer {index} due at edge {edge} did not fire")
            if fired:
                self.fired[side].append((index, edge))
                del timers[index]


class TimeStep:
    """Runs the time model and the timing port of one die in its die clock."""

    def __init__(self, env, model, side):
        self.model = model
        self.side = side
        dut = env.dut
        self.valid = Sig(getattr(dut, f"{side}_tp_sched_valid"))
        self.ready = Sig(getattr(dut, f"{side}_tp_sched_ready"))
        self.index = Sig(getattr(dut, f"{side}_tp_sched_idx"))
        self.target = Sig(getattr(dut, f"{side}_tp_sched_time"))
        self.queue = []
        self.driving = None

    def step(self, edge, instant):
        if self.driving is not None and self.ready.get():
            index, target = self.driving
            self.model.arm(self.side, index, target, edge + 1)
            self.driving = None
        self.model.step(self.side, edge)
        if self.driving is None and self.queue:
            self.driving = self.queue.pop(0)
            self.index.set(self.driving[0])
            self.target.set(self.driving[1])
        self.valid.set(int(self.driving is not None))

    def idle(self):
        return self.driving is None and not self.queue


async def arm_by_register(env, side, index, target):
    await write_reg(env, side, R_EVT_TIME_LO, target & 0xFFFFFFFF)
    await write_reg(env, side, R_EVT_TIME_HI, target >> 32)
    await write_reg(env, side, R_EVT_CTRL, index | EVT_ARM)


async def set_or_step(env, side, value, control):
    value &= TIME_MASK
    await write_reg(env, side, R_TIME_VALUE_LO, value & 0xFFFFFFFF)
    await write_reg(env, side, R_TIME_VALUE_HI, value >> 32)
    await write_reg(env, side, R_TIME_CTRL, control)


async def at_cycle(env, start, cycle):
    await env.wait_cycles(max(1, start + cycle - env.cycles["a"]))


@cocotb.test()
async def time_step_events(dut):
    quiet_none()
    env = TbEnv(dut, seed=451)
    for side in SIDES:
        env.channel[side].random_skew()
    cocotb.start_soon(watchdog(env, 30000))
    model = DetModel(env, master="a")
    time_model = TimeModel(env, model)
    ports = {side: DetPort(env, side, model, 1_000_000, 4510 + i) for i, side in enumerate(SIDES)}
    stepper = {side: TimeStep(env, time_model, side) for side in SIDES}
    await bring_up(env, model, {side: _Both(ports[side], stepper[side]) for side in SIDES})
    time_model.anchor_edge = round(model.time.t0 / env.period["a"])
    time_model.active = True
    for port in ports.values():
        port.sending = True

    # Let the slave settle on the master's offset, then take the base of the targets
    await env.wait_cycles(600)
    await RisingEdge(env.clock["a"])
    base = time_model.tp_time["a"].get()
    start = env.cycles["a"]

    def at(cycles):
        return base + cycles * INC

    targets = {0: at(300), 1: at(1500), 2: at(600), 3: at(3000), 4: at(1000), 5: at(-100), 6: at(5400)}
    for side in SIDES:
        for index in (0, 2, 5):
            stepper[side].queue.append((index, targets[index]))
        await wait_until(env, stepper[side].idle, 200, f"{side}: timing port arms", poll=4)
        for index in (1, 3, 4, 6):
            await arm_by_register(env, side, index, targets[index])
    cover(env, "event_target_in_past")
    await at_cycle(env, start, 200)
    for side in SIDES:
        await write_reg(env, side, R_EVT_CTRL, 4 | EVT_CANCEL)
    cover(env, "event_cancelled")

    # Forward over timer 1, back below timer 2 after it fired, then a set past timer 3
    await at_cycle(env, start, 800)
    await set_or_step(env, "a", 1000 * INC, TIME_STEP)
    cover(env, "time_step_forward_over_event")
    await at_cycle(env, start, 1400)
    await set_or_step(env, "a", -2000 * INC, TIME_STEP)
    cover(env, "time_step_back_over_fired_event")
    await at_cycle(env, start, 2500)
    await set_or_step(env, "a", at(5000), TIME_SET)
    cover(env, "time_set_over_event")
    await at_cycle(env, start, 3400)

    for port in ports.values():
        port.count = port.sent
    await wait_until(env, lambda: not model.outstanding(), 1000, "all deterministic messages released")
    problems = []
    for side in SIDES:
        pending = await env.read_reg(side, R_EVT_STATUS) & 0xFF
        fired = sorted(time_model.fired[side])
        env.log.info("%s: timers fired %s, EVT_STATUS %#x, still modelled %s", side, fired, pending,
                     sorted(time_model.timers[side]))
        counts = {}
        for index, _ in fired:
            counts[index] = counts.get(index, 0) + 1
        if counts != {0: 1, 1: 1, 2: 1, 3: 1, 5: 1, 6: 1}:
            problems.append(f"{side}: timers fired {counts}, each of 0, 1, 2, 3, 5 and 6 must fire once")
        if pending:
            problems.append(f"{side}: EVT_STATUS reads {pending:#x} with every timer fired or cancelled")
    env.log.info("model: %s", model.summary())
    cover(env, "det_through_time_step")
    log_cover(env)
    if problems:
        env._fail("; ".join(problems))


class _Both:
    def __init__(self, port, stepper):
        self.port = port
        self.stepper = stepper

    def step(self, edge, instant):
        self.stepper.step(edge, instant)
        self.port.step(edge, instant)
