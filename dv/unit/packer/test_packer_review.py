"""Packer cases of the packing-rate review: slot 14 at 16 lanes, credit at the margin and the hand-over bounds."""
import os
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Timer

import abd_runner
from abd_tb_figure import FigureShortfall
from packer_model import (CLASSES, CC_AR, CC_AW, CC_DATA, CC_RSP, CC_ST0, CT_AR, CT_AW, CT_BDESC, CT_RDESC,
                          DET_SLOT, KIND_SEQ, RUN_CTRL, RUN_IDLE, RUN_RSP, RUN_ST0, RUN_WRITE, SLOT_MASK, SLOT_W,
                          SOURCES, CreditModel, Header, rsp_follow)
from test_packer import Config, PackerEnv

HERE = os.path.dirname(__file__)
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))

HEADER_MASK = (1 << 64) - 1
CREDIT_RETURN_BITS = 0xFF << 20
ITEM_LOW = 24
INDEX_LOW = 48

BOUND_16 = 8
BOUND_8 = 4


def slot_of(data, s):
    return (data >> (64 + SLOT_W * s)) & SLOT_MASK


def item_of(slot):
    return (slot >> ITEM_LOW) & 0xFFFFFF, (slot >> INDEX_LOW) & 0xFF


def runs_of(hdr, reserved):
    """(first slot, end, type) of every run that holds slots, in slot order."""
    room = 14 if (reserved or hdr.det) else 15
    bounds = [(0, hdr.b0), (hdr.b0, hdr.b1), (hdr.b1, room)]
    return [(lo, hi, t) for (lo, hi), t in zip(bounds, hdr.types) if hi > lo and t != RUN_IDLE]


class FarSide:
    """The flits as a receiver reads them: AW with its W burst, R descriptors with their data, stream
    messages of four slots, and the units each class is owed for what arrived."""

    def __init__(self):
        self.aw = []            # (burst, W slots)
        self.ar = 0
        self.w = []             # (burst, index)
        self.w_next = 0
        self.burst = 0
        self.burst_pos = 0
        self.rsp_group = 0
        self.rsp_item = None
        self.rsp_follow = 0
        self.rsp_left = 0
        self.st_slots = [[] for _ in range(4)]
        self.st_next = [0] * 4
        self.units = [0] * CLASSES

    def flit(self, data, reserved):
        hdr = Header(data & HEADER_MASK)
        for lo, hi, rtype in runs_of(hdr, reserved):
            for s in range(lo, hi):
                slot = slot_of(data, s)
                if rtype == RUN_CTRL:
                    self._control(slot, s)
                elif rtype == RUN_WRITE:
                    self.w.append(item_of(slot))
                    self.units[CC_DATA] += 1
                elif rtype == RUN_RSP:
                    self._response(slot, s)
                else:
                    self._stream(rtype - RUN_ST0, slot, s)
        self._pair_writes()

    def _control(self, slot, s):
        ctype = slot & 0xF
        if ctype == 0:
            assert slot == 0, f"control slot {s} of type idle is not padding"
            return
        item, index = item_of(slot)
        if ctype == CT_AW:
            assert item == len(self.aw), f"AW {item} arrived as AW number {len(self.aw)}"
            self.aw.append((item, index))
            self.units[CC_AW] += 1
        else:
            assert ctype == CT_AR, f"control slot {s} of type {ctype}"
            assert item == self.ar, f"AR {item} arrived as AR number {self.ar}"
            self.ar += 1
            self.units[CC_AR] += 1

    def _pair_writes(self):
        while self.w_next < len(self.w) and self.burst < len(self.aw):
            item, index = self.w[self.w_next]
            burst, length = self.aw[self.burst]
            assert (item, index) == (burst, self.burst_pos), \
                f"W slot of burst {item} beat {index} read as beat {self.burst_pos} of AW {burst}"
            self.w_next += 1
            self.burst_pos += 1
            if self.burst_pos == length:
                self.burst += 1
                self.burst_pos = 0

    def _response(self, slot, s):
        self.units[CC_RSP] += 1
        item, index = item_of(slot)
        if self.rsp_left == 0:
            ctype = slot & 0xF
            assert ctype in (CT_BDESC, CT_RDESC), f"response slot {s} read as a descriptor is type {ctype}"
            assert item == self.rsp_group, f"descriptor {item} read as descriptor {self.rsp_group}"
            self.rsp_group += 1
            self.rsp_item = item
            self.rsp_follow = self.rsp_left = rsp_follow(slot)
            return
        want = self.rsp_follow - self.rsp_left
        assert (item, index) == (self.rsp_item, want), \
            f"R data of group {item} beat {index} read as beat {want} of descriptor {self.rsp_item}"
        self.rsp_left -= 1

    def _stream(self, k, slot, s):
        if not self.st_slots[k]:
            self.units[CC_ST0 + k] += 1
        self.st_slots[k].append(item_of(slot))
        if len(self.st_slots[k]) == 4:
            want = [(self.st_next[k], i) for i in range(4)]
            assert self.st_slots[k] == want, f"stream {k} message assembled from {self.st_slots[k]}"
            self.st_next[k] += 1
            self.st_slots[k] = []


class ReviewEnv(PackerEnv):
    """PackerEnv with linked slot contents, a scheduled deterministic source, waits counted from
    acceptance, stable offers and credit checked against the value a decision could see."""

    def __init__(self, dut, cfg, seed):
        super().__init__(dut, cfg, seed)
        self.far = FarSide()
        self.items = Counter()
        self.accepts = deque()
        self.waits = []
        self.det_next = cfg.det_start
        self.phase_waits = Counter()
        self.cases = Counter()
        self.classify_phase = None
        self.offer = None
        self.visible = {}
        self.used = [0] * CLASSES
        self.handovers = []     # (count, cycle, carries a message)
        self.placed_in = []     # (acceptance cycle, count of the flit that carried it)

    # Slot contents name their message and position
    def _linked(self, nibble, item, index):
        v = self._slot(nibble) & ~(((1 << 32) - 1) << ITEM_LOW)
        return v | (item << ITEM_LOW) | (index << INDEX_LOW)

    def _next_item(self, name):
        n = self.items[name]
        self.items[name] += 1
        return n

    def _burst(self):
        cfg, rng = self.cfg, self.rng
        b = self._next_item("aw")
        length = rng.randint(*cfg.burst)
        self.q_aw.append(self._linked(CT_AW, b, length))
        for i in range(length):
            self.q_w.append((self._linked(rng.getrandbits(4), b, i), rng.random() < cfg.strobe_rate))

    def _rsp_group(self, data):
        g = self._next_item("rsp")
        if data == 0 and self.rng.random() < 0.5:
            self.q_rsp.append((self._linked(CT_BDESC, g, 0), False))
            return
        desc = self._linked(CT_RDESC, g, 0) & ~(0x3F << 116) & ((1 << 122) - 1)
        self.q_rsp.append((desc | (data << 116), False))
        for i in range(data):
            self.q_rsp.append((self._linked(self.rng.getrandbits(4), g, i), True))

    def _add_work(self):
        cfg, rng = self.cfg, self.rng
        sat = cfg.saturate
        for _ in range(4):
            if (sat[0] and len(self.q_aw) < 8) or (sat[1] and len(self.q_w) < 40):
                self._burst()
        if not sat[0] and not sat[1] and rng.random() < max(cfg.rate[0], cfg.rate[1]):
            self._burst()
        if cfg.reads and ((sat[0] and len(self.q_ar) < 8) or (not sat[0] and rng.random() < cfg.rate[0])):
            self.q_ar.append(self._linked(CT_AR, self._next_item("ar"), 0))
        if sat[2]:
            while len(self.q_rsp) < 40:
                self._rsp_group(rng.randint(*cfg.rsp_data))
        elif rng.random() < cfg.rate[2]:
            self._rsp_group(rng.randint(0, 8))
        for k in range(4):
            if sat[3 + k]:
                messages = max(0, 40 - len(self.q_st[k]) + 3) // 4
            else:
                messages = int(rng.random() < cfg.rate[3 + k])
            for _ in range(messages):
                m = self._next_item(f"st{k}")
                for i in range(4):
                    self.q_st[k].append(self._linked(rng.getrandbits(4), m, i))
        if cfg.det_gap and not self.q_det and self.cycle >= self.det_next:
            self.q_det.append((self.rng.getrandbits(128), self.rng.getrandbits(16), self.rng.getrandbits(32)))

    def _period(self):
        return len(self.cfg.ready_pattern) if self.cfg.ready_pattern else 1

    async def step(self, feed):
        # Units granted so far, as cr_avail of the coming cycle shows them
        self.visible[self.cycle + 1] = [self.credits.avail[c] + self.used[c] for c in range(CLASSES)]
        self.visible.pop(self.cycle - 4, None)
        await super().step(feed)

    def _sample(self, active, full, ready, flush):
        d = self.dut
        valid = int(d.pk_flit_valid.value)
        kind = int(d.pk_flit_kind.value) if valid else None
        data = int(d.pk_flit_data.value) if valid else None
        deadline = int(d.pk_flit_deadline.value) if valid else 0
        accepted = self.dt_offer and int(d.pk_dt_ready.value)
        handover = valid and ready
        seq_offer = valid and kind == KIND_SEQ

        if seq_offer:
            self._check_offer(data, deadline)
            if self.cfg.width8:
                self._check_tentative(data)
        # Phase 0 is the cycle in which the waiting flit leaves, phase 1 any cycle before it
        if accepted:
            self.accepts.append(self.cycle)
            self.det_next = self.cycle + self.rng.choice(self.cfg.det_gap)
            if seq_offer:
                self._classify(data, 0 if handover else 1)
            else:
                self.classify_phase = 1
        elif seq_offer and self.classify_phase is not None:
            self._classify(data, self.classify_phase)
            self.classify_phase = None
        elif seq_offer and not handover and self.cfg.det_aim and not self.q_det \
                and self.cycle + 1 - self.last_det_accept >= 8:
            self._aim(data)

        count = len(self.flits)
        super()._sample(active, full, ready, flush)
        if seq_offer:
            self.offer = None if handover else (data, deadline)
        if flush:
            # Slots lost in a flush leave gaps that only the per-source model tracks
            self.offer = None
            self.accepts.clear()
            self.far = None
        if len(self.flits) == count:
            return

        res = self.flits[-1]
        index = self.seq_index - 1
        if self.far:
            self.far.flit(data, index % 4 == 0)
        self.handovers.append((index, self.cycle, res.det))
        for c in range(CLASSES):
            self.used[c] += res.use[c]
        # The last decision for this flit came in the cycle before at the latest, and it saw cr_avail of
        # the cycle before that
        seen = self.visible.get(self.cycle - 2)
        if seen is not None:
            for c in range(CLASSES):
                assert self.used[c] <= seen[c], \
                    f"class {c}: {self.used[c]} units charged by cycle {self.cycle}, " \
                    f"{seen[c]} visible to any decision before it"
        if res.det:
            accepted_at = self.accepts.popleft()
            wait = self.cycle - accepted_at
            self.waits.append(wait)
            self.phase_waits[(accepted_at % self._period(), wait)] += 1
            self.placed_in.append((accepted_at, index))

    def _aim(self, data):
        """Send a message in the next cycle at a waiting flit whose slot 14 is of a kind asked for, in
        whichever phase has had fewer so far."""
        kind = self._slot14_kind(data)[0]
        if kind not in self.cfg.det_aim:
            return
        pattern = self.cfg.ready_pattern
        leaves = pattern[(self.cycle + 1) % len(pattern)]
        if leaves == (self.cases[(kind, 0)] <= self.cases[(kind, 1)]):
            self.det_next = self.cycle + 1

    def _check_offer(self, data, deadline):
        """An offered flit keeps its content, apart from the credit return and a message that takes an
        empty slot 14 (or, at 8 lanes, the tentative one)."""
        if self.offer is None:
            return
        old, old_deadline = self.offer
        old_masked, new_masked = old & ~CREDIT_RETURN_BITS, data & ~CREDIT_RETURN_BITS
        if old_masked == new_masked:
            assert deadline == old_deadline, "deadline of an offered flit changed"
            return
        was, now = Header(old & HEADER_MASK), Header(data & HEADER_MASK)
        assert not was.det and now.det, "offered flit changed without taking a message"
        fields = (0x1 << 28) | (0xFFFF << 30) | (0xFF << 46)
        assert (old_masked & ~fields) & ((1 << (64 + SLOT_W * DET_SLOT)) - 1) == \
            (new_masked & ~fields) & ((1 << (64 + SLOT_W * DET_SLOT)) - 1), \
            "offered flit changed outside slot 14 and its header fields"
        for b_old, b_new in ((was.b0, now.b0), (was.b1, now.b1)):
            assert b_new == b_old or (b_old == 15 and b_new == 14), f"run end {b_old} became {b_new}"
        if not self.cfg.width8:
            assert slot_of(old, DET_SLOT) == 0, \
                f"16 lanes: slot 14 of an offered flit held a slot ({slot_of(old, DET_SLOT):#x}) and was given up"
        assert old_deadline == 0

    def _check_tentative(self, data):
        hdr = Header(data & HEADER_MASK)
        if self.seq_index % 4 == 0 or hdr.det:
            return
        last = [t for lo, hi, t in runs_of(hdr, False) if lo <= DET_SLOT < hi]
        assert not (last == [RUN_CTRL] and slot_of(data, DET_SLOT)), "8 lanes: control run ends at a tentative slot 14"

    def _classify(self, data, phase):
        self.cases[("any", phase)] += 1
        name, own = self._slot14_kind(data)
        self.cases[(name, phase)] += 1
        if own:
            self.cases[("own", phase)] += 1

    def _slot14_kind(self, data):
        """What slot 14 of the oldest flit not handed over holds, and whether it is a run of its own."""
        hdr = Header(data & HEADER_MASK)
        if self.seq_index % 4 == 0 or hdr.det:
            return "free", False
        covering = [(lo, hi, t) for lo, hi, t in runs_of(hdr, False) if lo <= DET_SLOT < hi]
        if not covering:
            return "empty", False
        lo, hi, rtype = covering[0]
        slot = slot_of(data, DET_SLOT)
        own = lo == DET_SLOT
        if rtype == RUN_CTRL:
            return {CT_AW: "aw", CT_AR: "ar"}.get(slot & 0xF, "empty"), own
        if rtype == RUN_WRITE:
            return "w", own
        if rtype == RUN_RSP:
            left = self.exp.rem
            for rlo, rhi, t in runs_of(hdr, False):
                if t != RUN_RSP:
                    continue
                for s in range(rlo, rhi):
                    if left == 0:
                        kind = "rdesc" if slot_of(data, s) & 0xF == CT_RDESC else "bdesc"
                        left = rsp_follow(slot_of(data, s))
                    else:
                        kind = "rdata"
                        left -= 1
            return kind, own
        k = rtype - RUN_ST0
        before = sum(min(rhi, DET_SLOT) - rlo for rlo, rhi, t in runs_of(hdr, False) if t == rtype and rlo < DET_SLOT)
        return ("st_start" if (self.exp.st_delivered[k] + before) % 4 == 0 else "st_middle"), own

    def check_charges(self):
        """Units charged per class against what the far side received."""
        assert self.used == self.far.units, f"charged {self.used}, received {self.far.units}"

    def log_cases(self, label):
        names = sorted({n for n, _ in self.cases})
        text = ", ".join(f"{n} {self.cases[(n, 0)]}/{self.cases[(n, 1)]}" for n in names)
        self.dut._log.info("%s: slot 14 of the waiting flit at acceptance (hand-over cycle/earlier): %s", label, text)


def review_config(**kw):
    base = dict(rate=[0.0] * SOURCES, offer=[1.0] * SOURCES, credits=[1000] * CLASSES, return_rate=1.0,
                ready_pattern=[1, 0], det_gap=None, det_start=30, burst=(1, 16), reads=True, det_aim=())
    base.update(kw)
    return Config(**base)


def start_clock(dut):
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())


async def review_start(dut, cfg, seed):
    start_clock(dut)
    env = ReviewEnv(dut, cfg, seed)
    await env.reset()
    return env


async def leave_read_only(dut):
    # Reset goes low before the next edge, so the checkers never see a running packer reset mid-cycle
    await Timer(1, unit="ps")
    dut.rst_n.value = 0


async def fresh_env(dut, cfg, seed):
    """A new environment on the running clock, after a reset of the packer."""
    await leave_read_only(dut)
    env = ReviewEnv(dut, cfg, seed)
    await env.reset()
    return env


async def run_phase(env, cycles, **kw):
    env.cfg.__dict__.update(kw)
    await env.run(cycles=cycles, drain=False)


async def settle(env, credits):
    """Empty the packer, then give every class new credit, so that no flit planned before sees it."""
    env.cfg.saturate = [False] * SOURCES
    env.cfg.rate = [0.0] * SOURCES
    await env.drain()
    env.credits = CreditModel(env.rng, credits)


def sat(*sources):
    flags = [False] * SOURCES
    for s in sources:
        flags[s] = True
    return flags


# Finding 14: a message accepted while slot 14 of the waiting flit is taken

SLOT14_KINDS = ("st_start", "rdesc", "aw", "own")


@cocotb.test()
async def slot14_message_behind_waiting_flit(dut):
    """16 lanes: messages accepted in the hand-over cycle and in an earlier cycle of a flit whose slot 14
    is a stream message start, an R descriptor, an AW or a run of its own. Every source keeps its order,
    the far side assembles every message, burst and read, and charges match deliveries. The wait bound
    is left to the bound tests, because the replay unit here also skips slots."""
    cfg = review_config(det_gap=[8, 9, 10, 11])
    env = await review_start(dut, cfg, 41)

    # Stream messages cut at slot 14
    await run_phase(env, 2500, saturate=sat(4, 5, 6), weights=[1, 1, 1, 1, 2, 3, 1],
                    rate=[0.05, 0.0, 0.05, 0.0, 0.0, 0.0, 0.0])

    # Short response groups
    await run_phase(env, 2500, saturate=sat(2, 5), weights=[1, 1, 1, 1, 1, 2, 1], rsp_data=(0, 3),
                    rate=[0.05, 0.0, 0.0, 0.1, 0.0, 0.0, 0.1])

    # AW credit coming back a unit or two at a time, so that AW reach late runs. Such flits are rare, so
    # messages are sent only at them, and the replay unit skips some slots so that they wait long enough.
    await settle(env, [2, 1000, 13, 13, 2, 2, 2, 2])
    await run_phase(env, 12000, saturate=sat(0, 2, 3, 4, 5, 6), reads=False, burst=(1, 1), return_rate=0.3,
                    rsp_data=(0, 12), weights=[1] * SOURCES, det_aim=("aw",), det_gap=[1 << 30],
                    ready_pattern=[1, 0, 0, 1, 0, 0, 0])
    env.det_next = env.cycle

    # Runs cut short by credit
    await settle(env, [3, 3, 13, 13, 2, 2, 2, 2])
    await run_phase(env, 6000, saturate=sat(1, 2, 3, 4, 5, 6), reads=False, burst=(1, 16), return_rate=0.5,
                    rate=[0.3] + [0.0] * 6, rsp_data=(0, 12), weights=[1, 2, 3, 1, 2, 1, 4], det_aim=(),
                    ready_pattern=[1, 0], det_gap=[8, 9, 10, 11])

    env.cfg.saturate = [False] * SOURCES
    env.cfg.det_gap = None
    env.credits.return_all()
    env.cfg.return_rate = 1.0
    await env.drain()
    env.check_charges()
    env.log_cases("slot 14")
    dut._log.info("slot 14: %d messages, wait max %d cycles", len(env.waits), max(env.waits))
    missing = [(n, p) for n in SLOT14_KINDS for p in (0, 1) if not env.cases[(n, p)]]
    assert not missing, f"cases not reached: {missing}"


# Finding 15: credit at zero, one and two units under back-to-back decisions

CLASS_SOURCE = {CC_AW: 0, CC_AR: 0, CC_DATA: 1, CC_RSP: 2, CC_ST0: 3, CC_ST0 + 1: 4, CC_ST0 + 2: 5,
                CC_ST0 + 3: 6}


class HeldCredits(CreditModel):
    """Classes under test get no returns except the units the test gives, the others get every unit back
    in the cycle after its use."""

    def __init__(self, rng, initial, held):
        super().__init__(rng, initial)
        self.held = set(held)

    def step(self, rate):
        for c in range(CLASSES):
            if c not in self.held:
                self.avail[c] += self.outstanding[c]
                self.outstanding[c] = 0

    def give(self, c, units=1):
        self.avail[c] += units
        self.outstanding[c] -= units


async def credit_case(dut, tight, level, gaps):
    source = CLASS_SOURCE[tight]
    filler = 4 if source != 4 else 5
    weights = [1] * SOURCES
    weights[source] = 8
    credits = [1000] * CLASSES
    credits[tight] = level
    cfg = review_config(saturate=sat(source, filler), weights=weights, reads=tight == CC_AR,
                        burst=(8, 16) if tight == CC_DATA else (1, 3), rsp_data=(0, 4), credits=credits)
    await leave_read_only(dut)
    env = ReviewEnv(dut, cfg, 100 * tight + level)
    env.credits = HeldCredits(env.rng, credits, [tight])
    await env.reset()

    # Withheld
    await env.run(cycles=80, drain=False)
    held = env.used[tight]
    assert held == level, f"class {tight}: {held} units used of {level} held"

    # One unit at a time
    given = 0
    for gap in gaps:
        env.credits.give(tight)
        given += 1
        await env.run(cycles=gap, drain=False)
    await env.run(cycles=60, drain=False)
    dut._log.info("credit class %d at %d units: %d used while held, %d of %d given units used", tight, level,
                  held, env.used[tight] - held, given)
    assert env.used[tight] == level + given, f"class {tight}: {env.used[tight]} used of {level + given}"


@cocotb.test()
async def credit_zero_one_two_units(dut):
    """Each credit class at zero, one and two units with its source saturated and favoured, returns held
    back and then given one unit at a time at gaps of one to five cycles. No flit is charged more than
    the units a decision could see, and every unit given is used."""
    start_clock(dut)
    gaps = [1, 1, 2, 1, 3, 1, 4, 2, 1, 5, 1, 1, 2, 3, 1, 2, 4, 1, 1, 1]
    for tight in range(CLASSES):
        for level in (0, 1, 2):
            await credit_case(dut, tight, level, gaps)


@cocotb.test()
async def credit_all_classes_one_unit(dut):
    """Every class at one unit, all sources saturated, one unit of a random class returned at a time."""
    cfg = review_config(saturate=[True] * SOURCES, credits=[1] * CLASSES, rsp_data=(0, 6), burst=(1, 8))
    start_clock(dut)
    env = ReviewEnv(dut, cfg, 43)
    env.credits = HeldCredits(env.rng, cfg.credits, range(CLASSES))
    await env.reset()
    given = [1] * CLASSES
    for _ in range(1500):
        await env.step(feed=True)
        c = env.rng.randrange(CLASSES)
        if env.credits.outstanding[c] and env.rng.random() < 0.6:
            env.credits.give(c)
            given[c] += 1
    dut._log.info("all classes at one unit: used %s of given %s", env.used, given)
    assert all(u > 10 for u in env.used), f"a class made no progress: {env.used}"


@cocotb.test()
async def credit_after_flush(dut):
    """Flushes while a favoured source places its last units: after each, its class starts from zero and
    gets units one at a time, and no flit is charged beyond them."""
    start_clock(dut)
    for tight in (CC_AW, CC_DATA, CC_ST0 + 1):
        source = CLASS_SOURCE[tight]
        weights = [1] * SOURCES
        weights[source] = 8
        credits = [1000] * CLASSES
        credits[tight] = 2
        cfg = review_config(saturate=sat(source, 4 if source != 4 else 5), weights=weights, reads=False,
                            burst=(8, 16) if tight == CC_DATA else (1, 3), credits=credits)
        await leave_read_only(dut)
        env = ReviewEnv(dut, cfg, 60 + tight)
        env.credits = HeldCredits(env.rng, credits, [tight])
        await env.reset()
        flushes = 0
        for round_ in range(12):
            for _ in range(env.rng.randint(2, 12)):
                env.credits.give(tight)
                await env.run(cycles=env.rng.randint(1, 3), drain=False)
            env.cfg.credits[tight] = 0
            await env.flush_link(idle=env.rng.randint(0, 4))
            flushes += 1
            before = env.used[tight]
            await env.run(cycles=30, drain=False)
            assert env.used[tight] == before, f"class {tight} charged after a flush with no credit"
        dut._log.info("credit after flush, class %d: %d flushes, %d units used", tight, flushes, env.used[tight])


# Hand-over bound and three-run flits at both widths

def load_configs(width8):
    period = [1, 0, 0, 0] if width8 else [1, 0]
    gaps = [16, 17, 18, 19] if width8 else [8, 9, 10, 11]
    common = dict(ready_pattern=period, det_gap=gaps, width8=width8)
    loads = [
        ("two saturated sources", review_config(saturate=sat(2, 6), **common)),
        ("all saturated", review_config(saturate=[True] * SOURCES, weights=[1, 3, 2, 1, 2, 4, 3], **common)),
        ("three-run mix", review_config(saturate=[True] * SOURCES, return_whole=True,
                                         credits=[1000, 1000, 6, 6, 1, 1, 1, 1], rsp_data=(4, 40), **common)),
    ]
    # At 8 lanes the bound covers only messages with a flit on its way
    if not width8:
        loads.append(("random sources", review_config(rate=[0.2, 0.2, 0.15, 0.1, 0.1, 0.1, 0.1],
                                                      offer=[0.8] * SOURCES, **common)))
    return loads


async def handover_bound(dut, width8, bound, seed):
    label = "8 lanes" if width8 else "16 lanes"
    worst = {}
    start_clock(dut)
    for name, cfg in load_configs(width8):
        env = await fresh_env(dut, cfg, seed)
        await env.run(cycles=3000, drain=False)
        env.cfg.det_gap = None
        await env.run(cycles=40, drain=False)
        worst[name] = max(env.waits)
        spread = sorted(env.phase_waits.items())
        dut._log.info("%s, %s: %d messages, wait from acceptance max %d cycles, (phase, wait): count %s",
                      label, name, len(env.waits), worst[name], spread)
        seed += 1
    over = {n: w for n, w in worst.items() if w > bound}
    assert not over, f"{label}: waits over {bound} cycles: {over}"


@cocotb.test()
async def handover_bound_16_lanes(dut):
    """16 lanes, four loads: a message is handed over within 8 cycles of acceptance."""
    await handover_bound(dut, False, BOUND_16, 44)


@cocotb.test()
async def handover_bound_8_lanes(dut):
    """8 lanes, the same loads: a message is handed over within 4 cycles of acceptance."""
    await handover_bound(dut, True, BOUND_8, 48)


@cocotb.test()
async def three_runs_every_flit_time_8_lanes(dut):
    """8 lanes, no two sources can fill a flit: a flit leaves in every flit time and carries three runs."""
    cfg = review_config(saturate=[True] * SOURCES, return_whole=True, credits=[1000, 1000, 6, 6, 1, 1, 1, 1],
                        rsp_data=(4, 40), ready_pattern=[1, 0, 0, 0], width8=True)
    env = await review_start(dut, cfg, 52)
    await env.run(cycles=400, drain=False)
    first_flit, first_cycle = len(env.flits), env.cycle
    await env.run(cycles=2000, drain=False)
    steady = env.flits[first_flit:]
    slots = (env.cycle - first_cycle) // 4
    three = sum(1 for r in steady if r.runs == 3)
    filled = sum(r.filled for r in steady) / max(1, sum(r.room for r in steady))
    dut._log.info("three runs, 8 lanes: %d flits in %d flit times, %d with three runs, slots filled %.3f",
                  len(steady), slots, three, filled)
    assert len(steady) >= slots - 1, f"{len(steady)} flits in {slots} flit times"
    assert three >= 0.9 * len(steady), f"{three} of {len(steady)} flits with three runs"


# Credit returned just before a closing decision

@cocotb.test(expect_error=FigureShortfall)
async def credit_return_reaches_closing_decision(dut):
    """16 lanes, a flit every second cycle with AW and AR only, the response source saturated and its class
    at zero. Units that cr_avail first shows in the cycle before a closing decision go into the flit that
    decision closes, three cycles later, and units it first shows in a closing decision's own cycle go into
    the next flit, four cycles later. Expected to fail: the first are handed over after five cycles in
    every trial and the second after four or six, so a returned unit can reach a flit one flit later than
    the Credits and Arbitration rules gave. The Credits rule now gives cr_avail of two cycles before,
    which allows both."""
    credits = [1000] * CLASSES
    credits[CC_RSP] = 0
    cfg = review_config(saturate=sat(0, 2), credits=credits, rsp_data=(0, 4))
    start_clock(dut)
    env = ReviewEnv(dut, cfg, 23)
    env.credits = HeldCredits(env.rng, credits, [CC_RSP])
    await env.reset()
    await env.run(cycles=60, drain=False)
    assert env.used[CC_RSP] == 0, f"{env.used[CC_RSP]} response units used with none given"

    # Hand-overs and so closing decisions fall in even cycles
    delays = {1: Counter(), 0: Counter()}
    for trial in range(40):
        phase = trial % 2
        await env.run(cycles=1 + (env.cycle + phase) % 2, drain=False)
        shown = env.cycle + 1
        flits = len(env.flits)
        env.credits.give(CC_RSP, 4)
        while not any(res.use[CC_RSP] for res in env.flits[flits:]):
            assert env.cycle < shown + 20, f"units shown in cycle {shown} not used"
            await env.run(cycles=1, drain=False)
        delays[shown % 2][env.cycle - shown] += 1
        await env.run(cycles=10, drain=False)
    dut._log.info("cycles from cr_avail showing response units to their hand-over, shown in odd cycles %s, "
                  "in even cycles %s", dict(delays[1]), dict(delays[0]))
    if set(delays[0]) != {4}:
        raise FigureShortfall(f"units shown in even cycles handed over after {dict(delays[0])} cycles")
    if set(delays[1]) != {3}:
        raise FigureShortfall(f"units shown in odd cycles handed over after {dict(delays[1])} cycles")


# Finding 17: reserved slots at the full deterministic rate

@cocotb.test()
async def reserved_slots_at_full_rate(dut):
    """16 lanes, every source saturated, one message every 8 cycles with the phase moved on now and then.
    A message goes into the next reserved flit whenever that flit is handed over within 8 cycles of
    acceptance, so in steady state no reserved slot leaves empty."""
    gaps = [8] * 7 + [9]
    cfg = review_config(saturate=[True] * SOURCES, weights=[1, 3, 2, 1, 2, 4, 3], det_gap=gaps)
    env = await review_start(dut, cfg, 53)
    await env.run(cycles=6000, drain=False)
    env.cfg.det_gap = None
    await env.run(cycles=40, drain=False)

    handed = {count: cycle for count, cycle, _ in env.handovers}
    steady = [h for h in env.handovers if 100 <= h[1] <= env.cycle - 60]
    reserved = [h for h in steady if h[0] % 4 == 0]
    empty = [h for h in reserved if not h[2]]
    elsewhere = [p for p in env.placed_in if p[1] % 4 and 100 <= p[0] <= env.cycle - 60]
    missed = []
    for accepted_at, count in env.placed_in:
        if not 100 <= accepted_at <= env.cycle - 60:
            continue
        # Taken by the reserved flit offered in the acceptance cycle
        if count % 4 == 0 and handed[count] == accepted_at:
            continue
        reach = [c for c, cycle, _ in env.handovers if c % 4 == 0 and accepted_at < cycle <= accepted_at + BOUND_16]
        if reach and count != reach[0]:
            missed.append((accepted_at, count, reach[0], handed[reach[0]]))
    dut._log.info("full rate: %d messages, %d reserved flits, %d sent with slot 14 empty, %d messages in "
                  "other flits, %d that passed over a reserved flit in reach, wait max %d", len(env.waits),
                  len(reserved), len(empty), len(elsewhere), len(missed), max(env.waits))
    assert not missed, f"messages not in the reserved flit handed over within 8 cycles: {missed[:6]}"
    assert max(env.waits) <= BOUND_16


def test_packer_review():
    abd_runner.run(
        toplevel="abd_packer",
        test_module="test_packer_review",
        filelists=["abd_packer.f"],
        test_dir=HERE,
        build_name="packer_review",
        extra_sources=[os.path.join(ROOT, "rtl", "checkers", "abd_packer_chk.sv")],
    )




