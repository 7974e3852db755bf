"""Link events placed between an AXI request and its data, on either die's lanes."""
import random

import cocotb

from abd_tb_axi import INCR, OKAY, SLVERR, Burst, fill_write
from abd_tb_det import CTRL_RETRAIN, LS_RETRAIN, R_CTRL, read_stats, stat_delta, write_reg
from abd_tb_env import R_STATUS, SIDES, RandomTraffic, TbEnv, backpressure, watchdog
from abd_tb_flit import FlitMonitor
from abd_tb_model import other
from abd_tb_slots import SlotDecoder, flit_content, run_map

STATUS_LINK_UP = 1 << 4
STATUS_TX_WIDTH8 = 1 << 6
STATUS_RX_WIDTH8 = 1 << 7
LS_ACTIVE = 5

# Markers live apart from the random traffic, so their bytes have one writer
MARKER_BASE = 0xC0000
MARKER_STEP = 0x400


class WindowWatch(SlotDecoder):
    """Slot decoder that fires once after the first new flit that leaves a request's data owed.

    ``kind`` "read" fires when an R descriptor still owes data slots after the
    flit, "write" when an AW has been sent and its W data has not all followed.
    """

    def __init__(self):
        super().__init__()
        self.kind = None
        self.on_window = None
        self.monitor = None
        self.new_link = False
        self.new_links = 0
        self.windows = []

    def expect_new_link(self):
        """The next flit numbered 0 opens a new link, and every stream starts again there.

        Call it only once both dies have lost the old link, because flit 0 may
        also follow flit 255 on the old one.
        """
        self.new_link = True
        if self.monitor is not None:
            self.monitor.eager = True

    def flit(self, beat0, beat1, cycle=0):
        header, _ = flit_content(beat0, beat1)
        fields = run_map(header)
        if fields["kind"] == 1 and self.new_link and fields["seq"] == 0:
            self.new_link = False
            self.new_links += 1
            self.restart()
            if self.monitor is not None:
                self.monitor.eager = False
        flits = self.flits
        super().flit(beat0, beat1, cycle)
        if self.flits == flits or self.kind is None:
            return
        owed = self.remaining if self.kind == "read" else self.w_owed()
        if owed:
            self.windows.append((self.kind, fields["seq"], cycle, owed))
            kind, self.kind = self.kind, None
            if self.on_window is not None:
                self.on_window(kind, fields["seq"], owed)

    def w_owed(self):
        owed = sum(data for data, _ in self.bursts)
        if self.burst_left is not None:
            owed += self.burst_left[0]
        return owed


class EagerMonitor(FlitMonitor):
    """Flit monitor that can be told to search every lane order on every beat.

    A full training with a new lane map leaves the plain monitor searching only
    once in 256 beats, so it would miss the first flits of the new link.
    """

    def __init__(self, name):
        super().__init__(name)
        self.eager = False

    def _orders(self):
        if self.eager:
            self.misses = 0
        return super()._orders()


class ReadyHold:
    """``phy_tx_ready`` with the usual single-cycle gaps, held low on request."""

    def __init__(self, gaps):
        self.source = gaps
        self.held = False

    @property
    def gaps(self):
        return self.source.gaps

    def next(self):
        ready = self.source.next()
        return 0 if self.held else ready


def record_reads(env):
    """Keep every beat of every read as the host saw it, for checks the model leaves out."""
    model = env.model
    plain = model.read_beat
    done = []

    def read_beat(host, ident, data, resp, last, cycle):
        queue = model.outstanding[(host.name, False)].get(ident)
        item = queue[0] if queue else None
        plain(host, ident, data, resp, last, cycle)
        if item is not None:
            item.beat_log = getattr(item, "beat_log", []) + [(resp, data)]
            if last:
                done.append(item)

    model.read_beat = read_beat
    return done


def unsettled_requests(env):
    """Requests taken while a link loss is under way may end SLVERR, so mark them as the model allows."""
    model = env.model
    plain = model.issued
    state = {"unsettled": False}

    def issued(host, item):
        if state["unsettled"]:
            item.maybe_error = True
        plain(host, item)

    model.issued = issued
    return state


class Window:
    """Both dies with a window watch on each transmitter and marker requests from one host."""

    def __init__(self, dut, seed, host, max_cycles=400000):
        self.env = env = TbEnv(dut, seed=seed, max_latency=60000)
        self.host = host
        self.far = other(host)
        self.rng = random.Random(seed * 3 + 1)
        self.seed = seed
        self.watch = {}
        self.monitor = {}
        for side in SIDES:
            monitor = EagerMonitor(env.channel[side].name)
            monitor.slots = self.watch[side] = WindowWatch()
            self.watch[side].monitor = monitor
            env.channel[side].monitor = self.monitor[side] = monitor
            env.gaps[side] = ReadyHold(env.gaps[side])
        self.reads = record_reads(env)
        self.link = unsettled_requests(env)
        self.markers = []
        self.next_marker = 0
        self.snapshot = {side: bytes(env.memory[side]) for side in SIDES}
        self.problems = []
        self.background = []
        cocotb.start_soon(watchdog(env, max_cycles))

    async def start(self):
        env = self.env
        await env.start()
        await env.wait_link_up()
        self.before = {side: await read_stats(env, side) for side in SIDES}
        backpressure(env)
        await self.traffic(self.far, 1_000_000)
        host_traffic = await self.traffic(self.host, 1_000_000)
        await env.wait_cycles(2500)
        await self.quiet_host(host_traffic)

    async def traffic(self, side, count):
        generator = RandomTraffic(self.env, side, count, self.seed * 10 + len(self.background), ids=range(8))
        task = cocotb.start_soon(generator.run(limit=48))
        self.background.append((generator, task))
        return generator, task

    async def quiet_host(self, host_traffic):
        """Stop the host's own traffic and let it drain, so every marker is alone in its stream."""
        generator, task = host_traffic
        generator.count = generator.queued
        await task
        host = self.env.hosts[self.host]
        start = self.env.cycles["a"]
        while host.pending():
            if self.env.cycles["a"] - start > 40000:
                self.env._fail(f"{self.host}: {host.pending()} requests still outstanding")
            await self.env.wait_cycles(32)

    def marker(self, write):
        address = MARKER_BASE + MARKER_STEP * self.next_marker
        self.next_marker += 1
        item = Burst(write, 0x40 + self.next_marker % 64, address, 4, 64, INCR)
        if write:
            fill_write(self.rng, item, sparse=0)
        assert self.env.try_queue(self.host, item)
        self.markers.append(item)
        return item

    async def open_window(self, kind, action, tries=6):
        """Send markers until one opens the window, and run ``action`` right there."""
        sender = self.far if kind == "read" else self.host
        watch = self.watch[sender]
        fired = []

        def on_window(kind, seq, owed):
            self.env.log.info("%s window on %s's lanes after flit %d, %d slots owed, cycle %d",
                              kind, sender, seq, owed, self.env.cycles[sender])
            fired.append(seq)
            action(sender)

        watch.on_window = on_window
        for _ in range(tries):
            watch.kind = kind
            item = self.marker(kind == "write")
            start = self.env.cycles["a"]
            while not fired and item.done_cycle is None and self.env.cycles["a"] - start < 20000:
                await self.env.wait_cycles(4)
            if fired:
                return item
            watch.kind = None
        self.env._fail(f"no {kind} window on {sender}'s lanes in {tries} markers")

    async def wait_state(self, side, accept, limit=20000, what="state"):
        env = self.env
        start = env.cycles["a"]
        while True:
            status = await env.read_reg(side, R_STATUS)
            if accept(status):
                return status
            if env.cycles["a"] - start > limit:
                env._fail(f"{side}: {what} not reached in {limit} cycles, STATUS {status:#x}")
            await env.wait_cycles(8)

    async def wait_active(self, limit=30000):
        for side in SIDES:
            await self.wait_state(side, lambda s: s & 0xF == LS_ACTIVE, limit, "ACTIVE")

    async def finish(self, settle=3000):
        env = self.env
        await env.wait_cycles(settle)
        for generator, task in self.background:
            generator.count = generator.queued
        for generator, task in self.background:
            await task
        await env.drain(100000)
        await self.wait_active()
        self.after = {side: await read_stats(env, side) for side in SIDES}
        self.delta = {side: stat_delta(self.before[side], self.after[side]) for side in SIDES}
        for side in SIDES:
            env.log.info("%s statistics: %s", side, self.delta[side])
            env.log.info("%s slots: %s", side, self.watch[side].summary())
            for cycle, old, new in self.monitor[side].reordered:
                env.log.info("%s lane order at word %d: %s after %s", side, cycle, new, old)
        env.log.info(env.summary())

        # Every read ends whole: all beats OKAY with data, or all SLVERR with zero data
        for item in self.reads:
            resps = {resp for resp, _ in item.beat_log}
            if len(resps) != 1:
                self.problems.append(f"{item.describe()} mixes responses {sorted(resps)}")
            elif SLVERR in resps and any(data for _, data in item.beat_log):
                self.problems.append(f"{item.describe()} ends SLVERR with data")
        for side in SIDES:
            for error in self.watch[side].errors[:4]:
                self.problems.append(f"slot stream from {side}: {error}")

    def expect_marker(self, item, resp):
        if item.resp != resp:
            self.problems.append(f"marker {item.describe()} ended with {item.resp}, expected {resp}")

    def expect_untouched(self, item, side):
        """The marker write never reached ``side``'s memory."""
        memory = self.env.far[side].memory
        changed = [hex(a) for a in sorted(item.touched()) if memory[a] != self.snapshot[side][a]]
        if changed:
            self.problems.append(f"{item.describe()} changed {side}'s memory at {changed[:4]}")

    def expect_stats(self, name, values):
        for side, value in values.items():
            if self.delta[side][name] != value:
                self.problems.append(f"{side} STAT {name} rose by {self.delta[side][name]}, expected {value}")

    def done(self):
        if self.problems:
            self.env._fail("; ".join(self.problems))


# Link kept: repair, degrade and retrains

async def link_kept(dut, seed, host, event):
    window = Window(dut, seed, host)
    env = window.env
    lanes = {"read": 5, "write": 9}

    if event == "degrade":
        await env.start()
        await env.wait_link_up()
        for side, pair in (("a", (2, 11)), ("b", (3, 12))):
            for lane in pair:
                env.channel[side].fail_lane(lane, "stuck0")
                await env.wait_cycles(2500)
                await window.wait_active()
        window.before = {side: await read_stats(env, side) for side in SIDES}
        backpressure(env)
        await window.traffic(window.far, 1_000_000)
        host_traffic = await window.traffic(window.host, 1_000_000)
        await env.wait_cycles(2500)
        await window.quiet_host(host_traffic)
    else:
        await window.start()

    ends = []

    def act(kind):
        def action(sender):
            channel = env.channel[sender]
            if event in ("repair", "degrade"):
                channel.fail_lane(lanes[kind], "stuck0")
            elif event == "replay_limit":
                channel.error_rate = 1.0
                ends.append(cocotb.start_soon(end_errors(sender)))
            else:
                env.gaps[sender].held = True
                ends.append(cocotb.start_soon(software_retrain(sender)))
        return action

    async def end_errors(sender):
        await window.wait_state(sender, lambda s: s & 0xF == LS_RETRAIN, 8000, "RETRAIN")
        env.channel[sender].error_rate = 0.0

    async def software_retrain(sender):
        ctrl = await env.read_reg(sender, R_CTRL)
        await write_reg(env, sender, R_CTRL, ctrl | CTRL_RETRAIN)
        await window.wait_state(sender, lambda s: s & 0xF != LS_ACTIVE, 2000, "leave ACTIVE")
        env.gaps[sender].held = False

    items = []
    for kind in ("read", "write"):
        items.append(await window.open_window(kind, act(kind)))
        for end in ends:
            await end
        ends.clear()
        await env.wait_cycles(1500)
        await window.wait_active()
        await env.wait_cycles(1500)

    await window.finish()
    for item in items:
        window.expect_marker(item, OKAY)
    events = {"repair": 2, "degrade": 2, "replay_limit": 2, "software_retrain": 2}[event]
    window.expect_stats("retrain", {side: events for side in SIDES})
    if event in ("repair", "degrade"):
        window.expect_stats("repair", {side: 1 for side in SIDES})
    if event == "replay_limit":
        for side in SIDES:
            if window.delta[side]["timeout"] < 7:
                window.problems.append(f"{side}: {window.delta[side]['timeout']} replay timeouts before "
                                       f"the retrain request")
    if event == "degrade":
        for side in SIDES:
            status = await env.read_reg(side, R_STATUS)
            if status & (STATUS_TX_WIDTH8 | STATUS_RX_WIDTH8) != STATUS_TX_WIDTH8 | STATUS_RX_WIDTH8:
                window.problems.append(f"{side}: STATUS {status:#x} is not at 8 lanes both ways")
    window.done()


@cocotb.test()
async def repair_host_a(dut):
    await link_kept(dut, 611, "a", "repair")


@cocotb.test()
async def repair_host_b(dut):
    await link_kept(dut, 612, "b", "repair")


@cocotb.test()
async def degrade_host_a(dut):
    await link_kept(dut, 621, "a", "degrade")


@cocotb.test()
async def degrade_host_b(dut):
    await link_kept(dut, 622, "b", "degrade")


@cocotb.test()
async def replay_limit_host_a(dut):
    await link_kept(dut, 631, "a", "replay_limit")


@cocotb.test()
async def replay_limit_host_b(dut):
    await link_kept(dut, 632, "b", "replay_limit")


@cocotb.test()
async def software_retrain_host_a(dut):
    await link_kept(dut, 641, "a", "software_retrain")


@cocotb.test()
async def software_retrain_host_b(dut):
    await link_kept(dut, 642, "b", "software_retrain")


# Link lost: one die reset inside the window

async def link_lost(dut, seed, host, kind, reset_sender):
    window = Window(dut, seed, host)
    env = window.env
    await window.start()
    sender = window.far if kind == "read" else window.host
    reset_side = sender if reset_sender else other(sender)
    resets = []

    def action(sender):
        window.link["unsettled"] = True
        env.gaps[sender].held = True
        resets.append(cocotb.start_soon(env.reset_die(reset_side, cycles=24)))

    item = await window.open_window(kind, action)
    await resets[0]
    survivor = other(reset_side)
    if not reset_sender:
        # The sender keeps its next flit back until it has lost the link itself
        await window.wait_state(sender, lambda s: not s & STATUS_LINK_UP, 20000, "link down")
    env.gaps[sender].held = False
    await window.wait_state(survivor, lambda s: not s & STATUS_LINK_UP, 20000, "link down")
    for watch in window.watch.values():
        watch.expect_new_link()
    await env.wait_link_up()
    await env.wait_cycles(500)
    window.link["unsettled"] = False

    # Fresh traffic both ways on the new link
    for side in SIDES:
        await window.traffic(side, 80)
    await window.finish()

    # The slot streams of the new link were parsed from their first flit
    for side in SIDES:
        if window.watch[side].new_links != 1:
            window.problems.append(f"{side}: {window.watch[side].new_links} new links seen in the flit stream")
    if host != reset_side:
        window.expect_marker(item, SLVERR)
    if kind == "write":
        window.expect_untouched(item, window.far)
    window.done()


@cocotb.test()
async def read_reset_responder(dut):
    """b resets after sending an R descriptor to a: a's read ends SLVERR."""
    await link_lost(dut, 651, "a", "read", reset_sender=True)


@cocotb.test()
async def read_reset_requester(dut):
    """b resets while a holds the R data of b's read: a flushes inside the descriptor."""
    await link_lost(dut, 652, "b", "read", reset_sender=False)


@cocotb.test()
async def write_reset_writer(dut):
    """a resets after sending an AW to b: b drops the AW and the partial W data."""
    await link_lost(dut, 653, "a", "write", reset_sender=True)


@cocotb.test()
async def write_reset_receiver(dut):
    """a resets while b holds the W data of its AW: b's write ends SLVERR."""
    await link_lost(dut, 654, "b", "write", reset_sender=False)


# Link lost without a reset: a second lane dies during the repair, so the retrain times out

def link_loss_flush(env):
    """Everything outstanding at either host may now end SLVERR, and its writes may or may not land."""
    model = env.model
    for side in SIDES:
        for write in (False, True):
            for queue in model.outstanding[(side, write)].values():
                for item in queue:
                    item.flushed = True
                    item.allowed = set(item.allowed) | {SLVERR}
                    if write and item.remote:
                        for address in item.touched():
                            model.unknown[other(side)].add(address & model.mask)
        for queue in model.far_queues[side].values():
            for item in queue:
                item.flushed = True


async def retrain_timeout(dut, seed, host):
    window = Window(dut, seed, host)
    env = window.env
    await window.start()
    lanes = {"read": (5, 9), "write": (6, 10)}
    losses = []

    def act(kind):
        first, second = lanes[kind]

        def action(sender):
            window.link["unsettled"] = True
            link_loss_flush(env)
            env.channel[sender].fail_lane(first, "stuck0")
            losses.append(cocotb.start_soon(second_failure(sender, second)))
        return action

    async def second_failure(sender, lane):
        receiver = other(sender)
        await window.wait_state(receiver, lambda s: s & 0xF == LS_RETRAIN, 8000, "RETRAIN")
        env.channel[sender].fail_lane(lane, "stuck0")
        await window.wait_state(receiver, lambda s: not s & STATUS_LINK_UP, 20000, "link down")
        for watch in window.watch.values():
            watch.expect_new_link()

    items = []
    for kind in ("read", "write"):
        items.append(await window.open_window(kind, act(kind)))
        for loss in losses:
            await loss
        losses.clear()
        await env.wait_link_up()
        await env.wait_cycles(500)
        window.link["unsettled"] = False
        await env.wait_cycles(1500)

    await window.finish()
    for item in items:
        window.expect_marker(item, SLVERR)
    window.expect_untouched(items[1], window.far)
    for side in SIDES:
        if window.watch[side].new_links != 2:
            window.problems.append(f"{side}: {window.watch[side].new_links} new links seen in the flit stream")
        if window.delta[side]["train_fail"]:
            window.problems.append(f"{side}: {window.delta[side]['train_fail']} training failures")
    window.done()


@cocotb.test()
async def retrain_timeout_host_a(dut):
    await retrain_timeout(dut, 661, "a")


@cocotb.test()
async def retrain_timeout_host_b(dut):
    await retrain_timeout(dut, 662, "b")
