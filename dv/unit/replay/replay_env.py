"""Python packers, a lossy link and the checks of the replay testbench."""
import random
import zlib
from collections import deque

from cocotb.triggers import ReadOnly, RisingEdge

HALF_BITS = 992
HALF_MASK = (1 << HALF_BITS) - 1
SLOT_BITS = 128
SLOTS = 15
HDR_MASK = (1 << 64) - 1

KIND_NULL, KIND_SEQ, KIND_TIME = 0, 1, 2

# Header fields the replay unit fills in as a flit leaves
FILLED = (0xFF << 10) | (1 << 18) | (1 << 19) | (1 << 29)

# Status vector of the testbench wrapper
ST_BEAT_VALID, ST_BEAT_FIRST, ST_BEAT_TIME, ST_FLIT_READY, ST_FULL = 0, 1, 2, 3, 4
ST_RETRAIN, ST_REPLAY, ST_TIMEOUT, ST_FLIT_SENT = 5, 6, 7, 8
ST_RX_FLIT, ST_RX_CR, ST_RX_DET, ST_RX_TIME, ST_CRC_ERR, ST_NAK_SENT = 9, 10, 11, 12, 13, 14
ST_MY_NAK, ST_MY_NAK_ID, ST_NO_PROGRESS = 15, 16, 17

# Slot classes
SC_IDLE, SC_WDATA, SC_RDATA, SC_DET = 0, 5, 6, 12

CYCLE_NS = 3
TIME_INC = CYCLE_NS << 16
UNITS_PER_CYCLE = CYCLE_NS * 16


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def crc_half(half):
    return zlib.crc32(half.to_bytes(124, "little"))


def header_of(content):
    h = content & HDR_MASK
    return {
        "kind": field(h, 0, 2), "seq": field(h, 2, 8), "ack": field(h, 10, 8),
        "nak": field(h, 18, 1), "nak_id": field(h, 19, 1), "cr_class": field(h, 20, 3),
        "cr_count": field(h, 23, 5), "det": field(h, 28, 1), "late": field(h, 29, 1),
        "launch": field(h, 30, 16), "b0": field(h, 46, 4), "b1": field(h, 50, 4),
        "t0": field(h, 54, 3), "t1": field(h, 57, 3), "t2": field(h, 60, 3),
    }


def slot_classes(content, seq, owed=0):
    """Slot classes of an accepted flit from the run map, and the R data slots still owed
    by the last R descriptor after it (response stream parse)."""
    hdr = header_of(content)
    used = 14 if (hdr["det"] or seq % 4 == 0) else 15
    classes = []
    for s in range(SLOTS):
        slot = field(content, 64 + SLOT_BITS * s, SLOT_BITS)
        if s == 14 and used == 14:
            classes.append(SC_DET if hdr["det"] else SC_IDLE)
            continue
        if s < hdr["b0"]:
            run = hdr["t0"]
        elif s < hdr["b1"]:
            run = hdr["t1"]
        elif s < used:
            run = hdr["t2"]
        else:
            run = 0
        if run == 0:
            classes.append(SC_IDLE)
        elif run == 1:
            control = slot & 0xF
            classes.append(control if control in (1, 2) else SC_IDLE)
        elif run == 2:
            classes.append(SC_WDATA)
        elif run == 3:
            if owed:
                classes.append(SC_RDATA)
                owed -= 1
            else:
                control = slot & 0xF
                classes.append(control if control in (3, 4) else SC_IDLE)
                owed = field(slot, 116, 6) if control == 4 else 0
        else:
            classes.append(8 + run - 4)
    return classes, owed


def pack_classes(classes):
    value = 0
    for s, c in enumerate(classes):
        value |= c << (4 * s)
    return value


def late_due(tm, deadline):
    """Late when tm_mono in 1/16 ns is at or past the deadline, signed 32-bit difference."""
    diff = (((tm >> 12) & 0xFFFFFFFF) - deadline) & 0xFFFFFFFF
    return diff < (1 << 31)


class LaneGrid:
    """Beat acceptance of lane transmit: a flit slot of 2 words at 16 lanes or 4 at 8 lanes.

    A first beat is taken only at the start of a slot, and the second only at the next beat word
    of a slot whose first beat was taken. At 8 lanes a beat takes two words. A marker word after
    every `period` data words moves the slots by one cycle against the clock.
    """

    def __init__(self, words, phase=0, period=20):
        self.words = words
        self.phase = phase
        self.period = period
        self.live = False

    def position(self, cycle):
        word = (cycle - self.phase) % (self.period + 1)
        return None if word == self.period else word % self.words

    def __call__(self, cycle):
        pos = self.position(cycle)
        if pos is None:
            return False
        if pos == 0:
            return True
        if self.words == 4 and pos != 2:
            return False
        return self.live

    def observe(self, cycle, valid):
        if self.position(cycle) == 0:
            self.live = bool(valid)


class Flit:
    def __init__(self, kind, content, deadline=0):
        self.kind = kind
        self.content = content
        self.deadline = deadline
        self.index = None


class Rule:
    """Corrupts the flits for which match(info) holds, at most `times` of them."""

    def __init__(self, match, times=1, half=None):
        self.match = match
        self.times = times
        self.half = half
        self.hits = 0


class Side:
    def __init__(self, env, name, rng):
        self.env = env
        self.name = name
        self.rng = rng
        dut = env.dut
        self.h = {n: getattr(dut, f"{name}_{n}") for n in (
            "ls_active", "ls_link_init", "ls_flush", "ls_retrain", "cfg_replay_timeout",
            "cfg_replay_limit", "cfg_retrain_limit", "pk_flit_valid", "pk_flit_kind",
            "pk_flit_data", "pk_flit_deadline", "tm_mono", "lt_beat_ready", "lr_beat_valid", "lr_beat_data",
            "lr_beat_first", "lr_beat_stamp", "rp_beat_data", "rx_flit_slots", "rx_flit_types",
            "rx_cr_ret_class", "rx_cr_ret_count", "rx_det_msg", "rx_det_release", "rx_det_late",
            "rx_time_payload", "rx_time_stamp", "status", "rx_my_ack_seq")}
        self.tm_base = 0
        self.rate = 0.5
        self.det_rate = 0.1
        self.det_slack_cycles = 2000
        self.time_period = 150
        self.ready_fn = lambda cycle: True
        self.generate = True
        self.force_det = None
        self.counts = {"replay": 0, "timeout": 0, "retrain": 0, "crc_err": 0, "nak": 0,
                       "flit_sent": 0, "stuck_request": 0}
        self.full_seen = 0
        self.status = 0
        self.ready_driven = 1
        self.ready_history = deque(maxlen=8)
        self.offer_at = set()
        self.handed = {}
        self.new_session()

    def new_session(self):
        self.sent = []
        self.sent_time = []
        self.offer = None
        self.offer_driven = False
        self.seq_hold = False
        self.next_time = self.env.cycle + self.rng.randint(20, self.time_period)
        self.delivered = 0
        self.rsp_owed = 0
        self.pending_time = deque()

    def tm(self, cycle):
        return (self.tm_base + cycle * TIME_INC) & ((1 << 64) - 1)

    def units(self, cycle):
        return (self.tm(cycle) >> 12) & 0xFFFFFFFF

    # Packer model
    def make_seq(self):
        rng = self.rng
        seq = len(self.sent) % 256
        det = rng.random() < self.det_rate if self.force_det is None else self.force_det
        hdr = KIND_SEQ
        if rng.random() < 0.5:
            hdr |= rng.randrange(8) << 20 | rng.randrange(1, 32) << 23
        deadline = 0
        if det:
            deadline = (self.units(self.env.cycle) + self.det_slack_cycles * UNITS_PER_CYCLE)
            deadline &= 0xFFFFFFFF
            hdr |= 1 << 28 | rng.getrandbits(16) << 30
        used = 14 if (det or seq % 4 == 0) else 15
        b0 = rng.randint(0, used)
        b1 = rng.randint(b0, used)
        if rng.random() < 0.05:
            # A map that breaks the packing rules still decodes by the same comparisons
            b0 = rng.randrange(16)
            b1 = rng.randrange(16)
        hdr |= b0 << 46 | b1 << 50
        hdr |= rng.randrange(8) << 54 | rng.randrange(8) << 57 | rng.randrange(8) << 60
        slots = rng.getrandbits(SLOT_BITS * SLOTS)
        return Flit(KIND_SEQ, hdr | slots << 64, deadline)

    def make_time(self):
        payload = self.rng.getrandbits(256)
        return Flit(KIND_TIME, KIND_TIME | payload << 64)

    def drive(self):
        env = self.env
        cycle = env.cycle
        self.h["tm_mono"].value = self.tm(cycle)
        ready = int(bool(self.ready_fn(cycle)))
        if ready != self.ready_driven:
            self.h["lt_beat_ready"].value = ready
            self.ready_driven = ready
        self.ready_history.append(ready)
        if self.offer is None and cycle in self.offer_at and env.link_up:
            self.offer = self.make_seq()
            self.h["pk_flit_kind"].value = self.offer.kind
            self.h["pk_flit_data"].value = self.offer.content
            self.h["pk_flit_deadline"].value = self.offer.deadline
        if self.offer is None and self.generate and env.link_up:
            full = (self.status >> ST_FULL) & 1
            if cycle >= self.next_time:
                self.offer = self.make_time()
                self.next_time = cycle + self.time_period + self.rng.randint(0, 30)
            elif not full and not self.seq_hold and self.rng.random() < self.rate:
                self.offer = self.make_seq()
            if self.offer is not None:
                self.h["pk_flit_kind"].value = self.offer.kind
                self.h["pk_flit_data"].value = self.offer.content
                self.h["pk_flit_deadline"].value = self.offer.deadline
        self.seq_hold = False
        valid = int(self.offer is not None)
        if valid != self.offer_driven:
            self.h["pk_flit_valid"].value = valid
            self.offer_driven = valid

    def drop_offer(self):
        self.offer = None
        self.h["pk_flit_valid"].value = 0
        self.offer_driven = False

    def sample(self):
        env = self.env
        st = int(self.h["status"].value)
        self.status = st
        observe = getattr(self.ready_fn, "observe", None)
        if observe is not None:
            observe(env.cycle, st & 1)
        if self.offer is not None and (st >> ST_FLIT_READY) & 1:
            flit = self.offer
            if flit.kind == KIND_SEQ:
                self.handed[len(self.sent)] = env.cycle
                assert not (st >> ST_FULL) & 1, f"{self.name}: sequenced flit offered while full"
                flit.index = len(self.sent)
                self.sent.append(flit)
                self.seq_hold = True
            else:
                self.sent_time.append(flit)
            self.offer = None
        if (st >> ST_FULL) & 1:
            self.full_seen += 1
        for key, bit in (("replay", ST_REPLAY), ("timeout", ST_TIMEOUT), ("retrain", ST_RETRAIN),
                         ("crc_err", ST_CRC_ERR), ("nak", ST_NAK_SENT),
                         ("flit_sent", ST_FLIT_SENT)):
            if (st >> bit) & 1:
                self.counts[key] += 1
                env.log_event(self.name, key)
        if (st >> ST_RETRAIN) & 1 and (st >> ST_NO_PROGRESS) & 1:
            # The link unit takes the link down on this request
            self.counts["stuck_request"] += 1
            env.log_event(self.name, "stuck_request")
        if (st >> ST_RX_FLIT) & 1:
            self.check_rx_flit(st)
        if (st >> ST_RX_TIME) & 1:
            self.check_rx_time()

    def check_rx_flit(self, st):
        far = self.env.far(self)
        assert self.delivered < len(far.sent), f"{self.name}: flit accepted that was never sent"
        flit = far.sent[self.delivered]
        seq = flit.index % 256
        slots = self.h["rx_flit_slots"].value.to_unsigned()
        assert slots == flit.content >> 64, (
            f"{self.name}: flit {flit.index} accepted with wrong slots (lost, duplicated or "
            f"reordered)")
        types = self.h["rx_flit_types"].value.to_unsigned()
        classes, self.rsp_owed = slot_classes(flit.content, seq, self.rsp_owed)
        assert types == pack_classes(classes), (
            f"{self.name}: slot classes of flit {flit.index}")
        hdr = header_of(flit.content)
        has_cr = bool((st >> ST_RX_CR) & 1)
        assert has_cr == (hdr["cr_count"] != 0), f"{self.name}: credit return valid"
        if has_cr:
            assert int(self.h["rx_cr_ret_class"].value) == hdr["cr_class"]
            assert int(self.h["rx_cr_ret_count"].value) == hdr["cr_count"]
        has_det = bool((st >> ST_RX_DET) & 1)
        assert has_det == bool(hdr["det"]), f"{self.name}: det valid of flit {flit.index}"
        if has_det:
            msg = self.h["rx_det_msg"].value.to_unsigned()
            assert msg == field(flit.content, 64 + SLOT_BITS * 14, SLOT_BITS)
            assert int(self.h["rx_det_release"].value) == hdr["launch"]
            late = int(self.h["rx_det_late"].value)
            wire = self.env.link_to(self).late_bits.get(flit.index, set())
            assert late in wire, f"{self.name}: late bit {late} of flit {flit.index} not sent"
            self.env.det_delivered.append((self.name, flit.index, late))
        self.delivered += 1

    def check_rx_time(self):
        link = self.env.link_to(self)
        assert link.time_expect, f"{self.name}: time flit delivered that was not expected"
        payload, stamp = link.time_expect.popleft()
        got_stamp = self.h["rx_time_stamp"].value.to_unsigned()
        assert got_stamp == stamp, (
            f"{self.name}: time flit at cycle {self.env.cycle}: stamp {got_stamp:#x} "
            f"expected {stamp:#x}, left {len(link.time_expect)}")
        assert self.h["rx_time_payload"].value.to_unsigned() == payload
        assert self.h["rx_time_stamp"].value.to_unsigned() == stamp
        self.env.time_delivered += 1


class Link:
    """Fixed latency, one beat a cycle, corrupting the flits that a rule picks."""

    def __init__(self, env, src, dst, latency=8):
        self.env = env
        self.src = src
        self.dst = dst
        self.latency = latency
        self.queue = deque()
        self.rules = []
        self.lr_valid = 0
        self.late_bits = {}
        self.time_expect = deque()
        self.new_session()

    def new_session(self):
        self.queue.clear()
        self.next_new = 0
        self.transmissions = {}
        self.head = None
        self.corrupt_half = None
        self.corrupted = 0
        self.rx_head = None
        self.late_bits = {}
        self.time_expect.clear()
        self.first_sent = {}
        self.head_index = None
        self.time_count = 0
        self.resent = {}
        self.seq_log = []
        self.nak_out = []
        self.bad_arrivals = []
        self.nak_arrivals = []

    def sample(self):
        st = self.src.status
        if not (st & 1) or not self.src.ready_driven:
            return
        env = self.env
        first = (st >> ST_BEAT_FIRST) & 1
        beat = self.src.h["rp_beat_data"].value.to_unsigned()
        half = beat & HALF_MASK
        assert beat >> HALF_BITS == crc_half(half), f"{self.src.name}: CRC of a sent beat"
        assert bool((st >> ST_BEAT_TIME) & 1) == (
            (self.head if not first else half) & 3 == KIND_TIME), "beat time flag"
        if first:
            self.head = half
            self.on_head(half)
        else:
            assert self.head is not None, f"{self.src.name}: second beat without a first"
            self.on_flit(self.head | half << HALF_BITS)
            self.head = None
        if self.corrupt_half is not None and self.corrupt_half == (0 if first else 1):
            beat ^= 1 << env.rng.randrange(1024)
        corrupted = self.corrupt_half is not None
        if not first:
            self.corrupt_half = None
        self.queue.append((env.cycle + self.latency, beat, first, corrupted))

    def on_head(self, half):
        env = self.env
        hdr = header_of(half)
        info = {"kind": hdr["kind"], "seq": hdr["seq"], "nak": hdr["nak"], "ack": hdr["ack"],
                "cycle": env.cycle, "index": None, "count": 0}
        if hdr["kind"] == KIND_SEQ:
            if hdr["seq"] == self.next_new % 256:
                index = self.next_new
                self.next_new += 1
            else:
                back = (self.next_new - hdr["seq"]) % 256
                assert 0 < back <= 64, f"{self.src.name}: replayed seq {hdr['seq']} outside window"
                index = self.next_new - back
            count = self.transmissions.get(index, 0) + 1
            self.transmissions[index] = count
            info["index"] = index
            info["count"] = count
            self.head_index = index
            self.seq_log.append((env.cycle, index))
            if count == 1:
                self.first_sent[index] = env.cycle
            elif count == 2:
                self.resent[index] = env.cycle
            if hdr["det"]:
                self.check_late(index, hdr["late"])
        if hdr["nak"]:
            self.nak_out.append((env.cycle, hdr["nak_id"], hdr["ack"]))
        self.corrupt_half = None
        for rule in self.rules:
            if rule.hits < rule.times and rule.match(info):
                rule.hits += 1
                self.corrupt_half = rule.half if rule.half is not None else env.rng.randrange(2)
                self.corrupted += 1
                env.log_event(self.src.name, "corrupt", info)
                break

    def check_late(self, index, late):
        """Late bit against the deadline, over the cycles in which the header can be filled."""
        env = self.env
        flit = self.src.sent[index]
        # The header is built in the cycle the beat is loaded, which is the cycle before it is
        # first offered; the lane may then have held it for a few cycles
        history = list(self.src.ready_history)[:-1]
        stalls = 0
        while stalls < len(history) and history[-1 - stalls] == 0:
            stalls += 1
        fills = range(env.cycle - 1 - stalls, env.cycle)
        expect = {late_due(self.src.tm(c), flit.deadline) for c in fills}
        packer_late = header_of(flit.content)["late"]
        expect = {bool(packer_late) or e for e in expect}
        if len(expect) == 1:
            assert bool(late) == expect.pop(), (
                f"{self.src.name}: late bit {late} of flit {index}, deadline {flit.deadline:#x}")
        self.late_bits.setdefault(index, set()).add(late)

    def on_flit(self, content):
        hdr = header_of(content)
        if hdr["kind"] == KIND_SEQ:
            index = self.head_index
            flit = self.src.sent[index]
            want = flit.content | (index % 256) << 2
            assert (content & ~FILLED) == (want & ~FILLED), (
                f"{self.src.name}: flit {index} on the wire differs from the packer's")
        elif hdr["kind"] == KIND_TIME:
            # A time flit taken just as the link stopped never leaves, so skip over such ones
            sent = self.src.sent_time
            while self.time_count < len(sent) and sent[self.time_count].content != (
                    content & ~FILLED):
                self.time_count += 1
            assert self.time_count < len(sent), f"{self.src.name}: time flit never sent"
            self.time_count += 1
        else:
            assert content & ~FILLED == 0, f"{self.src.name}: null flit with content"

    def drive(self):
        env = self.env
        if self.queue and self.queue[0][0] <= env.cycle:
            _, beat, first, corrupted = self.queue.popleft()
            h = self.dst.h
            h["lr_beat_data"].value = beat
            h["lr_beat_first"].value = first
            stamp = self.dst.tm(env.cycle)
            h["lr_beat_stamp"].value = stamp
            if not self.lr_valid:
                h["lr_beat_valid"].value = 1
                self.lr_valid = 1
            if corrupted:
                self.bad_arrivals.append((env.cycle, first))
            if first and not corrupted and (beat >> 18) & 1:
                self.nak_arrivals.append((env.cycle, (beat >> 19) & 1, (beat >> 10) & 0xFF))
            if first:
                self.rx_head = (beat, stamp, corrupted)
            elif self.rx_head is not None:
                head, head_stamp, head_bad = self.rx_head
                self.rx_head = None
                if head & 3 == KIND_TIME and not head_bad and not corrupted:
                    payload = ((head & HALF_MASK) >> 64) & ((1 << 256) - 1)
                    self.time_expect.append((payload, head_stamp))
        elif self.lr_valid:
            self.dst.h["lr_beat_valid"].value = 0
            self.lr_valid = 0


class Env:
    def __init__(self, dut, seed, timeout=200, limit=4, latency=8, retrain_limit=3):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.limit_cycles = 0
        self.link_up = False
        self.events = []
        self.det_delivered = []
        self.time_delivered = 0
        self.a = Side(self, "a", random.Random(seed * 7 + 1))
        self.b = Side(self, "b", random.Random(seed * 7 + 2))
        self.a.tm_base = 0x0000_0FFF_F000_0000 - 400 * TIME_INC
        self.b.tm_base = 0x0000_0123_4000_0000
        self.a2b = Link(self, self.a, self.b, latency)
        self.b2a = Link(self, self.b, self.a, latency)
        self.timeout = timeout
        self.limit = limit
        self.retrain_limit = retrain_limit

    def far(self, side):
        return self.b if side is self.a else self.a

    def link_to(self, side):
        return self.a2b if side is self.b else self.b2a

    def log_event(self, name, key, info=None):
        self.events.append((self.cycle, name, key, info))

    def set_all(self, name, value):
        for side in (self.a, self.b):
            side.h[name].value = value

    async def step(self, count=1):
        for _ in range(count):
            if self.cycle > self.limit_cycles:
                raise AssertionError(f"watchdog: cycle {self.cycle}")
            self.a.drive()
            self.b.drive()
            self.a2b.drive()
            self.b2a.drive()
            await ReadOnly()
            self.a.sample()
            self.b.sample()
            self.a2b.sample()
            self.b2a.sample()
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def reset(self, cycles=4):
        dut = self.dut
        dut.rst_n.value = 0
        self.link_up = False
        for side in (self.a, self.b):
            for name in ("ls_active", "ls_link_init", "ls_flush", "ls_retrain", "pk_flit_valid",
                         "lr_beat_valid", "lr_beat_first"):
                side.h[name].value = 0
            side.h["cfg_replay_timeout"].value = self.timeout
            side.h["cfg_replay_limit"].value = self.limit
            side.h["cfg_retrain_limit"].value = self.retrain_limit
            side.h["lt_beat_ready"].value = 1
            side.ready_driven = 1
            side.offer = None
            side.offer_driven = False
        for link in (self.a2b, self.b2a):
            link.lr_valid = 0
            link.queue.clear()
        for i in range(cycles):
            await RisingEdge(dut.clk)
            self.cycle += 1
            if i > 0:
                await ReadOnly()
                for side in (self.a, self.b):
                    st = int(side.h["status"].value)
                    assert st & ((1 << ST_BEAT_VALID) | (1 << ST_FLIT_READY)) == 0, (
                        f"{side.name}: ready or valid high in reset")
                    assert st & ((1 << ST_RX_FLIT) | (1 << ST_RX_TIME)) == 0
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.cycle += 1

    async def link_init(self):
        """ACTIVE after a full training: sequence numbers restart on both sides."""
        for side in (self.a, self.b):
            side.new_session()
        self.a2b.new_session()
        self.b2a.new_session()
        self.set_all("ls_link_init", 1)
        self.set_all("ls_active", 1)
        self.link_up = True
        await self.step()
        self.set_all("ls_link_init", 0)

    async def start(self, watchdog):
        self.limit_cycles = self.cycle + watchdog
        await self.reset()
        await self.link_init()

    def settled(self):
        return (self.b.delivered == len(self.a.sent) and self.a.delivered == len(self.b.sent)
                and self.a.offer is None and self.b.offer is None)

    async def drain(self, max_cycles=3000):
        for side in (self.a, self.b):
            side.generate = False
        for _ in range(max_cycles):
            await self.step()
            if self.settled():
                break
        # Let the last acks come back
        await self.step(60)
        assert self.settled(), (
            f"not drained: a sent {len(self.a.sent)} b got {self.b.delivered}, "
            f"b sent {len(self.b.sent)} a got {self.a.delivered}")
        for side in (self.a, self.b):
            side.generate = True
        self.dut._log.info("cycle %d: a sent %d %s, b sent %d %s", self.cycle, len(self.a.sent),
                           self.a.counts, len(self.b.sent), self.b.counts)

    async def retrain(self, cycles):
        """RETRAIN on both dies: flits stop, beats already on the wire still arrive."""
        self.set_all("ls_active", 0)
        self.set_all("ls_retrain", 1)
        await self.step(cycles)
        self.set_all("ls_retrain", 0)
        self.set_all("ls_active", 1)

    async def flush(self, cycles=20):
        """Link lost: both dies flush, the wire is cleared, then a new link initialisation."""
        self.link_up = False
        self.set_all("ls_active", 0)
        self.set_all("ls_flush", 1)
        for side in (self.a, self.b):
            side.drop_offer()
        await self.step()
        self.set_all("ls_flush", 0)
        for link in (self.a2b, self.b2a):
            link.queue.clear()
        await self.step(cycles)
        await self.link_init()
