"""Resets of one die under deterministic traffic, with every valid and ready output checked in each reset cycle."""
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

from abd_tb_axi import Sig
from abd_tb_det import DetModel, DetPort, ModelStep, quiet_none, set_time_master, start_die_clocks, wait_locked
from abd_tb_env import RESET_QUIET, SIDES, TbEnv, watchdog
from abd_tb_model import other

QUIET = RESET_QUIET + ("m_det_late",)
RESET_CYCLES = 4
CALIBRATION = 3


class Receiver(DetPort):
    """Deterministic port that sends at the full rate and records its releases without judging them.

    A reset loses messages on both dies, so the releases are checked only as an
    ordered subsequence of what the far die sent.
    """

    def __init__(self, env, side, model, count, seed):
        super().__init__(env, side, model, count, seed)
        self.accepted = []
        self.released = []

    def step(self, edge, instant):
        if self.driving is not None and self.s_ready.get():
            self.model.accept(self.side, self.driving, edge, instant)
            self.accepted.append(self.driving)
            self.accept_edges.append(edge)
            self.driving = None
        if self.m_valid.get():
            self.released.append((edge, self.m_data.get(), self.m_late.get()))
        if self.sending and self.driving is None:
            self.driving = self.rng.getrandbits(128)
            self.s_data.set(self.driving)
        self.s_valid.set(int(self.driving is not None))


def edge_now(env, side):
    return round(get_sim_time("fs") / env.period[side])


def release_edge(env, side, item):
    """Edge at which the model expects the release on ``side``."""
    return -(-item.release_fs // env.period[side])


async def until_edge(env, side, edge):
    while edge_now(env, side) < edge:
        await RisingEdge(env.clock[side])


async def quiet_reset(env, side, quiet, cycles=RESET_CYCLES):
    """Reset one die from the current rising edge and return the outputs seen high in each reset cycle."""
    env.reset_count[side] += 1
    env.model.flush(side, env.hosts, env.hosts[other(side)].cycle + 20000)
    clock = env.clock[side]
    env.reset_n[side].value = 0
    env.in_reset[side] = True
    loud = []
    for cycle in range(cycles):
        await FallingEdge(clock)
        high = [signal.handle._name for signal in quiet if signal.get()]
        if high:
            loud.append((cycle, high))
        await RisingEdge(clock)
    env.reset_n[side].value = 1
    env.in_reset[side] = False
    return loud


async def relink(env, model):
    await env.wait_link_up()
    await set_time_master(env, model.master)
    await wait_locked(env)
    model.last_release.clear()


def held_target(env, model, receiver, low, high):
    """A message of the far die already on its way whose release edge lies ``low`` to ``high`` edges ahead."""
    now = edge_now(env, receiver)
    for item in model.expected[receiver]:
        edge = release_edge(env, receiver, item)
        if now + low <= edge <= now + high:
            return item, edge
    return None, None


def check_order(name, sent, released):
    """Releases must be messages that were sent, each once and in order."""
    head = 0
    for edge, data, _ in released:
        try:
            head = sent.index(data, head) + 1
        except ValueError:
            return f"{name}: message released at edge {edge} was never sent, or is repeated or out of order"
    return None


async def setup(dut, seed):
    quiet_none()
    env = TbEnv(dut, seed=seed, max_latency=60000)
    model = DetModel(env, master="a")
    ports = {side: Receiver(env, side, model, 1 << 30, seed * 10 + i) for i, side in enumerate(SIDES)}
    start_die_clocks(env, {side: [ModelStep(model.commit[side]), ports[side]] for side in SIDES})
    await env.start()
    await set_time_master(env, model.master)
    await env.wait_link_up()
    await wait_locked(env)
    await RisingEdge(env.clock[model.master])
    model.time.take_anchor()
    quiet = {side: [Sig(getattr(dut, f"{side}_{name}")) for name in QUIET] for side in SIDES}
    return env, model, ports, quiet


async def find_offset(env, model, receiver):
    """Falling edges after the model's release edge at which m_det_valid shows each message."""
    valid = Sig(getattr(env.dut, f"{receiver}_m_det_valid"))
    data = Sig(getattr(env.dut, f"{receiver}_m_det_data"))
    offsets = []
    while len(offsets) < CALIBRATION:
        item, edge = held_target(env, model, receiver, 10, 60)
        if item is None:
            await env.wait_cycles(8, receiver)
            continue
        seen = None
        while edge_now(env, receiver) < edge + 4:
            await FallingEdge(env.clock[receiver])
            if valid.get() and data.get() == item.data:
                seen = int(get_sim_time("fs") // env.period[receiver])
        if seen is None:
            env._fail(f"{receiver}: message due at edge {edge} not seen within 4 cycles of it")
        offsets.append(seen - edge)
    if len(set(offsets)) != 1:
        env._fail(f"{receiver}: releases fall at {offsets} cycles from the model's edge, no single cycle to aim at")
    return offsets[0]


@cocotb.test()
async def reset_on_release(dut):
    """Die b reset for 4 cycles starting in the cycle in which a held message from a is due."""
    env, model, ports, quiet = await setup(dut, 741)
    cocotb.start_soon(watchdog(env, 400000))
    ports["a"].sending = True
    offset = await find_offset(env, model, "b")
    env.log.info("b releases a message in the cycle that starts %d edges after the model's release edge", offset)

    problems = []
    for attempt in range(4):
        await env.wait_cycles(300 + 40 * attempt, "b")
        item, edge = held_target(env, model, "b", 10, 40)
        if item is None:
            env._fail("b: no message of a held for release")
        await until_edge(env, "b", edge + offset)
        loud = await quiet_reset(env, "b", quiet["b"])
        env.log.info("b reset in the cycle from edge %d, where a message accepted at edge %d is due: high %s",
                     edge + offset, item.accepted, loud)
        if loud:
            problems.append(f"b: reset in the release cycle of a held message (attempt {attempt}): "
                            + ", ".join(f"{names} in reset cycle {cycle}" for cycle, names in loud))
        model.expected["b"].clear()
        await relink(env, model)
        released = len(ports["b"].released)
        await env.wait_cycles(400, "b")
        if len(ports["b"].released) == released:
            problems.append(f"b: nothing released on the new link after reset {attempt}")
    problem = check_order("a to b", ports["a"].accepted, ports["b"].released)
    if problem:
        problems.append(problem)
    env.log.info("a sent %d messages, b released %d", len(ports["a"].accepted), len(ports["b"].released))
    if problems:
        env._fail("; ".join(problems[:6]))


@cocotb.test()
async def reset_mid_traffic(dut):
    """Resets of either die at random points while both send deterministic messages at the full rate."""
    env, model, ports, quiet = await setup(dut, 743)
    cocotb.start_soon(watchdog(env, 400000))
    rng = random.Random(743)
    for port in ports.values():
        port.sending = True

    problems = []
    for side in ("b", "a", "b", "a", "b"):
        await env.wait_cycles(rng.randint(200, 1500), side)
        await RisingEdge(env.clock[side])
        length = rng.randint(1, 8)
        loud = await quiet_reset(env, side, quiet[side], length)
        env.log.info("%s reset for %d cycles at edge %d: high %s", side, length, edge_now(env, side), loud)
        if loud:
            problems.append(f"{side}: reset of {length} cycles: "
                            + ", ".join(f"{names} in reset cycle {cycle}" for cycle, names in loud))
        for receiver in SIDES:
            model.expected[receiver].clear()
        await relink(env, model)
        await env.wait_cycles(400)
    for side in SIDES:
        problem = check_order(f"{side} to {other(side)}", ports[side].accepted, ports[other(side)].released)
        if problem:
            problems.append(problem)
        env.log.info("%s sent %d messages, %s released %d", side, len(ports[side].accepted), other(side),
                     len(ports[other(side)].released))
    if problems:
        env._fail("; ".join(problems[:6]))
