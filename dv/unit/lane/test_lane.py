"""Lane transmit, deskew and lane receive through a Python channel model."""
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import abd_runner
from lane_model import (LANES, MODE_ALIGN, MODE_DATA, MODE_OFF, MODE_TEST, TxModel, frame_period, join,
                        split)

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))


class Link:
    """Drives both halves of the testbench and checks them cycle by cycle."""

    def __init__(self, dut, rng, cfg):
        self.dut = dut
        self.rng = rng
        self.cfg = cfg
        self.cycle = 0
        self.watchdog = cfg.get("watchdog", 60000)
        # channel
        self.reverse = cfg.get("reverse", False)
        self.skew = cfg.get("skew", [0] * LANES)
        self.dead = cfg.get("dead", {})
        self.p_ready = cfg.get("p_ready", 1.0)
        self.p_valid = cfg.get("p_valid", 1.0)
        self.width8 = cfg.get("width8", False)
        self.period = cfg.get("period", 256)
        self.limit = cfg.get("limit", 3)
        self.pick = cfg.get("pick", lambda lane: lane)
        self.choose_map()
        self.reset_state()

    def tx_lane(self, rx_lane):
        return LANES - 1 - rx_lane if self.reverse else rx_lane

    def reset_state(self):
        self.model = TxModel()
        self.tx_words = []
        self.tx_marker = []
        self.tx_marker_ordinal = []
        self.markers_sent = 0
        self.slot_next = 0
        self.slot_tm = {}
        self.beats_taken = []
        self.beats_got = 0
        self.expect_idx = 0
        self.resync = bool(self.cfg.get("allow_late_start"))
        self.check_on = True
        self.stamp_expect = []
        self.stamps_checked = 0
        self.source = []
        self.source_pos = 0
        self.current = None
        self.marker_errors = {}
        self.word_errors = {}
        self.marker_err_pulses = 0
        self.filler_damage = []
        self.filler_next = 0
        self.fillers_damaged = 0
        self.blank_first = 0
        self.blank_next = 0
        self.blanked = 0
        self.drop_second = False
        self.drops_expected = []
        self.drop_pulses = 0
        self.present_cycle = {}
        self.entry = None
        self.tx_mode = MODE_OFF
        self.rx_mode = MODE_OFF
        self.test_clear = 0
        self.offer = False
        self.latencies = []
        self.offsets = {}
        self.tap = 0

    # Channel
    def slot_word(self, n):
        lanes = []
        for l in range(LANES):
            m = n - self.skew[l]
            if m < 0:
                word = 0
            else:
                word = split(self.tx_words[m])[self.tx_lane(l)]
                err = self.marker_errors.get((self.tx_marker_ordinal[m], l)) \
                    if self.tx_marker[m] else None
                if err is not None:
                    word = err(word)
                err = self.word_errors.get((m, l))
                if err is not None:
                    word ^= err
            kind = self.dead.get(l)
            if kind == "stuck0":
                word = 0
            elif kind == "stuck1":
                word = (1 << 64) - 1
            elif kind == "random":
                word = self.rng.getrandbits(64)
            lanes.append(word)
        return join(lanes)

    def earliest_slot(self, m):
        return m + min(self.skew[l] for l in self.mapped)

    def latest_slot(self, m):
        return m + max(self.skew[l] for l in self.mapped)

    # Beat source: whole flits of two beats, gaps only between flits
    def add_flits(self, count, time_every=0):
        for k in range(count):
            is_time = time_every and (len(self.source) // 2) % time_every == 0
            for b in range(2):
                data = self.rng.getrandbits(1024)
                self.source.append((data, b == 0, bool(is_time)))

    def drive(self):
        dut = self.dut
        dut.tx_mode.value = self.tx_mode
        dut.rx_mode.value = self.rx_mode
        dut.test_clear.value = self.test_clear
        self.ready = 1 if self.rng.random() < self.p_ready else 0
        dut.phy_tx_ready.value = self.ready
        if self.current is None and self.offer and self.source_pos < len(self.source):
            nxt = self.source[self.source_pos]
            if not nxt[1] or self.rng.random() < self.cfg.get("p_flit", 1.0):
                self.current = nxt
        if self.current is not None:
            data, first, time = self.current
            dut.rp_beat_valid.value = 1
            dut.rp_beat_data.value = data
            dut.rp_beat_first.value = int(first)
            dut.rp_beat_time.value = int(time)
        else:
            dut.rp_beat_valid.value = 0
            dut.rp_beat_data.value = self.rng.getrandbits(1024)
            dut.rp_beat_first.value = 0
            dut.rp_beat_time.value = 0
        backlog = len(self.tx_words) - self.slot_next
        self.rx_valid = 1 if backlog > 0 and self.rng.random() < self.p_valid else 0
        dut.phy_rx_valid.value = self.rx_valid
        if self.rx_valid:
            dut.phy_rx_data.value = self.slot_word(self.slot_next)
        else:
            dut.phy_rx_data.value = self.rng.getrandbits(64 * LANES)

    def sample(self):
        dut = self.dut
        tm = int(dut.tm_mono.value)
        ready_seen = int(dut.lt_beat_ready.value)
        if self.ready:
            word = int(dut.phy_tx_data.value)
            assert word == self.model.word, (
                f"cycle {self.cycle}: tx word {len(self.tx_words)} differs on lanes "
                f"{[p for p in range(LANES) if split(word)[p] != split(self.model.word)[p]]}")
            if self.model.word_is_marker:
                self.markers_sent += 1
            self.tx_words.append(word)
            self.tx_marker.append(self.model.word_is_marker)
            self.tx_marker_ordinal.append(self.markers_sent)
            if self.filler_damage:
                self.damage_filler(len(self.tx_words) - 1)
            if self.blank_first:
                self.blank_first_beat(len(self.tx_words) - 1)
            if self.entry is not None and self.entry.get("first") is None:
                self.plan_entry(len(self.tx_words) - 1)
            if self.model.word_time_first:
                self.stamp_expect.append(tm)
            exp_ready = self.model.ready(self.tx_mode)
            assert ready_seen == int(exp_ready), f"cycle {self.cycle}: lt_beat_ready"
            valid = self.current is not None
            data, first, time = self.current if valid else (0, False, False)
            taken = self.model.take(self.tx_mode, self.tx_map, self.reverse, self.width8,
                                    self.period, valid, data, first, time)
            if taken:
                if self.drop_second and not first:
                    self.drops_expected.append(len(self.tx_words))
                    self.drop_second = False
                else:
                    self.beats_taken.append((data, first, len(self.tx_words)))
                self.source_pos += 1
                self.current = None
        else:
            assert ready_seen == 0, f"cycle {self.cycle}: lt_beat_ready without phy_tx_ready"
        if int(dut.lt_time_stamp_valid.value):
            assert self.stamp_expect, f"cycle {self.cycle}: unexpected time stamp"
            exp = self.stamp_expect.pop(0)
            assert int(dut.lt_time_stamp.value) == exp, f"cycle {self.cycle}: lt_time_stamp"
            self.stamps_checked += 1
        if self.rx_valid:
            self.slot_tm[self.slot_next] = tm
            self.present_cycle[self.slot_next] = self.cycle
            self.slot_next += 1
        if int(dut.ev_marker_err.value):
            self.marker_err_pulses += 1
        if int(dut.ev_beat_drop.value):
            self.check_drop(tm)
        if int(dut.lr_beat_valid.value):
            self.check_beat(int(dut.lr_beat_data.value), int(dut.lr_beat_first.value),
                            int(dut.lr_beat_stamp.value), tm)

    def damage_filler(self, m):
        """Flip one bit in an empty flit slot that starts at word m, at the next planned position.

        The word is no longer filler, so it must arrive as a beat of its own, labelled by its
        place in the slot (the data is the flipped bit alone).
        """
        model = self.model
        slot_words = 4 if self.width8 else 2
        if (model.word_is_marker or model.word_payload or model.word_slot_pos != 0
                or not model.data_frame or self.tx_mode != MODE_DATA or self.rx_mode != MODE_DATA
                or self.beats_got < 10 or m < self.filler_next):
            return
        if model.word_pos + slot_words - 1 > frame_period(self.period):
            return
        second = self.filler_damage.pop(0)
        target = m + slot_words // 2 if second else m
        logical = self.rng.randrange(8 if self.width8 else 16)
        bit = self.rng.randrange(64)
        self.word_errors[(target, self.mapped[logical])] = 1 << bit
        if second:
            # the first beat of the slot is filler, so the receiver drops this one and counts it
            self.drops_expected.append(target)
        else:
            self.beats_taken.append((1 << (64 * logical + bit), True, target))
        self.filler_next = m + 40
        self.fillers_damaged += 1

    def blank_first_beat(self, m, entry=False):
        """Turn the first beat of the flit that starts at word m into filler on the channel.

        The second beat still arrives intact, and the receiver must drop it and count it.
        """
        model = self.model
        if not entry and (not model.word_payload or model.word_slot_pos != 0
                          or self.tx_mode != MODE_DATA or self.rx_mode != MODE_DATA
                          or self.resync or self.beats_got < 10 or m < self.blank_next):
            return
        data, first, where = self.beats_taken[-1]
        assert first and where == m, f"word {m}: no first beat to blank"
        self.beats_taken.pop()
        mask = (1 << 64) - 1
        for logical in range(8 if self.width8 else 16):
            lane = self.mapped[logical]
            self.word_errors[(m, lane)] = self.word_errors.get((m, lane), 0) ^ \
                ((data >> (64 * logical)) & mask)
            if self.width8:
                self.word_errors[(m + 1, lane)] = self.word_errors.get((m + 1, lane), 0) ^ \
                    ((data >> (512 + 64 * logical)) & mask)
        self.drop_second = True
        self.blank_first -= 1
        self.blank_next = m + 40
        self.blanked += 1

    def check_drop(self, tm):
        self.drop_pulses += 1
        if not self.check_on:
            return
        assert self.drops_expected, f"cycle {self.cycle}: ev_beat_drop without a dropped beat"
        m = self.drops_expected.pop(0)
        last_word = m + (1 if self.width8 else 0)
        latency = tm - self.slot_tm[self.latest_slot(last_word)]
        assert latency == 3, f"cycle {self.cycle}: ev_beat_drop {latency} cycles after the beat"

    def check_beat(self, data, first, stamp, tm):
        if not self.check_on:
            return
        if self.resync:
            # after the receiver joins late, delivery restarts at a flit start
            for j in range(self.expect_idx, len(self.beats_taken)):
                d, f, _ = self.beats_taken[j]
                if d == data and f:
                    self.expect_idx = j
                    break
            else:
                raise AssertionError(f"cycle {self.cycle}: first beat after resync unknown")
            self.resync = False
        k = self.expect_idx
        assert k < len(self.beats_taken), f"cycle {self.cycle}: extra beat"
        exp_data, exp_first, m = self.beats_taken[k]
        assert data == exp_data, (
            f"cycle {self.cycle}: beat {k} data, logical lanes "
            f"{[i for i in range(16) if (data ^ exp_data) >> (64 * i) & ((1 << 64) - 1)]}, "
            f"known as beat {[j for j, b in enumerate(self.beats_taken) if b[0] == data]}")
        assert first == int(exp_first), f"cycle {self.cycle}: beat {k} first"
        exp_stamp = self.slot_tm[self.latest_slot(m) - self.tap]
        assert stamp == exp_stamp, f"cycle {self.cycle}: beat {k} stamp {stamp} != {exp_stamp}"
        last_word = m + (1 if self.width8 else 0)
        self.latencies.append(tm - self.slot_tm[self.latest_slot(last_word)])
        self.expect_idx += 1
        self.beats_got += 1

    def plan_entry(self, m):
        """Pick the flit that starts at word m for a receiver that enters DATA between its beats."""
        model = self.model
        if (not model.word_payload or model.word_slot_pos != 0 or self.tx_mode != MODE_DATA
                or len(self.beats_taken) < 10):
            return
        self.entry["first"] = m
        if self.entry["blank"]:
            self.blank_first += 1
            self.blank_next = 0
            self.blank_first_beat(m, entry=True)
            self.entry["after"] = len(self.beats_taken)
        elif self.entry.get("inside"):
            # DATA by the last word of the first beat, so the whole flit is delivered
            self.entry["after"] = len(self.beats_taken) - 1
        else:
            self.entry["after"] = len(self.beats_taken) + 1

    async def step(self):
        entry = self.entry
        if entry is not None and entry.get("first") is not None:
            # the mode changes in the cycle the second beat's first word leaves deskew, or at 8
            # lanes optionally the first beat's second word
            if entry.get("inside"):
                word = entry["first"] + 1
            else:
                word = entry["first"] + (2 if self.width8 else 1)
            if self.present_cycle.get(word, -10) + 2 == self.cycle:
                self.rx_mode = MODE_DATA
        self.drive()
        await ReadOnly()
        self.sample()
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        assert self.cycle < self.watchdog, "watchdog: cycle limit reached"

    async def steps(self, n):
        for _ in range(n):
            await self.step()

    async def until(self, cond, limit, what):
        for _ in range(limit):
            if cond():
                return
            await self.step()
        raise AssertionError(f"cycle {self.cycle}: timed out waiting for {what}")

    async def reset(self, cycles=4):
        dut = self.dut
        dut.rst_n.value = 0
        for _ in range(cycles):
            self.tx_mode = MODE_OFF
            self.rx_mode = MODE_OFF
            self.drive()
            dut.phy_rx_valid.value = 0
            await ReadOnly()
            assert int(dut.lt_beat_ready.value) == 0
            assert int(dut.lr_beat_valid.value) == 0
            assert int(dut.dk_valid.value) == 0
            assert int(dut.lt_time_stamp_valid.value) == 0
            await RisingEdge(dut.clk)
            self.cycle += 1
        dut.rst_n.value = 1
        self.reset_state()
        self.configure()

    def configure(self):
        dut = self.dut
        dut.tx_map.value = self.tx_map
        dut.rx_map.value = self.rx_map
        dut.tx_reverse.value = int(self.reverse)
        dut.rx_reverse.value = int(self.reverse)
        dut.tx_width8.value = int(self.width8)
        dut.rx_width8.value = int(self.width8)
        dut.marker_period.value = self.period
        dut.lane_fail_limit.value = self.limit
        self.align_tap()

    def align_tap(self):
        """The stamp tap rule of the deskew, applied at an alignment onto the current map."""
        top = max(self.skew[l] for l in self.mapped)
        delay = {l: top - self.skew[l] for l in self.mapped}
        known = [l for l in self.mapped if l in self.offsets]
        if known:
            self.tap = min(2, max(0, self.offsets[known[0]] + delay[known[0]]))
        else:
            self.tap = max(delay.values())
        for l in self.mapped:
            self.offsets[l] = self.tap - delay[l]

    async def train(self):
        self.tx_mode = MODE_ALIGN
        await self.steps(5)
        self.rx_mode = MODE_ALIGN
        await self.until(lambda: int(self.dut.dk_aligned.value), 400, "dk_aligned")
        failed = int(self.dut.dk_lane_failed.value)
        assert failed == 0, f"lanes failed in training: {failed:#x}"

    async def start_data(self, tx_first=False):
        if tx_first:
            self.tx_mode = MODE_DATA
            self.offer = True
            await self.steps(self.rng.randint(1, 60))
            self.rx_mode = MODE_DATA
        else:
            self.rx_mode = MODE_DATA
            await self.steps(self.rng.randint(0, 20))
            self.tx_mode = MODE_DATA
            self.offer = True

    async def drain(self):
        await self.until(lambda: self.source_pos >= len(self.source), 40000, "source empty")
        self.offer = False
        await self.until(lambda: self.expect_idx >= len(self.beats_taken), 3000,
                         "all beats delivered")
        await self.steps(20)
        assert self.expect_idx == len(self.beats_taken)

    def choose_map(self):
        """The receiver's map: the first good lanes in the order of self.pick."""
        good = sorted((l for l in range(LANES) if l not in self.dead), key=self.pick)
        if len(good) < 16:
            self.width8 = True
        self.rx_map = 0
        for l in good[: 8 if self.width8 else 16]:
            self.rx_map |= 1 << l
        self.tx_map = 0
        for l in range(LANES):
            if (self.rx_map >> l) & 1:
                self.tx_map |= 1 << self.tx_lane(l)
        self.mapped = [l for l in range(LANES) if (self.rx_map >> l) & 1]

    async def retrain(self):
        """What the ltsm does on a failed lane: ALIGN, new map, realign, DATA."""
        self.tx_mode = MODE_ALIGN
        self.rx_mode = MODE_ALIGN
        await self.until(lambda: not self.model.data_frame, 400, "end of the DATA frame")
        await self.steps(4)
        self.choose_map()
        self.configure()
        await self.steps(2)
        assert int(self.dut.dk_aligned.value) == 0, "still aligned after a map change"
        await self.until(lambda: int(self.dut.dk_aligned.value), 400, "dk_aligned")
        self.check_on = True
        self.resync = True
        await self.start_data(tx_first=self.rng.random() < 0.5)


def start(dut):
    cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())
    dut.rst_n.value = 0
    dut.test_clear.value = 0


async def run_data(dut, rng, cfg, flits=150, tx_first=False):
    cfg["allow_late_start"] = tx_first
    link = Link(dut, rng, cfg)
    await link.reset()
    await link.train()
    link.add_flits(flits, time_every=cfg.get("time_every", 0))
    await link.start_data(tx_first)
    await link.drain()
    assert int(dut.dk_lane_failed.value) == 0
    assert link.marker_err_pulses == 0
    assert link.drop_pulses == 0, f"{link.drop_pulses} beats dropped"
    assert set(link.latencies) == {3}, f"receive latency {sorted(set(link.latencies))}"
    return link


@cocotb.test()
async def lane_maps_and_skew(dut):
    """Every kind of map, skew 0 to 2 per lane, gaps on ready and valid."""
    rng = random.Random(11)
    start(dut)
    cases = [
        dict(),
        dict(reverse=True),
        dict(dead={5: "stuck0"}),
        dict(dead={0: "random", 17: "stuck1"}, reverse=True),
        dict(dead={8: "random", 9: "stuck0"}),
        dict(width8=True),
        dict(width8=True, reverse=True, dead={2: "random"}),
        dict(width8=True, pick=lambda x: -x, dead={1: "stuck1", 12: "random", 13: "stuck0"}),
    ]
    for k, case in enumerate(cases):
        cfg = dict(case)
        cfg["skew"] = [rng.randint(0, 2) for _ in range(LANES)]
        cfg["p_ready"] = 0.9
        cfg["p_valid"] = 0.85
        cfg["p_flit"] = 0.8
        cfg["period"] = rng.choice([32, 64, 256])
        cfg["time_every"] = 5
        link = await run_data(dut, rng, cfg, flits=120, tx_first=bool(k % 2))
        dut._log.info("case %d: %d beats, %d stamps, skew %s", k, link.beats_got,
                      link.stamps_checked, cfg["skew"])
        assert link.stamps_checked > 0


@cocotb.test()
async def lane_skew_sweep(dut):
    """Each lane alone at skew 1 and 2, and the two-word extremes."""
    rng = random.Random(12)
    start(dut)
    patterns = []
    for lane in range(0, LANES, 3):
        for s in (1, 2):
            skew = [0] * LANES
            skew[lane] = s
            patterns.append(skew)
    patterns.append([2] * LANES)
    patterns.append([2 * (l % 2) for l in range(LANES)])
    patterns.append([2 if l < 9 else 0 for l in range(LANES)])
    for skew in patterns:
        cfg = dict(skew=skew, p_ready=0.95, p_valid=0.95, period=32)
        await run_data(dut, rng, cfg, flits=24)
    # three words of skew on one mapped lane is more than deskew absorbs
    skew = [0] * LANES
    skew[7] = 3
    link = Link(dut, rng, dict(skew=skew, p_valid=0.95))
    await link.reset()
    link.tx_mode = MODE_ALIGN
    link.rx_mode = MODE_ALIGN
    for _ in range(300):
        await link.step()
        assert not int(dut.dk_aligned.value), "aligned with three words of skew"
        assert not int(dut.dk_valid.value)


@cocotb.test()
async def lane_latency(dut):
    """Receive latency at zero skew without gaps, 16 and 8 lanes."""
    rng = random.Random(13)
    start(dut)
    results = {}
    for width8 in (False, True):
        cfg = dict(width8=width8, period=64)
        link = await run_data(dut, rng, cfg, flits=40)
        results[8 if width8 else 16] = (min(link.latencies), max(link.latencies))
    dut._log.info("receive latency from the last word at the PHY to lr_beat_valid: %s", results)
    assert results[16] == (3, 3)
    assert results[8] == (3, 3)


@cocotb.test()
async def lane_test_mode(dut):
    """PRBS checker counts exactly the injected bit errors per lane."""
    rng = random.Random(14)
    start(dut)
    for reverse in (False, True):
        cfg = dict(reverse=reverse, dead={4: "random", 11: "stuck0"},
                   skew=[rng.randint(0, 2) for _ in range(LANES)], p_ready=0.9, p_valid=0.9)
        link = Link(dut, rng, cfg)
        await link.reset()
        link.tx_mode = MODE_TEST
        await link.steps(3)
        link.rx_mode = MODE_TEST
        await link.steps(120)
        link.test_clear = 1
        await link.step()
        link.test_clear = 0
        await link.steps(4)
        expected = [0] * LANES
        base = len(link.tx_words) + 8
        for _ in range(40):
            m = base + rng.randint(0, 300)
            lane = rng.choice([l for l in range(LANES) if l not in link.dead])
            mask = 0
            for _ in range(rng.randint(1, 3)):
                mask |= 1 << rng.randint(0, 63)
            link.word_errors[(m, lane)] = link.word_errors.get((m, lane), 0) ^ mask
        # one bad marker, which must cost nothing
        link.marker_errors[(link.markers_sent + 4, 7)] = lambda w: w ^ (1 << 40)
        await link.until(lambda: link.slot_next > base + 340, 2000, "error window")
        await link.steps(10)
        for (m, lane), mask in link.word_errors.items():
            if not link.tx_marker[m]:
                expected[lane] += bin(mask).count("1")
        counts = int(dut.lr_test_err.value)
        seen = int(dut.dk_lane_seen.value)
        ids = int(dut.dk_lane_id.value)
        for l in range(LANES):
            got = (counts >> (16 * l)) & 0xFFFF
            if l in link.dead:
                assert not (seen >> l) & 1, f"dead lane {l} seen"
                assert got == 0, f"dead lane {l} counted {got}"
                continue
            assert (seen >> l) & 1, f"lane {l} not seen"
            assert (ids >> (5 * l)) & 0x1F == link.tx_lane(l), f"lane {l} id"
            assert got == expected[l], f"lane {l}: {got} errors, expected {expected[l]}"
        dut._log.info("test mode reverse=%s: errors %s", reverse, expected)
        # a lane that turns to noise saturates its counter and loses its sighting
        noisy = 9
        link.dead[noisy] = "random"
        await link.until(lambda: link.slot_next > base + 340 + 2200, 4000, "saturation")
        await link.steps(10)
        counts = int(dut.lr_test_err.value)
        assert (counts >> (16 * noisy)) & 0xFFFF == 0xFFFF, "counter did not saturate"
        assert not (int(dut.dk_lane_seen.value) >> noisy) & 1, "noisy lane still seen"
        for l in range(LANES):
            if l not in link.dead:
                assert (counts >> (16 * l)) & 0xFFFF == expected[l], f"lane {l} moved"


@cocotb.test()
async def lane_test_clear_timing(dut):
    """Lane test count latency and the exact edge of ls_test_clear."""
    rng = random.Random(19)
    start(dut)
    link = Link(dut, rng, dict(skew=[rng.randint(0, 2) for _ in range(LANES)]))
    await link.reset()
    link.tx_mode = MODE_TEST
    link.rx_mode = MODE_TEST
    await link.steps(60)

    def data_slot(lane, slot):
        # TEST frames are 17 words long, so later markers follow the last one
        m = slot - link.skew[lane]
        if m < len(link.tx_marker):
            return m >= 0 and not link.tx_marker[m]
        last = max(i for i, marker in enumerate(link.tx_marker) if marker)
        return (m - last) % 17 != 0

    # one error, and the cycle in which the count shows it
    slot = link.slot_next + 3
    while not data_slot(2, slot):
        slot += 1
    link.word_errors[(slot - link.skew[2], 2)] = 1 << 11
    while True:
        await link.step()
        if (int(dut.lr_test_err.value) >> 32) & 0xFFFF:
            break
        assert link.cycle < 200, "count never moved"
    shown = int(dut.tm_mono.value)
    assert shown - link.slot_tm[slot] == 5, f"count after {shown - link.slot_tm[slot]} cycles"

    # errors presented two and one cycles before the clear
    slot = link.slot_next + 4
    while not (data_slot(4, slot) and data_slot(5, slot + 1)):
        slot += 1
    link.word_errors[(slot - link.skew[4], 4)] = 0b111
    link.word_errors[(slot + 1 - link.skew[5], 5)] = 0b11
    await link.until(lambda: link.slot_next == slot, 100, "error slot")
    await link.steps(2)
    link.test_clear = 1
    await link.step()
    link.test_clear = 0
    await link.steps(10)
    counts = int(dut.lr_test_err.value)
    for l in range(LANES):
        want = 2 if l == 5 else 0
        assert (counts >> (16 * l)) & 0xFFFF == want, f"lane {l} after clear"


@cocotb.test()
async def lane_marker_errors(dut):
    """A single bad marker costs one event; cfg_lane_fail_limit in a row fail the lane."""
    rng = random.Random(15)
    start(dut)
    for width8, limit in ((False, 3), (True, 2), (False, 1)):
        cfg = dict(width8=width8, limit=limit, period=32, p_ready=0.95, p_valid=0.9,
                   skew=[rng.randint(0, 2) for _ in range(LANES)])
        link = Link(dut, rng, cfg)
        await link.reset()
        await link.train()
        link.add_flits(400)
        await link.start_data()
        await link.steps(100)
        lanes = list(link.mapped)
        rng.shuffle(lanes)
        first = link.markers_sent + 3
        # isolated errors on several lanes, limit - 1 in a row on one
        plan = {}
        plan[(first, lanes[0])] = lambda w: w ^ (1 << 3)
        plan[(first + 2, lanes[1])] = lambda w: w ^ (1 << 50)
        plan[(first + 2, lanes[2])] = lambda w: w ^ (1 << 25)
        plan[(first + 4, lanes[0])] = lambda w: 0x0123456789ABCDEF
        events = {first, first + 2, first + 4}
        for j in range(limit - 1):
            plan[(first + 6 + j, lanes[3])] = lambda w: w ^ (1 << 17)
            events.add(first + 6 + j)
        link.marker_errors = plan
        last = max(o for o, _ in plan)
        await link.until(lambda: link.slot_next > 0 and
                         link.tx_marker_ordinal[link.slot_next - 1] > last + 1, 4000, "window")
        await link.steps(10)
        bad_events = len(events)
        assert link.marker_err_pulses == bad_events, \
            f"{link.marker_err_pulses} marker error events, expected {bad_events}"
        expect_failed = 0
        for lane in lanes:
            run = 0
            for ordinal in range(first, last + 1):
                run = run + 1 if (ordinal, lane) in plan else 0
                if run >= limit:
                    expect_failed |= 1 << lane
        assert int(dut.dk_lane_failed.value) == expect_failed, "lanes failed"
        if expect_failed:
            await link.drain()
            continue
        # now limit in a row on one lane, and a missing marker counts as bad
        first = link.markers_sent + 3
        victim = lanes[4]
        plan = {}
        for j in range(limit):
            plan[(first + j, victim)] = (lambda w: w ^ (1 << 60)) if j % 2 else \
                (lambda w: rng.getrandbits(64))
        link.marker_errors.update(plan)
        await link.until(lambda: int(dut.dk_lane_failed.value) != 0, 4000, "lane failure")
        assert int(dut.dk_lane_failed.value) == 1 << victim
        await link.drain()
        assert int(dut.dk_lane_failed.value) == 1 << victim
        assert int(dut.dk_aligned.value)


@cocotb.test()
async def lane_reset_in_traffic(dut):
    """Reset in mid-DATA, then train again and carry data intact."""
    rng = random.Random(16)
    start(dut)
    cfg = dict(skew=[rng.randint(0, 2) for _ in range(LANES)], p_ready=0.9, p_valid=0.9,
               period=64, reverse=True, dead={6: "random"})
    link = Link(dut, rng, cfg)
    await link.reset()
    await link.train()
    link.add_flits(300)
    await link.start_data()
    await link.steps(rng.randint(150, 300))
    assert link.beats_got
    await link.reset(cycles=3)
    await link.train()
    link.add_flits(60)
    await link.start_data(tx_first=False)
    await link.drain()
    # straight into DATA in the first cycle after reset, with no ALIGN frames
    await link.steps(rng.randint(20, 200))
    await link.reset(cycles=2)
    link.resync = True
    link.tx_mode = MODE_DATA
    link.rx_mode = MODE_DATA
    link.offer = True
    link.add_flits(200)
    await link.until(lambda: int(dut.dk_aligned.value), 1000, "dk_aligned in DATA")
    await link.drain()
    assert link.beats_got > 100


@cocotb.test()
async def lane_far_restart(dut):
    """The far transmitter restarts its frames while the receiver sits aligned in ALIGN."""
    rng = random.Random(20)
    start(dut)
    for period in (256, 8):
        cfg = dict(skew=[rng.randint(0, 2) for _ in range(LANES)], p_ready=0.9, p_valid=0.9,
                   period=period, dead={3: "stuck1"})
        link = Link(dut, rng, cfg)
        await link.reset()
        await link.train()
        await link.steps(rng.randint(5, 40))
        link.tx_mode = MODE_OFF
        await link.steps(rng.randint(3, 9))
        link.tx_mode = MODE_ALIGN
        # the new frames either land on a marker position and are simply
        # followed, or alignment drops and is found again
        dropped = False
        for _ in range(150):
            await link.step()
            dropped = dropped or not int(dut.dk_aligned.value)
        await link.until(lambda: int(dut.dk_aligned.value), 400, "aligned again")
        assert dropped or period < 16, "alignment kept across a restart"
        assert link.marker_err_pulses >= 1 or not dropped
        assert int(dut.dk_lane_failed.value) == 0
        link.marker_err_pulses = 0
        link.add_flits(100)
        await link.start_data()
        await link.drain()
        assert link.marker_err_pulses == 0


@cocotb.test()
async def lane_random_configs(dut):
    """Random maps, widths, marker periods, skews and gap rates."""
    rng = random.Random(18)
    start(dut)
    for k in range(40):
        dead = {}
        for lane in rng.sample(range(LANES), rng.choice([0, 0, 1, 2, 3, 5])):
            dead[lane] = rng.choice(["stuck0", "stuck1", "random"])
        good = LANES - len(dead)
        cfg = dict(
            dead=dead,
            reverse=rng.random() < 0.5,
            width8=good < 16 or rng.random() < 0.3,
            skew=[rng.randint(0, 2) for _ in range(LANES)],
            period=rng.choice([4, 8, 12, 16, 20, 32, 64, 128, 256]),
            p_ready=rng.choice([1.0, 0.9, 0.7]),
            p_valid=rng.choice([1.0, 0.9, 0.7]),
            p_flit=rng.choice([1.0, 0.8, 0.5]),
            time_every=rng.choice([0, 3, 7]),
        )
        if rng.random() < 0.5:
            cfg["pick"] = lambda x, r=rng.random(): (x * 7 + int(r * 18)) % LANES
        link = await run_data(dut, rng, cfg, flits=60, tx_first=rng.random() < 0.5)
        dut._log.info("random %d: period %d width %d dead %s reverse %s, %d beats", k,
                      cfg["period"], 8 if cfg["width8"] else 16, dead, cfg["reverse"],
                      link.beats_got)


@cocotb.test()
async def lane_repair_and_degrade(dut):
    """A mapped lane dies, the link retrains onto a spare, then degrades to 8 lanes."""
    rng = random.Random(17)
    start(dut)
    cfg = dict(skew=[rng.randint(0, 2) for _ in range(LANES)], p_ready=0.9, p_valid=0.9,
               period=64, limit=2, reverse=True)
    link = Link(dut, rng, cfg)
    await link.reset()
    await link.train()
    link.add_flits(3000)
    await link.start_data()
    await link.steps(300)
    for round_victims in ([link.mapped[5]], [link.mapped[0], link.mapped[9]]):
        got_before = link.beats_got
        mask = 0
        for lane in round_victims:
            link.dead[lane] = "random"
            mask |= 1 << lane
        link.check_on = False
        await link.until(lambda: (int(dut.dk_lane_failed.value) & mask) == mask, 2000,
                         "lane failure")
        assert int(dut.dk_lane_failed.value) == mask
        await link.retrain()
        await link.steps(400)
        assert link.beats_got > got_before + 100
        dut._log.info("after losing %s: width %d, map %#x", round_victims,
                      8 if link.width8 else 16, link.rx_map)
    assert link.width8
    link.source = link.source[: link.source_pos + 200 + link.source_pos % 2]
    await link.drain()


@cocotb.test()
async def lane_stamp_tap(dut):
    """Stamps stay on the earliest lane of the link-up map through repairs, degrades and reversal."""
    rng = random.Random(24)
    start(dut)
    deskew = dut.u_deskew
    # skews, lanes that fail in each round, and the stamp tap after each alignment
    cases = [
        # the earliest lane fails and a late spare replaces it, then a degrade to 8 lanes
        (dict(skew=[0] + [1] * 15 + [2, 2]), [[0], [3, 4]], [1, 2, 1]),
        # the same with lane reversal
        (dict(skew=[0] + [1] * 15 + [2, 2], reverse=True), [[0], [3, 4]], [1, 2, 1]),
        # a degrade onto the 8 latest lanes
        (dict(skew=[2] * 8 + [0] + [1] * 9), [[9, 10, 11]], [2, 2]),
        # the latest lanes fail, so the new map is earlier
        (dict(skew=[1] * 4 + [0] * 12 + [1, 1]), [[0, 1], [2, 3]], [1, 1, 0]),
        # a repair onto a spare that is later than every mapped lane
        (dict(skew=[0] * 16 + [2, 2]), [[5], [6]], [0, 2, 2]),
        # random skews with the earliest mapped lane failing each round
        (dict(skew=[rng.randint(0, 2) for _ in range(LANES)]), None, None),
    ]
    for case, rounds, taps in cases:
        cfg = dict(case, p_ready=0.9, p_valid=0.9, period=64, limit=2)
        link = Link(dut, rng, cfg)
        await link.reset()
        await link.train()
        seen = [int(deskew.stamp_tap_reg.value)]
        assert seen[0] == link.tap, f"tap {seen[0]} at link up, rule {link.tap}"
        link.add_flits(3000)
        await link.start_data()
        await link.steps(300)
        if rounds is None:
            rounds = []
            for _ in range(2):
                alive = [l for l in link.mapped if [l] not in rounds]
                rounds.append([min(alive, key=lambda l: (link.skew[l], l))])
        for victims in rounds:
            got_before = link.beats_got
            mask = 0
            for lane in victims:
                link.dead[lane] = "random"
                mask |= 1 << lane
            link.check_on = False
            await link.until(lambda: (int(dut.dk_lane_failed.value) & mask) == mask, 2000,
                             "lane failure")
            await link.retrain()
            await link.steps(400)
            assert link.beats_got > got_before + 100
            seen.append(int(deskew.stamp_tap_reg.value))
            assert seen[-1] == link.tap, f"tap {seen[-1]} after losing {victims}, rule {link.tap}"
        dut._log.info("skew %s reverse %s: taps %s, width %d", cfg["skew"], link.reverse, seen,
                      8 if link.width8 else 16)
        if taps is not None:
            assert seen == taps, f"taps {seen}, expected {taps}"
        link.source = link.source[: link.source_pos + 200 + link.source_pos % 2]
        await link.drain()


@cocotb.test()
async def lane_filler_error(dut):
    """One damaged filler word in an empty flit slot, in either beat position, at 16 and 8 lanes."""
    rng = random.Random(19)
    start(dut)
    for width8 in (False, True):
        cfg = dict(width8=width8, period=64, p_ready=0.95, p_valid=0.9, p_flit=0.5,
                   skew=[rng.randint(0, 2) for _ in range(LANES)])
        link = Link(dut, rng, cfg)
        await link.reset()
        await link.train()
        link.add_flits(400)
        link.filler_damage = [False, True] * 6
        await link.start_data()
        await link.drain()
        assert not link.filler_damage, f"{len(link.filler_damage)} damaged fillers not placed"
        assert link.fillers_damaged == 12
        assert link.beats_got == 800 + 6
        assert link.drop_pulses == 6 and not link.drops_expected, \
            f"{link.drop_pulses} beats dropped, {len(link.drops_expected)} expected drops missing"
        assert set(link.latencies) == {3}, f"receive latency {sorted(set(link.latencies))}"
        assert int(dut.dk_lane_failed.value) == 0 and link.marker_err_pulses == 0
        dut._log.info("filler errors at %d lanes: %d beats, %d damaged fillers, %d dropped",
                      8 if width8 else 16, link.beats_got, link.fillers_damaged,
                      link.drop_pulses)


@cocotb.test()
async def lane_filler_first_beat(dut):
    """A flit whose first beat arrives as filler: its second beat is dropped and counted."""
    rng = random.Random(21)
    start(dut)
    for width8 in (False, True):
        cfg = dict(width8=width8, period=64, p_ready=0.95, p_valid=0.9, p_flit=0.7,
                   skew=[rng.randint(0, 2) for _ in range(LANES)])
        link = Link(dut, rng, cfg)
        await link.reset()
        await link.train()
        link.add_flits(300)
        link.blank_first = 8
        await link.start_data()
        await link.drain()
        assert link.blanked == 8, f"{link.blanked} first beats blanked"
        assert link.beats_got == 600 - 16
        assert link.drop_pulses == 8 and not link.drops_expected, \
            f"{link.drop_pulses} beats dropped, {len(link.drops_expected)} expected drops missing"
        assert set(link.latencies) == {3}, f"receive latency {sorted(set(link.latencies))}"
        assert int(dut.dk_lane_failed.value) == 0 and link.marker_err_pulses == 0
        dut._log.info("filler first beats at %d lanes: %d beats, %d dropped",
                      8 if width8 else 16, link.beats_got, link.drop_pulses)



@cocotb.test()
async def lane_entry_between_beats(dut):
    """The receiver enters DATA between the two beats of a flit: the second beat is dropped, and
    counted only when the first beat was filler. At 8 lanes also between the two words of the
    first beat, where both words decide whether it was filler."""
    rng = random.Random(22)
    start(dut)
    cases = [(False, False, True), (False, False, False), (True, False, True), (True, False, False),
             (True, True, True), (True, True, False)]
    for width8, inside, blank in cases:
        link = Link(dut, rng, dict(width8=width8, period=64))
        await link.reset()
        await link.train()
        link.add_flits(60)
        link.entry = dict(blank=blank, inside=inside)
        link.resync = True
        link.tx_mode = MODE_DATA
        link.offer = True
        await link.until(lambda: link.rx_mode == MODE_DATA, 2000, "DATA at the receiver")
        await link.drain()
        assert link.beats_got == len(link.beats_taken) - link.entry["after"], (
            f"{link.beats_got} beats after the entry flit, "
            f"{len(link.beats_taken) - link.entry['after']} expected")
        assert link.drop_pulses == int(blank) and not link.drops_expected, \
            f"{link.drop_pulses} beats dropped with blank={blank}"
        assert set(link.latencies) == {3}, f"receive latency {sorted(set(link.latencies))}"
        dut._log.info("entry %s at %d lanes, first beat %s: %d beats, %d dropped",
                      "inside the first beat" if inside else "between beats",
                      8 if width8 else 16, "filler" if blank else "real", link.beats_got,
                      link.drop_pulses)


@cocotb.test()
async def lane_off_between_beats(dut):
    """The transmitter goes OFF after taking a first beat, as at a link loss: the owed second beat
    still goes out and is delivered, and the zero words start after its flit slot."""
    rng = random.Random(23)
    start(dut)
    cases = [(False, 1), (True, 1), (True, 2), (True, 3)]
    for width8, slot_word in cases:
        link = Link(dut, rng, dict(width8=width8, period=64, p_valid=0.9))
        await link.reset()
        await link.train()
        link.add_flits(60)
        await link.start_data()
        model = link.model
        await link.until(lambda: link.beats_got >= 20 and model.data_frame and not model.marker_next
                         and model.live and model.flit_word == slot_word, 2000, "a flit in its slot")
        link.tx_mode = MODE_OFF
        last = len(link.beats_taken) - 1
        second_index = last if not link.beats_taken[last][1] else last + 1
        await link.until(lambda: len(link.beats_taken) > second_index, 8, "the owed second beat")
        link.offer = False
        await link.until(lambda: model.word == 0, 8, "zero words")
        await link.until(lambda: link.expect_idx > second_index, 40, "the flit delivered")

        # The receiver sees zero words from here and reads them as beats
        link.check_on = False
        await link.steps(4)
        dut._log.info("OFF at slot word %d of %d lanes: %d beats delivered", slot_word,
                      8 if width8 else 16, link.beats_got)


def test_lane():
    extra = [os.path.join(HERE, "abd_lane_tb.v")] + [
        os.path.join(ROOT, "rtl", "checkers", f"{m}_chk.sv")
        for m in ("abd_lane_tx", "abd_deskew", "abd_lane_rx")]
    abd_runner.run(
        toplevel="abd_lane_tb",
        test_module="test_lane",
        filelists=["abd_lane.f"],
        test_dir=HERE,
        build_name="lane_unit",
        extra_sources=extra,
    )
