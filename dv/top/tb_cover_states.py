"""Rare states reached through the ports: a full response staging buffer and a second nak for one flit."""
import random

import cocotb

from abd_tb_axi import INCR, WRAP, Burst, fill_write
from abd_tb_det import read_stats, stat_delta
from abd_tb_env import SIDES, RandomTraffic, TbEnv, watchdog
from abd_tb_flit import KIND_SEQ, FlitMonitor
from tb_link_window import ReadyHold

READ_BASE = 0x20000
WRITE_BASE = 0x60000


def narrow_read(rng, ident):
    """Sixteen 16-byte beats: one R entry per data slot, so the descriptors unpack slowly."""
    address = READ_BASE + rng.randrange(0, 0x30000, 0x100)
    return Burst(False, ident, address, 16, 16, rng.choice((INCR, INCR, WRAP)))


def wide_read(rng, ident):
    return Burst(False, ident, READ_BASE + rng.randrange(0, 0x30000, 0x100), 4, 64, INCR)


def small_write(rng, ident):
    """One 64-byte beat, so b's B descriptors fill with an entry per write."""
    item = Burst(True, ident, WRITE_BASE + rng.randrange(0, 0x10000, 0x40), 1, 64, INCR)
    fill_write(rng, item, sparse=0)
    return item


@cocotb.test()
async def staging_fill(dut):
    """Responses to a's requests pile up at b while b's lanes are held or damaged, then arrive at once."""
    env = TbEnv(dut, seed=801, max_latency=60000)
    for side in SIDES:
        env.gaps[side] = ReadyHold(env.gaps[side])
    cocotb.start_soon(watchdog(env, 300000))
    await env.start()
    await env.wait_link_up()
    rng = random.Random(801)
    host = env.hosts["a"]
    expected_beats = 0

    phases = [(narrow_read, 0, "hold", 200), (narrow_read, 0, "hold", 800), (narrow_read, 64, "hold", 400),
              (wide_read, 64, "hold", 400), (narrow_read, 64, "damage", 300), (wide_read, 64, "damage", 300)]
    for make_read, writes, stall, length in phases:
        reads = 0
        while reads < 64 or writes:
            if reads < 64:
                item = make_read(rng, reads % 16)
                if env.try_queue("a", item):
                    reads += 1
                    expected_beats += item.beats
            if writes and env.try_queue("a", small_write(rng, 16 + writes % 16)):
                writes -= 1
        await env.wait_cycles(300)
        if stall == "hold":
            env.gaps["b"].held = True
            await env.wait_cycles(length)
            env.gaps["b"].held = False
        else:
            env.channel["b"].burst_at(length)
        while host.pending():
            await env.wait_cycles(64)

    await env.drain(60000)
    env.log.info(env.summary())
    if env.model.read_beats["a"] != expected_beats:
        env._fail(f"{env.model.read_beats['a']} read beats returned for {expected_beats}")


class DamageTwice:
    """Damages the first send of one sequenced flit and its first resend."""

    def __init__(self):
        self.target = None
        self.hits = []

    def __call__(self, fields, monitor):
        if fields["kind"] != KIND_SEQ:
            return False
        if self.target is None:
            return False
        if fields["seq"] == self.target and len(self.hits) < 2:
            self.hits.append(monitor.cycle)
            return True
        return False


@cocotb.test()
async def second_nak(dut):
    """Flit n from a is lost, its resend is lost too while later flits get through: b naks n twice."""
    env = TbEnv(dut, seed=811, max_latency=30000)
    monitors = {side: FlitMonitor(env.channel[side].name) for side in SIDES}
    for side in SIDES:
        env.channel[side].monitor = monitors[side]
    damage = DamageTwice()
    monitors["a"].damage = damage
    cocotb.start_soon(watchdog(env, 200000))
    await env.start()
    await env.wait_link_up()
    traffic = RandomTraffic(env, "a", 1_000_000, 8110, write_share=1.0, ids=range(8))
    task = cocotb.start_soon(traffic.run(limit=48))
    await env.wait_cycles(2000)

    problems = []
    for round_number in range(3):
        before = {side: await read_stats(env, side) for side in SIDES}
        naks = len(monitors["b"].nak_ids)
        damage.hits = []
        damage.target = (monitors["a"].last_seq + 6) & 0xFF
        start = env.cycles["a"]
        while len(damage.hits) < 2 and env.cycles["a"] - start < 5000:
            await env.wait_cycles(16)
        damage.target = None
        await env.wait_cycles(1500)
        after = {side: await read_stats(env, side) for side in SIDES}
        delta = {side: stat_delta(before[side], after[side]) for side in SIDES}
        env.log.info("round %d: damaged at %s, a %s, b %s", round_number, damage.hits, delta["a"], delta["b"])
        if len(damage.hits) != 2:
            problems.append(f"round {round_number}: flit damaged {len(damage.hits)} times")
        if delta["b"]["nak_sent"] != 2 or len(monitors["b"].nak_ids) - naks != 2:
            problems.append(f"round {round_number}: b started {delta['b']['nak_sent']} naks "
                            f"({len(monitors['b'].nak_ids) - naks} new nak ids on its lanes) for a flit lost twice")
        if delta["a"]["replay"] != 2 or delta["a"]["timeout"]:
            problems.append(f"round {round_number}: a made {delta['a']['replay']} replays and "
                            f"{delta['a']['timeout']} timeouts")

    traffic.count = traffic.queued
    await task
    await env.drain(40000)
    env.log.info(env.summary())
    if problems:
        env._fail("; ".join(problems))
