"""Every traffic class on both dies at once through a seeded schedule of link events."""
import random

import cocotb

from abd_tb_det import (CTRL_RETRAIN, LS_ACTIVE, R_CTRL, R_RX_MAP, R_STATUS, STATUS_LOCKED,
                        STATUS_RX_WIDTH8, STATUS_TX_WIDTH8, DetModel, DetPort, LockWatch, quiet_none,
                        read_stats, stat_delta, wait_until, write_reg)
from abd_tb_env import SIDES, TbEnv, watchdog
from abd_tb_model import other
from tb_det_load import Load, bring_up, check_det_stats, describe_errors
from tb_lanes_common import SidebandFault, SidebandLog

R_STAT_RETRAIN_DROP = 0x23C
R_STAT_RSP_ERR = 0x234
LANE_MODES = ("stuck0", "stuck1", "random")
EVENTS = ("crc", "burst", "lost_ack", "lane", "retrain", "sideband")
WEIGHTS = (3, 3, 2, 2, 2, 2)

# A lane event needs a mapped lane to fail, and three per direction take it to 8 lanes
LANE_EVENTS_PER_SIDE = 3


class Soak:
    """Both dies under full load, one link event at a time, the statistics read around every event."""

    def __init__(self, dut, seed, events, degrade):
        quiet_none()
        self.seed = seed
        self.env = env = TbEnv(dut, seed=seed, max_latency=60000)
        self.rng = random.Random(env.seed * 5 + 3)
        self.count = events
        self.degrade = degrade
        self.model = DetModel(env, master="a", lenient=True)
        self.model.context = self.context
        self.ports = {side: DetPort(env, side, self.model, 1 << 30, seed * 100 + i)
                      for i, side in enumerate(SIDES)}
        self.load = Load(env, seed)
        self.locks = {side: LockWatch(env, side, keep=False) for side in SIDES}
        self.dead = {side: set() for side in SIDES}
        self.schedule = []
        self.problems = []
        self.lane_rng = random.Random(env.seed * 5 + 4)

    def context(self, receiver, item):
        """What a failing release report needs: recent channel errors and the two time bases."""
        locked = {side: self.locks[side].locked.get() for side in SIDES}
        return (f"{describe_errors(self.env, other(receiver))}, tp_time b less a "
                f"{self.time_apart():.3f} ns, locked {locked}, "
                f"cycles unlocked {[self.locks[side].unlocked for side in SIDES]}")

    def time_apart(self):
        """Visible time of b less a's in ns, which is 0 with the shared clock once locked."""
        return (self.locks["b"].tp_time.get() - self.locks["a"].tp_time.get()) / (1 << 16)

    async def stats(self):
        result = {}
        for side in SIDES:
            values = await read_stats(self.env, side)
            values["retrain_drop"] = await self.env.read_reg(side, R_STAT_RETRAIN_DROP)
            values["rsp_err"] = await self.env.read_reg(side, R_STAT_RSP_ERR)
            result[side] = values
        return result

    def draw(self):
        """The event schedule, fixed by the seed: every kind once, then more at random."""
        rng = self.rng
        kinds = list(EVENTS) + rng.choices(EVENTS, WEIGHTS, k=self.count - len(EVENTS))
        if self.degrade:
            kinds += ["lane"] * max(0, LANE_EVENTS_PER_SIDE - kinds.count("lane"))
        rng.shuffle(kinds)
        degrade_side = rng.choice(SIDES)
        lanes = {side: 0 for side in SIDES}
        for kind in kinds:
            side = rng.choice(SIDES)
            if kind == "lane":
                if self.degrade:
                    side = degrade_side
                elif lanes[side] == LANE_EVENTS_PER_SIDE:
                    side = other(side)
                if lanes[side] == LANE_EVENTS_PER_SIDE:
                    kind = "crc"
                else:
                    lanes[side] += 1
            self.schedule.append((kind, side, rng.randint(1000, 2500)))

    async def run(self):
        env = self.env
        self.draw()
        env.log.info("seed %d schedule: %s", env.seed, [(k, s) for k, s, _ in self.schedule])
        self.sideband = {side: SidebandLog(env, side) for side in SIDES}
        await bring_up(env, self.model, self.ports, self.load, probes=self.locks)
        for lock in self.locks.values():
            lock.recording = True
        self.load.start()
        for port in self.ports.values():
            port.sending = True
        await env.wait_cycles(2000)
        self.start_stats = before = await self.stats()

        for index, (kind, side, gap) in enumerate(self.schedule):
            start = env.cycles["a"]
            channel = env.channel[side]
            injected = channel.errors_injected
            note = await getattr(self, "event_" + kind)(side)
            await env.wait_cycles(gap)
            after = await self.stats()
            delta = {s: stat_delta(before[s], after[s]) for s in SIDES}
            env.log.info("event %d %s from %s at cycle %d, %d cycles, %s; a %s; b %s", index, kind, side,
                         start, env.cycles["a"] - start, note, delta["a"], delta["b"])
            apart = self.time_apart()
            if apart:
                self.problems.append(f"event {index} {kind} from {side}: tp_time b less a {apart:.3f} ns "
                                     f"with the shared clock")
            if kind in ("lane", "retrain", "sideband"):
                env.log.info("sideband frames from a %s, from b %s", self.sideband["a"].since(start),
                             self.sideband["b"].since(start))
            self.check_event(index, kind, side, delta, channel.errors_injected - injected, note)
            before = after

        await self.finish(before)

    # Events
    async def event_crc(self, side):
        channel = self.env.channel[side]
        channel.error_words.add(channel.words_sent + self.rng.randrange(20, 400))
        return {}

    async def event_burst(self, side):
        length = self.rng.randint(2, 16)
        self.env.channel[side].burst_at(length, self.rng.randrange(20, 400))
        return {"words": length}

    async def event_lost_ack(self, side):
        """Every flit from ``side`` corrupted for longer than the replay timeout, so the far sender times out."""
        length = self.rng.randint(320, 420)
        self.env.channel[side].burst_at(length)
        return {"words": length}

    async def event_lane(self, side):
        env = self.env
        receiver = other(side)
        rx_map = await env.read_reg(receiver, R_RX_MAP)
        lane = self.lane_rng.choice([lane for lane in range(18) if rx_map >> lane & 1])
        mode = self.lane_rng.choice(LANE_MODES)
        self.dead[side].add(lane)
        env.channel[side].fail_lane(lane, mode)
        await self.wait_retrained(8000)

        # Later bit errors go to lanes the receiver still uses
        rx_map = await env.read_reg(receiver, R_RX_MAP)
        env.channel[side].error_lanes = [lane for lane in range(18) if rx_map >> lane & 1]
        return {"lane": lane, "mode": mode, "lanes": len(env.channel[side].error_lanes)}

    async def event_retrain(self, side):
        await self.request_retrain(side)
        await self.wait_retrained(8000)
        return {}

    async def event_sideband(self, side):
        """A software retrain from ``side`` with one sideband frame of the retrain lost."""
        env = self.env
        sender = self.rng.choice(SIDES)
        frame = self.rng.randrange(2)
        fault = SidebandFault(env, sender)
        task = cocotb.start_soon(fault.run(frame, "lost"))
        await self.request_retrain(side)
        await self.wait_retrained(12000)
        if not task.done():
            task.cancel()
            fault.cut.value = 0
            self.problems.append(f"sideband event from {side}: frame {frame} of {sender} never sent")
        return {"lost": f"{sender} frame {frame}"}

    async def request_retrain(self, side):
        env = self.env
        status = await env.read_reg(side, R_STATUS)
        if status & 0xF != LS_ACTIVE:
            env._fail(f"{side}: retrain request due with the link not ACTIVE, STATUS {status:#x}")
        ctrl = await env.read_reg(side, R_CTRL)
        await write_reg(env, side, R_CTRL, (ctrl & ~CTRL_RETRAIN) | CTRL_RETRAIN)
        env.log.info("%s: CTRL retrain written at cycle %d", side, env.cycles[side])

    async def wait_retrained(self, limit):
        """Both dies leave ACTIVE and come back."""
        env = self.env
        left = False
        start = env.cycles["a"]
        while True:
            states = [await env.link_state(side) for side in SIDES]
            if any(state != LS_ACTIVE for state in states):
                left = True
            elif left:
                return
            if env.cycles["a"] - start > limit:
                env._fail(f"retrain not done in {limit} cycles (left ACTIVE {left}), states {states}")
            await env.wait_cycles(8)

    # Checks
    def check_event(self, index, kind, side, delta, injected, note):
        receiver = other(side)
        problems = []

        def expect(condition, text):
            if not condition:
                problems.append(f"event {index} {kind} from {side}: {text}")

        for s in SIDES:
            expect(delta[s]["train_fail"] == 0, f"{s} STAT_TRAIN_FAIL +{delta[s]['train_fail']}")
            expect(delta[s]["retrain_drop"] == 0, f"{s} STAT_RETRAIN_DROP +{delta[s]['retrain_drop']}")
            expect(delta[s]["rsp_err"] == 0, f"{s} STAT_RSP_ERR +{delta[s]['rsp_err']}")
            expect(delta[s]["replay"] >= delta[s]["timeout"],
                   f"{s} STAT_REPLAY +{delta[s]['replay']} below STAT_TIMEOUT +{delta[s]['timeout']}")

        if kind in ("crc", "burst", "lost_ack"):
            crc = delta[receiver]["crc_err"]
            marker = delta[receiver]["marker_err"]
            for s in SIDES:
                expect(delta[s]["retrain"] == 0, f"{s} STAT_RETRAIN +{delta[s]['retrain']}")
                expect(delta[s]["sb_err"] == 0, f"{s} STAT_SB_ERR +{delta[s]['sb_err']}")
            expect(1 <= crc + marker, f"{receiver} counts no CRC or marker error for {injected} bit errors")
            expect(crc <= injected, f"{receiver} STAT_CRC_ERR +{crc} for {injected} bit errors")
            expect(marker <= injected, f"{receiver} STAT_MARKER_ERR +{marker} for {injected} bit errors")
            expect(delta[side]["replay"] <= delta[receiver]["nak_sent"] + delta[side]["timeout"],
                   f"{side} STAT_REPLAY +{delta[side]['replay']} for {delta[receiver]['nak_sent']} naks "
                   f"and {delta[side]['timeout']} timeouts")
            if crc:
                expect(delta[receiver]["nak_sent"] >= 1, f"{receiver} sent no nak for {crc} bad flits")
            if kind == "crc":
                expect(crc <= 1 and delta[receiver]["nak_sent"] == crc,
                       f"one bit error gives {crc} CRC errors and {delta[receiver]['nak_sent']} naks")
                for s in SIDES:
                    expect(delta[s]["timeout"] == 0, f"{s} STAT_TIMEOUT +{delta[s]['timeout']}")
            if kind == "lost_ack":
                expect(delta[receiver]["timeout"] >= 1, f"{receiver} never timed out with its acks lost")
        else:
            for s in SIDES:
                expect(delta[s]["retrain"] == 1, f"{s} STAT_RETRAIN +{delta[s]['retrain']}, 1 expected")
            repaired = {s: int(kind == "lane" and s == receiver) for s in SIDES}
            for s in SIDES:
                expect(delta[s]["repair"] == repaired[s],
                       f"{s} STAT_REPAIR +{delta[s]['repair']}, {repaired[s]} expected")
            lost_to = None
            if kind == "sideband":
                lost_to = other(note["lost"].split()[0])
            for s in SIDES:
                allowed = 1 if s == lost_to else 0
                expect(delta[s]["sb_err"] <= allowed, f"{s} STAT_SB_ERR +{delta[s]['sb_err']}")
        self.problems += problems

    async def finish(self, before):
        env = self.env
        model = self.model

        # Drain every class
        for port in self.ports.values():
            port.sending = False
        await wait_until(env, lambda: all(p.driving is None for p in self.ports.values()), 2000,
                         "deterministic senders idle")
        await wait_until(env, lambda: not model.outstanding(), 3000, "all deterministic messages released")
        await self.load.stop(100000)
        await env.wait_cycles(500)
        end = await self.stats()
        last = {s: stat_delta(before[s], end[s]) for s in SIDES}
        for s in SIDES:
            for name in ("crc_err", "nak_sent", "replay", "timeout", "retrain", "repair", "sb_err",
                         "marker_err", "train_fail", "retrain_drop", "rsp_err"):
                if last[s][name]:
                    self.problems.append(f"{s} {name} +{last[s][name]} in the drain, no event there")
        env.log.info(env.summary())
        env.log.info("model: %s", model.summary())

        # Streams: every message sent arrived, in order per class
        for side in SIDES:
            port = self.load.streams[side]
            far = self.load.streams[other(side)]
            if port.received != far.sent:
                self.problems.append(f"{side} received stream messages {port.received}, {other(side)} "
                                     f"sent {far.sent}")

        # Deterministic class: every message released, late exactly as flagged and counted
        total = {s: stat_delta(self.start_stats[s], end[s]) for s in SIDES}
        slack = {s: end[s]["det_slack"] for s in SIDES}
        self.problems += check_det_stats(env, model, total, slack)
        for side in SIDES:
            sent = self.ports[other(side)].sent
            if model.released[side] != sent:
                self.problems.append(f"{side} released {model.released[side]} deterministic messages, "
                                     f"{sent} sent")

        # Time sync held through every event
        if self.time_apart():
            self.problems.append(f"tp_time b less a {self.time_apart():.3f} ns at the end with the shared clock")
        for side in SIDES:
            status = await env.read_reg(side, R_STATUS)
            if not status & STATUS_LOCKED:
                self.problems.append(f"{side}: time not locked at the end, STATUS {status:#x}")
            if self.locks[side].unlocked:
                self.problems.append(f"{side}: tp_locked low for {self.locks[side].unlocked} cycles after lock")

            # Width follows the lanes lost in each direction
            width8 = len(self.dead[side]) >= 3, len(self.dead[other(side)]) >= 3
            seen = bool(status & STATUS_TX_WIDTH8), bool(status & STATUS_RX_WIDTH8)
            if seen != width8:
                self.problems.append(f"{side}: STATUS {status:#x} with {len(self.dead[side])} lanes lost on "
                                     f"transmit and {len(self.dead[other(side)])} on receive")

        # Totals against the schedule
        counts = {kind: sum(1 for k, _, _ in self.schedule if k == kind) for kind in EVENTS}
        retrains = counts["lane"] + counts["retrain"] + counts["sideband"]
        for s in SIDES:
            repairs = sum(1 for k, sender, _ in self.schedule if k == "lane" and sender == other(s))
            if (total[s]["retrain"], total[s]["repair"]) != (retrains, repairs):
                self.problems.append(f"{s}: STAT_RETRAIN +{total[s]['retrain']} and STAT_REPAIR "
                                     f"+{total[s]['repair']} over the run, {retrains} and {repairs} scheduled")
        env.log.info("events %s, totals a %s, b %s, %d cycles", counts, total["a"], total["b"], env.cycles["a"])
        if env.failures:
            self.problems += env.failures
        if self.problems:
            env._fail("; ".join(self.problems))


async def soak_run(dut, seed, events=14, degrade=False, cycles=110000):
    soak = Soak(dut, seed, events, degrade)
    cocotb.start_soon(watchdog(soak.env, cycles))
    await soak.run()


@cocotb.test()
async def soak_701(dut):
    await soak_run(dut, 701)


@cocotb.test()
async def soak_702(dut):
    await soak_run(dut, 702)


@cocotb.test()
async def soak_703(dut):
    """Three lanes from one die fail, so that direction ends at 8 lanes."""
    await soak_run(dut, 703, degrade=True)
