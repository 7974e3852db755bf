"""A flit whose second beat went out as filler, followed by a slot whose first beat is filler and second beat real."""
import cocotb

from abd_tb_cover import cover
from abd_tb_det import STATS, quiet_none
from abd_tb_env import SIDES, RandomTraffic, TbEnv, backpressure, watchdog
from abd_tb_flit import KIND_SEQ, LANE_MASK, FlitMonitor, header_fields

R_STAT_BEAT_DROP = 0x238
R_STAT_NAK_SENT = 0x204
FRAME_WORDS = 256
EVENTS = 4


class LoneBeats(FlitMonitor):
    """Sends filler for the second beat of one sequenced flit and for the first beat of the next.

    The monitor decodes the words as the transmitter built them, and only the
    words handed on to the channel are changed.
    """

    def __init__(self, name):
        super().__init__(name)
        self.armed = False
        self.stage = 0
        self.start = None
        self.events = []
        self.partial = 0

    def _sequenced(self):
        return self.pending is not None and header_fields(self.pending[0] & LANE_MASK)["kind"] == KIND_SEQ

    def observe(self, word, cycle):
        position = self.position
        out = super().observe(word, cycle)
        if self.position == 0 or position is None:
            self.stage = 0
            return out
        if self.stage == 0:
            if self.armed and position % 2 == 0 and position + 3 < FRAME_WORDS and self._sequenced():
                self.stage = 1
                self.start = (position, cycle, header_fields(self.pending[0] & LANE_MASK)["seq"])
        elif self.stage == 1:
            out = self.keys[position]
            self.stage = 2
        elif self.stage == 2:
            if self._sequenced():
                out = self.keys[position]
                self.stage = 3
            else:
                self.partial += 1
                self.armed = False
                self.stage = 0
        else:
            self.events.append(self.start)
            self.armed = False
            self.stage = 0
        return out

    def replay_start(self, after, first_seq):
        """Sequence number at the first rewind after word ``after``, following ``first_seq``."""
        previous = None
        for fields in self.flits:
            if fields["kind"] != KIND_SEQ or fields["cycle"] <= after:
                continue
            if previous is None:
                if fields["seq"] != first_seq:
                    return None
            elif fields["seq"] != (previous + 1) & 0xFF:
                return fields["seq"]
            previous = fields["seq"]
        return None


@cocotb.test()
async def lone_second_beat(dut):
    quiet_none()
    env = TbEnv(dut, seed=561, max_latency=30000)
    cocotb.start_soon(watchdog(env, 200000))
    monitor = LoneBeats(env.channel["a"].name)
    env.channel["a"].monitor = monitor
    await env.start()
    await env.wait_link_up()
    before = {side: {"beat_drop": await env.read_reg(side, R_STAT_BEAT_DROP),
                     "crc_err": await env.read_reg(side, STATS["crc_err"]),
                     "nak_sent": await env.read_reg(side, R_STAT_NAK_SENT)} for side in SIDES}

    backpressure(env)
    generators = [RandomTraffic(env, side, 100000, 5610 + i, ids=range(8)) for i, side in enumerate(SIDES)]
    tasks = [cocotb.start_soon(g.run()) for g in generators]
    start = env.cycles["a"]
    while len(monitor.events) < EVENTS:
        if env.cycles["a"] - start > 100000:
            env._fail(f"a: only {len(monitor.events)} pairs of sequenced flits back to back within a frame")
        await env.wait_cycles(2500)
        events = len(monitor.events)
        monitor.armed = True
        while monitor.armed:
            await env.wait_cycles(16)
        if len(monitor.events) > events:
            position, cycle, seq = monitor.events[-1]
            env.log.info("a: flit %d at frame word %d lost its second beat, the next slot its first beat",
                         seq, position)
    await env.wait_cycles(2500)
    for generator in generators:
        generator.count = generator.queued
    for task in tasks:
        await task
    await env.drain(60000)
    env.log.info(env.summary())

    after = {side: {name: await env.read_reg(side, address) for name, address in
                    (("beat_drop", R_STAT_BEAT_DROP), ("crc_err", STATS["crc_err"]),
                     ("nak_sent", R_STAT_NAK_SENT))} for side in SIDES}
    delta = {side: {name: after[side][name] - before[side][name] for name in after[side]} for side in SIDES}
    env.log.info("counters over the run: %s, %d attempts left at a lone first beat", delta, monitor.partial)
    cover("lone_second_beat_dropped")
    problems = []
    if delta["b"]["beat_drop"] != len(monitor.events) or delta["a"]["beat_drop"]:
        problems.append(f"STAT_BEAT_DROP rose by {delta['b']['beat_drop']} on b for {len(monitor.events)} lone "
                        f"second beats, and by {delta['a']['beat_drop']} on a")
    if delta["b"]["crc_err"]:
        problems.append(f"b counted {delta['b']['crc_err']} CRC errors, but no flit half was damaged")

    # b never had the first flit whole, so a's replay must start with it
    for position, cycle, seq in monitor.events:
        replay = monitor.replay_start(cycle, seq)
        env.log.info("a: replay after flit %d starts with flit %s", seq, replay)
        if replay != seq:
            problems.append(f"a: replay after the lost flit {seq} starts with flit {replay}, so b took a flit "
                            f"{seq} made of two flits' beats")
    if problems:
        env._fail("; ".join(problems))
