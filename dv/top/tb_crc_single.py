"""Single damaged flits: exactly one replay each, and a replayed flit that fails again replays once more."""
import cocotb

from abd_tb_env import SIDES, RandomTraffic, TbEnv, backpressure, watchdog
from abd_tb_flit import KIND_SEQ, FlitMonitor

EVENTS = 8
SPACING = 1500


class Chooser:
    """Damage the first copy of a sequenced flit every ``SPACING`` words, and once its replay too."""

    def __init__(self, twice_at, wrap_at):
        self.next = 4000
        self.events = 0
        self.twice_at = twice_at
        self.wrap_at = wrap_at
        self.again = None

    def __call__(self, fields, monitor):
        if fields["kind"] != KIND_SEQ:
            return False
        if self.again is not None and fields["seq"] == self.again:
            self.again = None
            return True
        if self.events < EVENTS and monitor.cycle >= self.next:
            # One of them is flit 255, so the replay runs across the sequence wrap
            if self.events == self.wrap_at - 1 and fields["seq"] != 255:
                return False
            self.events += 1
            self.next = monitor.cycle + SPACING
            if self.events == self.twice_at:
                self.again = fields["seq"]
            return True
        return False


@cocotb.test()
async def crc_single(dut):
    env = TbEnv(dut, seed=221)
    monitors = {side: FlitMonitor(env.channel[side].name) for side in SIDES}
    for side in SIDES:
        env.channel[side].monitor = monitors[side]
    monitors["a"].damage = Chooser(twice_at=4, wrap_at=6)
    cocotb.start_soon(watchdog(env, 400000))
    await env.start()
    await env.wait_link_up()
    backpressure(env)
    base_rewinds = monitors["a"].rewinds
    # Traffic runs until every damaged flit has gone out, because only sequenced flits are damaged
    generators = [RandomTraffic(env, side, 100000, 2210 + i, ids=range(8)) for i, side in enumerate(SIDES)]
    tasks = [cocotb.start_soon(g.run()) for g in generators]
    while monitors["a"].damage.events < EVENTS or monitors["a"].damage.again is not None:
        await env.wait_cycles(2000)
        env.log.info(monitors["a"].summary())
    for generator in generators:
        generator.count = generator.queued
    for task in tasks:
        await task
    await env.drain(60000)
    for monitor in monitors.values():
        env.log.info(monitor.summary())
    damaged = len(monitors["a"].damaged)
    assert damaged == EVENTS + 1
    rewinds = monitors["a"].rewinds - base_rewinds
    assert rewinds == EVENTS + 1, f"{rewinds} replays for {EVENTS + 1} damaged flits"
    naks = len(monitors["b"].nak_ids)
    assert naks == EVENTS + 1, f"{naks} naks from b for {EVENTS + 1} damaged flits"
