"""Deterministic messages across link losses: every accepted message released on the far die or counted."""
import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from abd_tb_det import (R_IRQ_STATUS, R_STATUS, DetPort, ModelStep, cover, edge_index, log_cover, quiet_none,
                        set_time_master, start_die_clocks, wait_locked, wait_until, write_reg)
from abd_tb_env import SIDES, RandomTraffic, TbEnv, backpressure, watchdog
from abd_tb_flit import LaneDataFault
from abd_tb_model import other
from tb_det_links import LossyModel, ReadyWatch
from tb_retrain_limit import FAULT_LANE, StreamPort, allow_flush, die_clock, unsettled_requests
from tb_rsp_malformed import FollowCorruptor

R_REPLAY_TIMEOUT = 0x028
R_REPLAY_LIMIT = 0x02C
R_STAT_DET_DROP = 0x244
IRQ_ALL = 0x7FF
IRQ_DET_DROP = 1 << 10
STATUS_LINK_UP = 1 << 4
STATE_MASK = 0xF
LS_ACTIVE = 5

# Retrain limit settings of the retrain limit tests
REPLAY_TIMEOUT = 160
REPLAY_LIMIT = 2
RETRAIN_LIMIT = 3

# The specification gives no bound on how long before a reset the reset die may have released a message
# whose flit the survivor had not seen acknowledged. We allow 100 cycles, several ack round trips at full load.
ACK_WINDOW = 100
# Messages run this long after the last acceptance before the rest count as never released
DRAIN = 700


class LossRun:
    """Both dies under AXI, the four stream classes and the deterministic class at its full rate both ways."""

    def __init__(self, dut, seed, fault_side=None, watchdog_cycles=90000):
        quiet_none()
        self.env = env = TbEnv(dut, seed=seed, max_latency=80000)
        self.seed = seed
        for side in SIDES:
            env.channel[side].set_skew([lane % 3 for lane in range(18)])
        self.fault = None
        if fault_side is not None:
            self.fault = LaneDataFault(env.channel[fault_side].name, FAULT_LANE)
            env.channel[fault_side].monitor = self.fault
        self.axi_state = unsettled_requests(env)
        self.model = LossyModel(env, master="a", lenient=True)
        self.ports = {side: DetPort(env, side, self.model, 1_000_000, seed * 100 + i)
                      for i, side in enumerate(SIDES)}
        self.streams = {side: StreamPort(env, side, seed * 10 + i) for i, side in enumerate(SIDES)}
        for side in SIDES:
            self.streams[side].far = self.streams[other(side)]
        self.ready = {side: ReadyWatch(env, side) for side in SIDES}
        self.generators = []
        self.drops_at_active = {}
        self.problems = []
        self.event_fs = None
        cocotb.start_soon(watchdog(env, watchdog_cycles))

    def check(self, condition, message):
        if not condition:
            self.env.log.error(message)
            self.problems.append(message)

    async def start(self):
        env = self.env
        start_die_clocks(env, {side: [ModelStep(self.model.commit[side]), self.ports[side], self.ready[side]]
                               for side in SIDES})
        await env.start()
        for side in SIDES:
            await write_reg(env, side, R_REPLAY_TIMEOUT, REPLAY_TIMEOUT)
            await write_reg(env, side, R_REPLAY_LIMIT, RETRAIN_LIMIT << 8 | REPLAY_LIMIT)
        await set_time_master(env, "a")
        await env.wait_link_up(poll=16)
        locked = await wait_locked(env)
        env.log.info("time locked on both dies %d cycles after link up", locked)
        await RisingEdge(env.clock["a"])
        self.model.time.take_anchor()
        backpressure(env)
        for side in SIDES:
            cocotb.start_soon(die_clock(env, side, [self.streams[side]]))
            generator = RandomTraffic(env, side, 1_000_000, self.seed * 10 + 5 + len(self.generators),
                                      ids=range(8))
            self.generators.append((generator, cocotb.start_soon(generator.run(limit=48))))
        for side in SIDES:
            await write_reg(env, side, R_IRQ_STATUS, IRQ_ALL)
        for port in self.ports.values():
            port.sending = True
        await env.wait_cycles(2500)
        self.check(all(len(p.accept_edges) > 200 for p in self.ports.values()),
                   f"too few messages before the loss: {[p.sent for p in self.ports.values()]}")

    def loss_ahead(self):
        """Everything in flight may now end as a link loss allows."""
        self.axi_state["unsettled"] = True
        allow_flush(self.env)
        for port in self.streams.values():
            port.allow_loss()
        self.event_fs = get_sim_time("fs")

    async def wait_state(self, side, accept, what, limit):
        env = self.env
        start = env.cycles["a"]
        while True:
            status = await env.read_reg(side, R_STATUS)
            if accept(status):
                return env.cycles["a"]
            if env.cycles["a"] - start > limit:
                env._fail(f"{side}: {what} not reached in {limit} cycles, STATUS {status:#x}")
            await env.wait_cycles(8)

    async def back_up(self):
        """Both dies ACTIVE again, with the counts of the loss taken as each die gets there.

        Every count of a loss is in STAT_DET_DROP 70 cycles after the die leaves SBINIT, long before ACTIVE,
        so these must already equal the counts read at the end.
        """
        env = self.env
        for side in SIDES:
            await self.wait_state(side, lambda s: s & STATE_MASK == LS_ACTIVE, "ACTIVE", 60000)
            self.drops_at_active[side], _ = await read_watched(env, side, R_STAT_DET_DROP)
        locked = await wait_locked(env)
        env.log.info("both dies ACTIVE and locked again, %d cycles after the first saw ACTIVE", locked)
        await env.wait_cycles(500)
        self.axi_state["unsettled"] = False
        for port in self.streams.values():
            port.settle()
        await env.wait_cycles(2500)

    async def finish(self, reset_side=None, reset_fs=None):
        """Stop every source, let everything drain, and hold the counts against the model."""
        env, model = self.env, self.model
        for port in self.ports.values():
            port.count = port.sent
        for generator, _ in self.generators:
            generator.count = generator.queued
        for port in self.streams.values():
            port.sending = False
        await env.wait_cycles(DRAIN)
        for _, task in self.generators:
            await task
        await env.drain(100000)
        await wait_until(env, lambda: not any(p.outstanding() or not p.idle() for p in self.streams.values()),
                         20000, "all stream messages delivered")
        irq = {side: await env.read_reg(side, R_IRQ_STATUS) for side in SIDES}
        env.log.info("model: %s", model.summary())
        for violation in model.violations[:10]:
            env.log.info("violation: %s", violation)
        self.check(not model.violations,
                   f"{len(model.violations)} releases break the rules, first: "
                   f"{model.violations[0] if model.violations else None}")
        for side in SIDES:
            self.check(not self.ready[side].open_unlocked,
                       f"{side}: s_det_ready high with tp_locked low at edges {self.ready[side].open_unlocked[:4]}")

        # Never released: skipped by a later release, or still waiting at the end
        missing = {}
        for receiver in SIDES:
            sender = other(receiver)
            items = list(model.lost[receiver]) + list(model.expected[receiver])
            missing[sender] = items
            accepted = self.ports[sender].sent
            env.log.info("%s to %s: %d accepted, %d released, %d never released (accepted at edges %s), %d late",
                         sender, receiver, accepted, model.released[receiver], len(items),
                         [round(item.accept_fs / env.period[sender]) for item in items][:40], model.late[receiver])
            self.check(model.released[receiver] + len(items) == accepted,
                       f"{sender} to {receiver}: {accepted} accepted, {model.released[receiver]} released and "
                       f"{len(items)} never released do not add up")

        # Counts, read with PSLVERR returned, because a tree without the counter answers with it
        drops = {}
        for side in SIDES:
            drops[side], refused = await read_watched(env, side, R_STAT_DET_DROP)
            if refused:
                drops[side] = None
                self.check(False, f"{side}: STAT_DET_DROP read answered with PSLVERR")
        env.log.info("STAT_DET_DROP %s, IRQ_STATUS %s", drops, {side: hex(value) for side, value in irq.items()})

        for sender in SIDES:
            count = drops[sender]
            if count is None:
                continue
            items = missing[sender]
            if reset_side is None:
                self.check(count == len(items),
                           f"{sender}: STAT_DET_DROP reads {count}, {len(items)} of its messages never released")
            elif sender == reset_side:
                # The reset die forgets what it held, and the new link loses nothing
                period = env.period[sender]
                early = [item for item in items if item.accept_fs < reset_fs - ACK_WINDOW * period
                         or item.accept_fs > reset_fs]
                self.check(count == 0, f"{sender}: STAT_DET_DROP reads {count} after its own reset")
                self.check(not early, f"{sender}: {len(early)} messages never released that were accepted "
                                      f"outside the {ACK_WINDOW} cycles before its reset")
            else:
                # Held on the reset die and lost, or released there and counted here
                held = [item for item in items if item.release_fs > reset_fs and item.accept_fs <= reset_fs]
                both = [record for record in model.records[reset_side]
                        if reset_fs - ACK_WINDOW * env.period[reset_side] <= record[1] <= reset_fs]
                low, high = len(items) - len(held), len(items) + len(both)
                env.log.info("%s: %d never released, of which %d could be held by %s at its reset, %d released "
                             "there just before it", sender, len(items), len(held), reset_side, len(both))
                self.check(low <= count <= high, f"{sender}: STAT_DET_DROP reads {count}, {low} to {high} "
                                                 f"allowed across the reset of {reset_side}")
            early_count = self.drops_at_active.get(sender)
            self.check(early_count == count, f"{sender}: STAT_DET_DROP read {early_count} when the die was ACTIVE "
                                             f"again and {count} at the end")
            flagged = bool(irq[sender] & IRQ_DET_DROP)
            self.check(flagged == bool(count), f"{sender}: IRQ_STATUS {irq[sender]:#x} with STAT_DET_DROP {count}")
        cover(env, "det_loss_counted")
        log_cover(env)
        if self.problems:
            env._fail("; ".join(self.problems[:8]))


async def read_watched(env, side, address):
    """A register read that returns PSLVERR as a flag instead of failing the test."""
    value, refused = await env.apb[side].access(address)
    return value, bool(refused)


async def retrain_limit(dut, seed, giver):
    """A lane of the giver's data damaged until its retrains reach the limit, then healed."""
    run = LossRun(dut, seed, fault_side=giver)
    env = run.env
    await run.start()
    run.loss_ahead()
    run.fault.on = True
    env.log.info("fault on the lanes from %s at cycle %d", giver, env.cycles["a"])
    await run.wait_state(giver, lambda s: not s & STATUS_LINK_UP, "link down", 40000)
    await run.wait_state(other(giver), lambda s: not s & STATUS_LINK_UP, "link down", 20000)
    run.fault.on = False
    env.log.info("link down on both dies by cycle %d", env.cycles["a"])
    await run.back_up()
    await run.finish()


async def malformed(dut, seed, responder):
    """An R descriptor with a follow count one too large from the responder, so the far die drops the link."""
    run = LossRun(dut, seed)
    env = run.env
    await run.start()
    corruptor = FollowCorruptor(env, responder, 1)
    cocotb.start_soon(corruptor.run())
    run.loss_ahead()
    corruptor.armed = True
    await wait_until(env, lambda: corruptor.done is not None, 20000, "a corrupted R descriptor taken", poll=8)
    env.log.info("R descriptor corrupted on %s at cycle %d", responder, corruptor.done[0])
    for side in (other(responder), responder):
        await run.wait_state(side, lambda s: not s & STATUS_LINK_UP, "link down", 20000)
    await run.back_up()
    await run.finish()


async def reset_one(dut, seed, reset_side):
    """One die reset alone, which the other die sees as a link loss."""
    run = LossRun(dut, seed)
    env, model = run.env, run.model
    await run.start()
    run.loss_ahead()
    reset_fs = get_sim_time("fs")
    env.log.info("%s reset alone at edge %d with %d messages outstanding", reset_side, edge_index(env, "a"),
                 model.outstanding())
    await env.reset_die(reset_side, cycles=24)
    run.ports[reset_side].driving = None
    run.streams[reset_side].held = [None] * len(run.streams[reset_side].held)
    await write_reg(env, reset_side, R_REPLAY_TIMEOUT, REPLAY_TIMEOUT)
    await write_reg(env, reset_side, R_REPLAY_LIMIT, RETRAIN_LIMIT << 8 | REPLAY_LIMIT)
    survivor = other(reset_side)
    await run.wait_state(survivor, lambda s: not s & STATUS_LINK_UP, "link down", 20000)

    # The master's base starts from 0 again, so messages accepted from now on need a new anchor
    if reset_side == model.master:
        await RisingEdge(env.clock["a"])
        model.time.take_anchor()
        model.last_release = {}
        await set_time_master(env, "a")
    await run.back_up()
    await run.finish(reset_side, reset_fs)


@cocotb.test()
async def loss_retrain_limit_a(dut):
    await retrain_limit(dut, 601, "a")


@cocotb.test()
async def loss_retrain_limit_b(dut):
    await retrain_limit(dut, 609, "b")


@cocotb.test()
async def loss_malformed_a(dut):
    """b detects the bad descriptor and drops the link, so a goes down on b's SBINIT request."""
    await malformed(dut, 603, "a")


@cocotb.test()
async def loss_malformed_b(dut):
    await malformed(dut, 611, "b")


@cocotb.test()
async def loss_reset_b(dut):
    await reset_one(dut, 605, "b")


@cocotb.test()
async def loss_reset_a(dut):
    await reset_one(dut, 607, "a")
