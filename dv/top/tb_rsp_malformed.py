"""An R descriptor with a wrong follow count from the far die: reads end SLVERR, never OKAY with foreign data,
and the link goes down and trains again."""
import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from abd_tb_axi import OKAY, SLVERR, beat_lanes
from abd_tb_cover import cover
from abd_tb_det import quiet_none, write_reg
from abd_tb_env import SIDES, RandomTraffic, TbEnv, backpressure, watchdog
from abd_tb_model import other

R_IRQ_STATUS = 0x040
R_STATUS = 0x008
STATUS_LINK_UP = 1 << 4
IRQ_LINK_UP = 1 << 0
IRQ_LINK_LOST = 1 << 1
R_STAT_RSP_ERR = 0x234
IRQ_RSP_ERR = 1 << 8
SLOT_BITS = 128
SLOT_MASK = (1 << SLOT_BITS) - 1
SLOT_RDESC = 4
FOLLOW_SHIFT = 116
FOLLOW_MASK = 0x3F
BUS_BYTES = 64


class FollowCorruptor:
    """Changes the follow count of one R descriptor on the packer port of a die, until the packer takes it.

    The offer holds until taken and shifts down by the take, so the forced value
    follows the descriptor from cycle to cycle.
    """

    def __init__(self, env, side, change):
        packer = getattr(env.dut, f"u_die_{side}").u_packer
        self.env = env
        self.side = side
        self.change = change
        self.slots = packer.am_rsp_slots
        self.count = packer.am_rsp_count
        self.rdata = packer.am_rsp_rdata
        self.take = packer.pk_rsp_take
        self.armed = False
        self.done = None
        self.on_done = None

    def _find(self, slots, count, rdata):
        for index in range(count):
            if (rdata >> index) & 1:
                continue
            slot = (slots >> (SLOT_BITS * index)) & SLOT_MASK
            follow = (slot >> FOLLOW_SHIFT) & FOLLOW_MASK
            if slot & 0xF == SLOT_RDESC and 2 <= follow <= 58:
                return index, slot
        return None

    async def run(self):
        clock = self.env.clock[self.side]
        target = None
        forced = False
        taken = False
        while self.done is None:
            await FallingEdge(clock)

            # A Release in the rising-edge callback would undo the force before the edge samples it,
            # so it waits for the falling edge, and the offer is read once the release has settled
            if forced:
                self.slots.value = Release()
                forced = False
                if taken:
                    self.done = (self.env.cycles[self.side], *target[1:])
                    if self.on_done is not None:
                        self.on_done()
                    break
                await Timer(1, "ps")
            if not self.armed:
                continue
            slots = int(self.slots.value)
            count = int(self.count.value)
            rdata = int(self.rdata.value)
            if target is None:
                found = self._find(slots, count, rdata)
                if found is None:
                    continue
                index, slot = found
                follow = (slot >> FOLLOW_SHIFT) & FOLLOW_MASK
                target = (index, slot, follow, follow + self.change)
            index, slot, follow, bad_follow = target
            if index >= count or (slots >> (SLOT_BITS * index)) & SLOT_MASK != slot:
                self.env._fail(f"{self.side}: R descriptor {slot:#034x} left slot {index} of the offer untaken")
            bad = slot ^ ((follow ^ bad_follow) << FOLLOW_SHIFT)
            self.slots.value = Force(slots ^ ((slot ^ bad) << (SLOT_BITS * index)))
            forced = True
            await ReadOnly()
            take = int(self.take.value)
            taken = index < take
            if not taken:
                target = (index - take, slot, follow, bad_follow)


def check_reads(env, host):
    """A read is all OKAY with the far memory's data or all SLVERR with zero data."""
    model = env.model
    plain = model.read_beat
    problems = []

    def read_beat(side, ident, data, resp, last, cycle):
        queue = model.outstanding[(side.name, False)].get(ident)
        item = queue[0] if queue else None
        if item is not None and side.name == host and item.remote:
            beat = item.beat_index
            first = getattr(item, "first_resp", resp)
            item.first_resp = first
            address = item.addresses()[beat]
            low, high = beat_lanes(address, item.size)
            if resp != first:
                problems.append(f"{item.describe()}: beat {beat} is {resp}, beat 0 was {first}")
            if resp == SLVERR and data:
                problems.append(f"{item.describe()}: SLVERR beat {beat} carries data")
            if resp == OKAY and item.expect == OKAY:
                base = (address - address % BUS_BYTES) & model.mask
                unknown = model.unknown[other(host)]
                mask = 0
                for lane in range(low, high):
                    if (base + lane) not in unknown:
                        mask |= 0xFF << (8 * lane)
                if (data ^ item.expect_beats[beat]) & mask:
                    problems.append(f"{item.describe()}: OKAY beat {beat} at cycle {cycle} carries data "
                                    f"the far memory did not hold")
            if problems:
                env._fail("; ".join(problems[:4]))
        plain(side, ident, data, resp, last, cycle)

    model.read_beat = read_beat


class HostRules:
    """How the model treats requests of one host: settled, unsettled (either outcome) or refused."""

    def __init__(self, env, host):
        self.host = host
        self.mode = "settled"
        self.refused = 0
        model = env.model
        plain = model.issued

        def issued(side, item):
            if side.name == self.host and self.mode == "refused":
                # Refused at the port, so nothing may reach the far memory
                item.local_error = lambda: True
                self.refused += 1
            elif side.name == self.host and self.mode == "unsettled":
                item.maybe_error = True
            plain(side, item)

        model.issued = issued

    def unsettle_outstanding(self, env):
        model = env.model
        for write in (False, True):
            for queue in model.outstanding[(self.host, write)].values():
                for item in queue:
                    item.flushed = True
                    item.allowed = set(item.allowed) | {SLVERR}
                    if write and item.remote:
                        for address in item.touched():
                            model.unknown[other(self.host)].add(address & model.mask)
        for queue in model.far_queues[other(self.host)].values():
            for item in queue:
                item.flushed = True


async def host_idle(env, side, limit):
    start = env.cycles[side]
    host = env.hosts[side]
    outstanding = [env.model.outstanding[(side, write)] for write in (False, True)]
    while host.pending() or any(queue for queues in outstanding for queue in queues.values()):
        if env.cycles[side] - start > limit:
            env._fail(f"{side}: {host.pending()} requests still waiting {limit} cycles after the bad "
                      f"descriptor")
        await env.wait_cycles(32, side)
    return env.cycles[side] - start


async def burst_of(env, side, count, seed):
    generator = RandomTraffic(env, side, count, seed, ids=range(8), write_share=0.5)
    await generator.run()
    return generator


async def wait_link_down(env, side, limit):
    start = env.cycles[side]
    while (await env.read_reg(side, R_STATUS)) & STATUS_LINK_UP:
        if env.cycles[side] - start > limit:
            env._fail(f"{side}: link still up {limit} cycles after the bad descriptor")
        await env.wait_cycles(16, side)
    return env.cycles[side] - start


async def rsp_error_state(dut, seed, change):
    quiet_none()
    env = TbEnv(dut, seed=seed, max_latency=40000)
    cocotb.start_soon(watchdog(env, 400000))
    host, far = "a", "b"
    rules = {side: HostRules(env, side) for side in SIDES}
    check_reads(env, host)
    corruptor = FollowCorruptor(env, far, change)
    cocotb.start_soon(corruptor.run())
    await env.start()
    await env.wait_link_up()
    before = {side: await env.read_reg(side, R_STAT_RSP_ERR) for side in SIDES}
    for side in SIDES:
        await write_reg(env, side, R_IRQ_STATUS, 0xFFFFFFFF)

    # Reads mostly from the host, ordinary traffic the other way
    backpressure(env)
    near = RandomTraffic(env, host, 1_000_000, seed * 10, ids=range(8), write_share=0.3)
    back = RandomTraffic(env, far, 1_000_000, seed * 10 + 1, ids=range(8))
    near_task = cocotb.start_soon(near.run(limit=96))
    back_task = cocotb.start_soon(back.run(limit=48))
    await env.wait_cycles(3000)

    # The bad descriptor takes the link down on both dies, so from then on every request of either
    # host may end SLVERR and its writes may or may not land, until the link is up again
    def corrupted():
        for side in SIDES:
            rules[side].mode = "unsettled"
            rules[side].unsettle_outstanding(env)
        near.count = near.queued
        back.count = back.queued

    corruptor.on_done = corrupted
    corruptor.armed = True
    while corruptor.done is None:
        if env.cycles[far] > 200000:
            env._fail(f"{far}: no R descriptor with a follow count of 2 to 58 offered to the packer")
        await env.wait_cycles(64, far)
    cycle, slot, follow, bad = corruptor.done
    env.log.info("%s: R descriptor %#034x taken at cycle %d with follow count %d instead of %d",
                 far, slot, cycle, bad, follow)
    down = {side: await wait_link_down(env, side, 5000) for side in SIDES}
    env.log.info("link down %s cycles after the bad descriptor was taken", down)
    cover("rsp_error_state")
    await near_task
    await back_task
    drained = {side: await host_idle(env, side, 30000) for side in SIDES}
    env.log.info("every request answered, %s cycles after the link went down", drained)
    await env.wait_link_up(limit=40000, poll=64)

    problems = []
    counted = {side: await env.read_reg(side, R_STAT_RSP_ERR) - before[side] for side in SIDES}
    irq = {side: await env.read_reg(side, R_IRQ_STATUS) for side in SIDES}
    env.log.info("STAT_RSP_ERR rose by %s, IRQ_STATUS %s", counted, {s: hex(v) for s, v in irq.items()})
    if counted != {host: 1, far: 0}:
        problems.append(f"STAT_RSP_ERR rose by {counted[host]} on {host} and {counted[far]} on {far}, "
                        f"expected 1 and 0")
    if not irq[host] & IRQ_RSP_ERR:
        problems.append(f"{host}: IRQ_STATUS {irq[host]:#x} without the response error bit")
    if irq[far] & IRQ_RSP_ERR:
        problems.append(f"{far}: IRQ_STATUS {irq[far]:#x} with the response error bit")
    for side in SIDES:
        if irq[side] & (IRQ_LINK_LOST | IRQ_LINK_UP) != IRQ_LINK_LOST | IRQ_LINK_UP:
            problems.append(f"{side}: IRQ_STATUS {irq[side]:#x} does not show the link lost and up again")
    await write_reg(env, host, R_IRQ_STATUS, IRQ_RSP_ERR)
    if await env.read_reg(host, R_IRQ_STATUS) & IRQ_RSP_ERR:
        problems.append(f"{host}: IRQ_STATUS response error bit not cleared by a write of 1")

    # The new link answers normally both ways
    await env.drain(60000)
    for side in SIDES:
        rules[side].mode = "settled"
    tasks = [cocotb.start_soon(burst_of(env, side, 150, seed * 10 + 4 + i)) for i, side in enumerate(SIDES)]
    for task in tasks:
        await task
    await env.drain(60000)
    after = await env.read_reg(host, R_STAT_RSP_ERR) - before[host]
    if after != 1:
        problems.append(f"{host}: STAT_RSP_ERR rose by {after} over the whole test, expected 1")
    for problem in problems:
        env.log.error(problem)
    env.log.info(env.summary())
    if problems:
        env._fail("; ".join(problems))


@cocotb.test()
async def rsp_follow_short(dut):
    await rsp_error_state(dut, 551, -1)


@cocotb.test()
async def rsp_follow_long(dut):
    await rsp_error_state(dut, 552, 2)
