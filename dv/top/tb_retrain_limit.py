"""Retrains that make no progress against a damaged lane, until the link is taken down."""
import random

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

import abd_tb_env
from abd_tb_axi import OKAY, SLVERR, Sig
from abd_tb_det import CTRL_RETRAIN, CTRL_TIME_MASTER, R_CTRL, STATS, read_stats, stat_delta, write_reg
from abd_tb_env import R_STATUS, SIDES, RandomTraffic, TbEnv, backpressure, watchdog
from abd_tb_flit import LaneDataFault
from abd_tb_model import other

R_REPLAY_TIMEOUT = 0x028
R_REPLAY_LIMIT = 0x02C
R_LANE_FAIL_LIMIT = 0x03C
R_IRQ_STATUS = 0x040
R_STAT_RETRAIN_DROP = 0x23C
R_STAT_LINK_FAIL = 0x240
IRQ_LINK_UP = 1 << 0
IRQ_LINK_LOST = 1 << 1
IRQ_RETRAIN = 1 << 3
IRQ_NO_PROGRESS = 1 << 9
IRQ_ALL = 0x3FF
STATUS_LINK_UP = 1 << 4
STATE_MASK = 0xF
LS_ACTIVE = 5

RETRAIN_LIMIT = 3
REPLAY_TIMEOUT = 160
REPLAY_LIMIT = 2
FAULT_LANE = 6

STREAMS = 4
STREAM_BITS = 512
STREAM_MASK = (1 << STREAM_BITS) - 1


def quiet_except(*names):
    abd_tb_env.LATER_QUIET = tuple(name for name in ("m_stream_valid", "m_det_valid", "tp_event")
                                   if name not in names)


def unsettled_requests(env):
    """Requests taken while a link loss is under way may end SLVERR at once, as the model then allows."""
    model = env.model
    plain = model.issued
    state = {"unsettled": False}

    def issued(host, item):
        if state["unsettled"]:
            item.maybe_error = True
        plain(host, item)
        if item.maybe_error:
            item.window = (item.issue_cycle + 1, item.window[1])

    model.issued = issued
    return state


def outstanding_items(env):
    return [item for queues in env.model.outstanding.values() for queue in queues.values() for item in queue]


def allow_flush(env):
    """Everything outstanding may now end SLVERR, and its writes may or may not land."""
    model = env.model
    for item in outstanding_items(env):
        item.flushed = True
        item.allowed = set(item.allowed) | {SLVERR}
        item.window = (item.issue_cycle + 1, item.window[1])
        if item.write and item.remote:
            for address in item.touched():
                model.unknown[other(item.host)].add(address & model.mask)
    for side in SIDES:
        for queue in model.far_queues[side].values():
            for item in queue:
                item.flushed = True


class StreamPort:
    """Four stream classes of one die, sending at random and taking at random.

    Each link loss lets one contiguous run per class go missing, made only of
    messages the far die had taken before the new link settled. Everything
    else must arrive once and in order.
    """

    def __init__(self, env, side, seed, valid_chance=0.3, ready_chance=0.7):
        dut = env.dut
        self.env = env
        self.side = side
        self.rng = random.Random(seed)
        self.valid_chance = valid_chance
        self.ready_chance = ready_chance
        self.s_valid = Sig(getattr(dut, f"{side}_s_stream_valid"))
        self.s_ready = Sig(getattr(dut, f"{side}_s_stream_ready"))
        self.s_data = Sig(getattr(dut, f"{side}_s_stream_data"))
        self.m_valid = Sig(getattr(dut, f"{side}_m_stream_valid"))
        self.m_ready = Sig(getattr(dut, f"{side}_m_stream_ready"))
        self.m_data = Sig(getattr(dut, f"{side}_m_stream_data"))
        self.sending = True
        self.driving = [None] * STREAMS
        self.ready = 0
        self.held = [None] * STREAMS
        self.expected = [[] for _ in range(STREAMS)]
        self.index = [{} for _ in range(STREAMS)]
        self.heads = [0] * STREAMS
        self.received = [0] * STREAMS
        self.gaps_left = [0] * STREAMS
        self.lossy_until = [0] * STREAMS
        self.gaps = []
        self.far = None

    def allow_loss(self):
        for c in range(STREAMS):
            self.gaps_left[c] += 1
            self.lossy_until[c] = None

    def settle(self):
        for c in range(STREAMS):
            self.lossy_until[c] = len(self.expected[c])

    def outstanding(self):
        return sum(len(queue) - head for queue, head in zip(self.expected, self.heads))

    def idle(self):
        return not any(d is not None for d in self.driving)

    def step(self, cycle):
        rng = self.rng

        # Slave side handshakes
        ready = self.s_ready.get()
        for c in range(STREAMS):
            if self.driving[c] is not None and ready >> c & 1:
                far = self.far
                far.index[c][self.driving[c]] = len(far.expected[c])
                far.expected[c].append(self.driving[c])
                self.driving[c] = None

        # Master side handshakes, a raised valid must hold its data
        valid = self.m_valid.get()
        data = self.m_data.get() if valid else 0
        for c in range(STREAMS):
            if not valid >> c & 1:
                if self.held[c] is not None:
                    self.env._fail(f"{self.side}: class {c} valid dropped before ready, cycle {cycle}")
                continue
            message = (data >> (STREAM_BITS * c)) & STREAM_MASK
            if self.held[c] is not None and self.held[c] != message:
                self.env._fail(f"{self.side}: class {c} data changed while held, cycle {cycle}")
            if self.ready >> c & 1:
                self.held[c] = None
                self._deliver(c, message, cycle)
            else:
                self.held[c] = message

        # Next cycle
        changed = False
        for c in range(STREAMS):
            if self.driving[c] is None and self.sending and rng.random() < self.valid_chance:
                self.driving[c] = rng.getrandbits(STREAM_BITS)
                changed = True
        if changed:
            self.s_data.set(sum(d << (STREAM_BITS * c) for c, d in enumerate(self.driving) if d is not None))
        self.s_valid.set(sum(1 << c for c in range(STREAMS) if self.driving[c] is not None))
        self.ready = sum(1 << c for c in range(STREAMS) if rng.random() < self.ready_chance)
        self.m_ready.set(self.ready)

    def _deliver(self, c, message, cycle):
        head = self.heads[c]
        position = self.index[c].get(message)
        if position is None:
            self.env._fail(f"{self.side}: class {c} delivered a message that was never sent, cycle {cycle}")
        if position != head:
            limit = self.lossy_until[c]
            if position < head:
                self.env._fail(f"{self.side}: class {c} message {position} delivered again or out of order "
                               f"after {head}, cycle {cycle}")
            if self.gaps_left[c] <= 0 or (limit is not None and position > limit):
                self.env._fail(f"{self.side}: class {c} messages {head} to {position - 1} missing, "
                               f"cycle {cycle}")
            self.gaps_left[c] -= 1
            self.gaps.append((c, head, position - head, cycle))
        self.heads[c] = position + 1
        self.received[c] += 1


async def die_clock(env, side, ports):
    clock = env.clock[side]
    period = env.period[side]
    while True:
        await RisingEdge(clock)
        if env.in_reset[side]:
            continue
        cycle = round(get_sim_time("fs") / period)
        for port in ports:
            port.step(cycle)


async def read_all_stats(env, side, link_fail=True):
    """Statistics with STAT_LINK_FAIL, which reads as its reset value until a link has been lost.

    A tree without the register answers PSLVERR, which ends the test at once,
    so it is read only after a loss and such a tree fails on the hang instead.
    """
    stats = await read_stats(env, side)
    stats["retrain_drop"] = await env.read_reg(side, R_STAT_RETRAIN_DROP)
    stats["link_fail"] = await env.read_reg(side, R_STAT_LINK_FAIL) if link_fail else 0
    return stats


class RetrainLimit:
    """Both dies under AXI and stream traffic, with a data fault on the lanes of one transmitter."""

    def __init__(self, dut, seed, giver, max_cycles, every_flit=False, replay_limit=REPLAY_LIMIT,
                 retrain_limit=RETRAIN_LIMIT, software_retrain=None, lane_failure=None):
        quiet_except("m_stream_valid")
        self.env = env = TbEnv(dut, seed=seed, max_latency=60000)
        self.seed = seed
        self.giver = giver
        self.receiver = other(giver)
        self.every_flit = every_flit
        self.replay_limit = replay_limit
        self.retrain_limit = retrain_limit
        self.software_retrain = software_retrain
        self.lane_failure = lane_failure
        self.lane_failed = False
        self.fault = LaneDataFault(env.channel[giver].name, FAULT_LANE, every_flit=every_flit)
        env.channel[giver].monitor = self.fault
        self.link = unsettled_requests(env)
        self.streams = {side: StreamPort(env, side, seed * 10 + i) for i, side in enumerate(SIDES)}
        for side in SIDES:
            self.streams[side].far = self.streams[other(side)]
        self.background = []
        self.software_writes = 0
        self.active_since = None
        self.asked = False
        self.problems = []
        self.losses = []
        cocotb.start_soon(watchdog(env, max_cycles))

    def check(self, condition, message):
        if not condition:
            self.env.log.error(message)
            self.problems.append(message)

    async def start(self):
        env = self.env
        await env.start()
        for side in SIDES:
            await write_reg(env, side, R_REPLAY_TIMEOUT, REPLAY_TIMEOUT)
            await write_reg(env, side, R_REPLAY_LIMIT, self.retrain_limit << 8 | self.replay_limit)
            # Only the giver's receiver must see the lane die quickly, within one round
            if self.lane_failure is not None and side == self.giver:
                await write_reg(env, side, R_LANE_FAIL_LIMIT, 1)
        up = await env.wait_link_up()
        env.log.info("link up %d cycles after reset", up)
        backpressure(env)
        for side in SIDES:
            cocotb.start_soon(die_clock(env, side, [self.streams[side]]))
            generator = RandomTraffic(env, side, 1_000_000, self.seed * 10 + 5 + len(self.background),
                                      ids=range(8))
            self.background.append((generator, cocotb.start_soon(generator.run(limit=48))))
        await env.wait_cycles(3000)
        self.check(all(env.model.delivered[side] > 20 for side in SIDES),
                   f"too little traffic before the fault: {env.model.delivered}")

    async def wait_status(self, side, accept, what, limit=None, report=None, each=None):
        """Poll STATUS until it is accepted, with no limit of our own unless one is given."""
        env = self.env
        start = last = env.cycles["a"]
        while True:
            status = await env.read_reg(side, R_STATUS)
            if accept(status):
                return status
            if each is not None:
                await each(status)
            if limit is not None and env.cycles["a"] - start > limit:
                env._fail(f"{side}: {what} not reached in {limit} cycles, STATUS {status:#x}")
            if report is not None and env.cycles["a"] - last >= report:
                last = env.cycles["a"]
                retrains = await env.read_reg(side, STATS["retrain"])
                env.log.info("%s: %s not reached after %d cycles, STATUS %#x, STAT_RETRAIN %d", side, what,
                             last - start, status, retrains)
            await env.wait_cycles(8)

    async def link_loss(self, cure):
        """Fault on, until the giver's sender takes the link down and both dies train again.

        A fault left on from the last loss is already at work when the link comes
        back, so counts then start from what the dies read at that point.
        """
        env = self.env
        giver, receiver = self.giver, self.receiver
        if not self.fault.on:
            self.before = {side: await read_all_stats(env, side, link_fail=bool(self.losses))
                           for side in SIDES}
            for side in SIDES:
                await write_reg(env, side, R_IRQ_STATUS, IRQ_ALL)
            self.link["unsettled"] = True
            allow_flush(env)
            self.fault.on = True
        before = self.before
        for port in self.streams.values():
            port.allow_loss()
        start = env.cycles["a"]
        env.log.info("fault on %s's lane %d from cycle %d", giver, FAULT_LANE, start)

        # Bounded only by the watchdog, because a design without the limit retrains for ever
        each = None
        if self.software_retrain is not None:
            each = self.retrain_often
        elif self.lane_failure is not None:
            each = self.fail_lane_late
        await self.wait_status(giver, lambda s: not s & STATUS_LINK_UP, "link down", report=5000, each=each)
        down = env.cycles["a"]
        down_host = {side: env.hosts[side].cycle for side in SIDES}
        down_stats = await read_all_stats(env, giver)
        await self.wait_status(receiver, lambda s: not s & STATUS_LINK_UP, "link down", limit=20000)
        across = outstanding_items(env)
        env.log.info("%s's link down %d cycles after the fault, %d requests outstanding", giver,
                     down - start, len(across))
        if cure:
            self.fault.on = False
            for channel in env.channel.values():
                channel.heal_lanes()

        # Both dies train from SBINIT, so both see the link come up again
        await self.wait_status(giver, lambda s: s & STATE_MASK == LS_ACTIVE, "ACTIVE", limit=60000)
        await self.wait_status(receiver, lambda s: s & STATE_MASK == LS_ACTIVE, "ACTIVE", limit=60000)
        up = env.cycles["a"]
        after = {receiver: await read_all_stats(env, receiver), giver: await read_all_stats(env, giver)}
        irq = {side: await env.read_reg(side, R_IRQ_STATUS) for side in SIDES}
        for side in SIDES:
            await write_reg(env, side, R_IRQ_STATUS, IRQ_ALL)
        self.before = {giver: down_stats, receiver: after[receiver]}

        # Every request outstanding across the loss ends
        while any(item.done_cycle is None for item in across):
            await env.wait_cycles(16)
        ended = max((item.done_cycle - down_host[item.host] for item in across), default=0)
        answers = {OKAY: 0, SLVERR: 0}
        for item in across:
            answers[item.resp] = answers.get(item.resp, 0) + 1
        env.log.info("link up again %d cycles after the loss, the %d requests across it ended by %d cycles "
                     "after it (%d OKAY, %d SLVERR)", up - down, len(across), ended,
                     answers[OKAY], answers[SLVERR])

        loss = len(self.losses) + 1
        where = f"loss {loss}"
        rounds = stat_delta(before[giver], down_stats)
        delta = {side: stat_delta(before[side], after[side]) for side in SIDES}
        for side in SIDES:
            env.log.info("%s, %s statistics: %s, IRQ_STATUS %#x", where, side, delta[side], irq[side])
        env.log.info("%s, %s statistics at the loss: %s", where, giver, rounds)
        self.losses.append((down - start, up - down, ended, answers))

        wanted = IRQ_LINK_LOST | IRQ_LINK_UP | (IRQ_RETRAIN if self.retrain_limit else 0)
        for side in SIDES:
            self.check(irq[side] & wanted == wanted,
                       f"{where}: {side} IRQ_STATUS {irq[side]:#x} lacks link lost, link up or retrain")
        if self.every_flit:
            self.check_both_counted(where, delta, irq)
        else:
            self.check_one_sender(where, rounds, delta, irq)
        self.check(self.fault.hits > 0, f"{where}: the fault never hit a flit")

    async def retrain_often(self, status):
        """Ask the giver for a retrain some cycles into every ACTIVE, from the loop that polls its STATUS.

        The APB master takes one caller at a time, so this runs inside that loop.
        """
        env = self.env
        now = env.cycles["a"]
        if status & STATE_MASK != LS_ACTIVE:
            self.active_since = None
            return
        if self.active_since is None:
            self.active_since = now
            self.asked = False
        if not self.asked and now - self.active_since >= self.software_retrain:
            ctrl = await env.read_reg(self.giver, R_CTRL)
            await write_reg(env, self.giver, R_CTRL, ctrl & CTRL_TIME_MASTER | CTRL_RETRAIN)
            self.asked = True
            self.software_writes += 1

    async def fail_lane_late(self, status):
        """Kill a lane into the giver once its retrains have raised the no-progress level.

        The lane must fail in ACTIVE, because a mapped lane that dies during a
        retrain keeps the retrain from aligning.
        """
        env = self.env
        if self.lane_failed or status & STATE_MASK != LS_ACTIVE:
            return
        retrains = await env.read_reg(self.giver, STATS["retrain"]) - self.before[self.giver]["retrain"]
        if retrains < self.retrain_limit:
            return
        env.log.info("lane %d into %s stuck at cycle %d", self.lane_failure, self.giver, env.cycles["a"])
        env.channel[self.receiver].fail_lane(self.lane_failure, "stuck0")
        self.lane_failed = True

    def check_one_sender(self, where, rounds, delta, irq):
        """Only the giver's sender is stuck, so it alone takes the link down."""
        giver, receiver = self.giver, self.receiver
        repairs = int(self.lane_failure is not None)
        retrains = self.retrain_limit + repairs
        self.check(rounds["retrain"] == retrains and rounds["link_fail"] == 1 and rounds["repair"] == repairs,
                   f"{where}: {giver} counted {rounds['retrain']} retrains, {rounds['repair']} repairs and "
                   f"{rounds['link_fail']} link failures when its link went down, expected {retrains}, "
                   f"{repairs} and 1")
        if self.software_retrain is None and not repairs:
            replays = (self.retrain_limit + 1) * (self.replay_limit + 1)
            self.check(rounds["replay"] == replays,
                       f"{where}: {giver} started {rounds['replay']} replays before the loss, "
                       f"expected {replays}")
        # A software request turned into the loss counts as refused
        refused = int(self.software_retrain is not None)
        self.check(delta[giver]["retrain_drop"] == refused and delta[receiver]["retrain_drop"] == 0,
                   f"{where}: {giver} counted {delta[giver]['retrain_drop']} refused retrain requests and "
                   f"{receiver} {delta[receiver]['retrain_drop']}, expected {refused} and 0")
        self.check(delta[giver]["link_fail"] == 1 and delta[giver]["retrain"] == retrains
                   and delta[giver]["train_fail"] == 0,
                   f"{where}: {giver} counted {delta[giver]['link_fail']} link failures, "
                   f"{delta[giver]['retrain']} retrains, {delta[giver]['train_fail']} training failures")
        extra = delta[receiver]["train_fail"]
        self.check(delta[receiver]["link_fail"] == 0 and extra <= 1 and delta[receiver]["repair"] == 0
                   and delta[receiver]["retrain"] == retrains + extra,
                   f"{where}: {receiver} counted {delta[receiver]['link_fail']} link failures, "
                   f"{delta[receiver]['retrain']} retrains, {extra} training failures")
        self.check(irq[giver] & IRQ_NO_PROGRESS and not irq[receiver] & IRQ_NO_PROGRESS,
                   f"{where}: no-progress interrupt {giver} {irq[giver]:#x}, {receiver} {irq[receiver]:#x}, "
                   f"expected on {giver} alone")

    def check_both_counted(self, where, delta, irq):
        """No ack crosses the bad direction either, so both dies count every retrain.

        The first retrain cause of either die after the third retrain takes the
        link down, and the other die follows on the SBINIT request unless its own
        cause came in the same frame.
        """
        failures = 0
        for side in SIDES:
            extra = delta[side]["train_fail"]
            failures += delta[side]["link_fail"]
            self.check(delta[side]["link_fail"] <= 1 and extra <= 1
                       and delta[side]["retrain"] == self.retrain_limit + extra,
                       f"{where}: {side} counted {delta[side]['link_fail']} link failures, "
                       f"{delta[side]['retrain']} retrains, {extra} training failures")
            self.check(bool(irq[side] & IRQ_NO_PROGRESS) == bool(delta[side]["link_fail"]),
                       f"{where}: {side} IRQ_STATUS {irq[side]:#x} with {delta[side]['link_fail']} "
                       f"link failures")
        self.check(failures >= 1, f"{where}: the link went down with no link failure counted")

    async def settle(self):
        """Let the new link run clean, then hold it to the strict checks."""
        env = self.env
        await env.wait_cycles(500)
        self.link["unsettled"] = False
        for port in self.streams.values():
            port.settle()
        self.clean = {side: await read_all_stats(env, side) for side in SIDES}
        self.delivered = dict(env.model.delivered)
        self.received = {side: list(port.received) for side, port in self.streams.items()}

    async def finish(self, run=6000):
        env = self.env
        await env.wait_cycles(run)
        for generator, _ in self.background:
            generator.count = generator.queued
        for port in self.streams.values():
            port.sending = False
        for _, task in self.background:
            await task
        await env.drain(100000)
        start = env.cycles["a"]
        while any(port.outstanding() or not port.idle() for port in self.streams.values()):
            if env.cycles["a"] - start > 20000:
                env._fail(f"stream messages outstanding: "
                          f"{ {side: port.outstanding() for side, port in self.streams.items()} }")
            await env.wait_cycles(32)
        end = {side: await read_all_stats(env, side) for side in SIDES}
        for side in SIDES:
            delta = stat_delta(self.clean[side], end[side])
            env.log.info("%s statistics on the clean link: %s", side, delta)
            for name in ("retrain", "link_fail", "train_fail", "crc_err"):
                self.check(delta[name] == 0, f"{side}: STAT {name} rose by {delta[name]} on the clean link")
            port = self.streams[side]
            new = [now - then for now, then in zip(port.received, self.received[side])]
            env.log.info("%s stream messages received per class: %s, %s on the clean link, gaps %s",
                         side, port.received, new, port.gaps)
            self.check(all(n > 50 for n in new), f"{side}: too few stream messages on the clean link: {new}")
            served = env.model.delivered[side] - self.delivered[side]
            self.check(served > 50, f"{side}: only {served} AXI responses on the clean link")
        env.log.info("losses (cycles fault to loss, loss to link up, loss to last request ended, "
                     "answers): %s", self.losses)
        env.log.info("%s; fault hit %d flit halves", env.summary(), self.fault.hits)
        if self.problems:
            env._fail("; ".join(self.problems))


async def cured(dut, seed, giver):
    test = RetrainLimit(dut, seed, giver, max_cycles=60000)
    await test.start()
    await test.link_loss(cure=True)
    await test.settle()
    await test.finish()


async def persistent(dut, seed, giver, losses=2):
    test = RetrainLimit(dut, seed, giver, max_cycles=90000)
    await test.start()
    for loss in range(losses):
        await test.link_loss(cure=loss == losses - 1)
    await test.settle()
    await test.finish()


async def whole_lane(dut, seed, giver):
    test = RetrainLimit(dut, seed, giver, max_cycles=60000, every_flit=True)
    await test.start()
    await test.link_loss(cure=True)
    await test.settle()
    await test.finish()


async def software_retrains(dut, seed, giver):
    test = RetrainLimit(dut, seed, giver, max_cycles=60000, replay_limit=8, software_retrain=300)
    await test.start()
    await test.link_loss(cure=True)
    test.env.log.info("%d software retrain requests on %s", test.software_writes, giver)
    test.check(test.software_writes == RETRAIN_LIMIT + 1,
               f"{test.software_writes} software retrain requests, expected {RETRAIN_LIMIT + 1}")
    await test.settle()
    await test.finish()


async def cured_with(dut, seed, giver, **options):
    test = RetrainLimit(dut, seed, giver, max_cycles=60000, **options)
    await test.start()
    await test.link_loss(cure=True)
    await test.settle()
    await test.finish()


@cocotb.test()
async def cured_a(dut):
    """a's lane damages every sequenced flit until a's sender takes the link down, then heals."""
    await cured(dut, 711, "a")


@cocotb.test()
async def persistent_b(dut):
    """b's lane stays bad through a full training, so b takes the link down twice."""
    await persistent(dut, 712, "b")


@cocotb.test()
async def whole_lane_a(dut):
    """a's lane damages every flit, null flits too, so b's sender gets no ack either."""
    await whole_lane(dut, 713, "a")


@cocotb.test()
async def software_retrain_b(dut):
    """b's lane is bad and software on b asks for a retrain before every replay limit is reached."""
    await software_retrains(dut, 714, "b")


@cocotb.test()
async def limit_zero_a(dut):
    """With REPLAY_LIMIT[11:8] at 0 the first replay-limit request takes the link down."""
    await cured_with(dut, 715, "a", retrain_limit=0)


@cocotb.test()
async def repair_no_progress_b(dut):
    """A lane into b fails after b's third retrain: b still repairs, and its next request loses the link."""
    await cured_with(dut, 716, "b", replay_limit=8, lane_failure=9)
