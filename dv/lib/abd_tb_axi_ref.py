"""Second AXI reference model for the two-adapter testbench, with its own far slave and host checks."""
from collections import deque

from abd_tb_axi import (BUS_BYTES, FIXED, INCR, WRAP, OKAY, EXOKAY, SLVERR, DECERR, RESP_NAMES,
                        AxiHost, Burst, FarMemory, beat_lanes, lane_mask)
from abd_tb_env import MEM_SIZE, TbEnv
from abd_tb_model import SIDES, ScoreboardError, other

BURST_TEXT = {FIXED: "FIXED", INCR: "INCR", WRAP: "WRAP", 3: "RESERVED"}
FULL_DATA = (1 << (8 * BUS_BYTES)) - 1


def refused(item):
    """The rows of the slave-side table of refused bursts."""
    size = 1 << item.awsize
    beats = item.beats
    page_offset = item.addr % 4096
    if item.awsize > 6 or item.burst == 3:
        return True
    if beats * size > 256:
        return True
    if item.burst == INCR and (page_offset - page_offset % size) + beats * size > 4096:
        return True
    if item.burst == WRAP and (beats not in (2, 4, 8, 16) or item.addr % size):
        return True
    if item.burst == FIXED and beats > 16:
        return True
    return False


def describe(item):
    kind = "write" if item.write else "read"
    return (f"{kind} #{item.serial} id={item.ident:#x} addr={item.addr:#x} beats={item.beats} "
            f"size={item.size} {BURST_TEXT.get(item.burst, item.burst)}")


def active_bytes(item):
    """(beat, lane, byte address) of every active byte lane of a legal burst, in beat order."""
    out = []
    for beat, address in enumerate(item.addresses()):
        base = address - address % BUS_BYTES
        low, high = beat_lanes(address, item.size)
        for lane in range(low, high):
            out.append((beat, lane, base + lane))
    return out


class Write:
    """What the model keeps of one write that reaches the far memory."""

    __slots__ = ("item", "values", "issue", "done", "landed")

    def __init__(self, item, mask):
        self.item = item
        self.values = {}
        for beat, lane, address in active_bytes(item):
            if (item.strobes[beat] >> lane) & 1:
                # FIXED bursts write one address again and again, and the last beat stays
                self.values[address & mask] = (item.data[beat] >> (8 * lane)) & 0xFF
        self.issue = item.issue_cycle
        self.done = None
        self.landed = None


class Before:
    """One possible value of one byte, by default the one before any write the model has seen."""

    __slots__ = ("values", "done", "item")

    def __init__(self, address, value):
        self.values = {address: value}
        self.done = -1
        self.item = None


class OrderModel:
    """Scoreboard and memory model written from the AXI and bridge rules.

    Every far byte keeps the writes that may be the last to have landed on it,
    counting only writes whose B the host has seen. A write that another one
    follows for sure (the B came before the later issue, or the same ID) drops
    out. A read may return any value of that set, or the value of a write that
    was still open while the read was. At the far memory each request must be
    the next one issued on its channel, with every field and byte unchanged, and
    the host must get back exactly what the far memory answered.
    """

    def __init__(self, env, memories, log):
        self.env = env
        self.log = log
        self.mask = MEM_SIZE - 1
        self.initial = {side: bytes(memories[side]) for side in SIDES}
        self.settled = {side: {} for side in SIDES}
        self.open_writes = {side: [] for side in SIDES}
        self.open_reads = {side: [] for side in SIDES}
        self.outstanding = {(side, write): {} for side in SIDES for write in (False, True)}
        self.to_far = {(side, write): deque() for side in SIDES for write in (False, True)}
        self.far_pending = {side: {} for side in SIDES}
        self.no_link = False
        self.beat_cycles = {side: [] for side in SIDES}
        self.counts = {"refused": 0, "remote": 0, "beats": 0, "error_beats": 0, "reads": 0,
                       "writes": 0, "exact_bytes": 0, "loose_bytes": 0, "exokay": 0}
        self.peak = {(side, kind): 0 for side in SIDES for kind in ("read", "write")}
        self.on_done = lambda item: None
        self.tracked = {side: True for side in SIDES}

    def fail(self, message):
        self.log.error(message)
        raise ScoreboardError(message)

    # Byte sets
    def settled_values(self, side, address):
        writes = self.settled[side].get(address)
        if writes is None:
            return {self.initial[side][address]}
        return {write.values[address] for write in writes}

    def _settle(self, side, write, sure=True):
        table = self.settled[side]
        for address in write.values:
            if not sure:
                table.setdefault(address, [Before(address, self.initial[side][address])]).append(write)
                continue
            kept = [older for older in table.get(address, ())
                    if not (older.done < write.issue
                            or (older.item is not None and older.item.ident == write.item.ident))]
            kept.append(write)
            table[address] = kept

    def _maybe_landed(self, side, record, cycle):
        """A write cut off by a link loss, which may or may not have reached the far memory."""
        if record.done is not None:
            return
        record.done = cycle
        self.open_writes[side].remove(record)
        # A FIXED burst cut short leaves the value of an earlier beat, so every beat is a candidate
        item = record.item
        for beat, lane, address in active_bytes(item):
            if (item.strobes[beat] >> lane) & 1:
                value = (item.data[beat] >> (8 * lane)) & 0xFF
                candidate = Before(address & self.mask, value)
                candidate.done = cycle
                candidate.item = item
                self._settle(side, candidate, sure=False)

    # Reset of one die alone
    def flush(self, reset_side, hosts, window):
        survivor = other(reset_side)
        cycle = hosts[reset_side].cycle
        hosts[reset_side].abandon()
        for write in (False, True):
            for queue in self.outstanding[(reset_side, write)].values():
                for item in queue:
                    item.maybe = True
                    if item.refused:
                        continue
                    if write:
                        self._maybe_landed(survivor, item.record, cycle)
                    else:
                        self.open_reads[survivor].remove(item)
            self.outstanding[(reset_side, write)].clear()
        host = hosts[survivor]
        for write in (False, True):
            for queue in self.outstanding[(survivor, write)].values():
                for item in queue:
                    item.maybe = True
        for item in list(host.aw_queue) + list(host.ar_queue):
            item.maybe = True
        for queue in self.to_far.values():
            for item in queue:
                item.maybe = True

    # Host side
    def issued(self, host, item):
        side = host.name
        far = other(side)
        item.host = side
        item.refused = self.no_link or refused(item)
        item.beat_index = 0
        kind = "write" if item.write else "read"
        self.counts[kind + "s"] += 1
        if item.refused:
            self.counts["refused"] += 1
        else:
            self.counts["remote"] += 1
            self.to_far[(far, item.write)].append(item)
            if item.write:
                item.record = Write(item, self.mask)
                self.open_writes[far].append(item.record)
                for read in self.open_reads[far]:
                    read.later_writes.append(item.record)
            else:
                item.snapshot = {}
                for beat, lane, address in active_bytes(item):
                    address &= self.mask
                    if address not in item.snapshot:
                        item.snapshot[address] = self.settled_values(far, address)
                item.later_writes = list(self.open_writes[far])
                self.open_reads[far].append(item)
        queue = self.outstanding[(side, item.write)].setdefault(item.ident, deque())
        queue.append(item)
        out = host.writes_out if item.write else host.reads_out
        self.peak[(side, kind)] = max(self.peak[(side, kind)], out)

    def write_response(self, host, ident, resp, cycle):
        side = host.name
        queue = self.outstanding[(side, True)].get(ident)
        if not queue:
            self.fail(f"{side}: B id={ident:#x} at cycle {cycle} with no write outstanding on that ID")
        item = queue.popleft()
        if item.w_done_cycle is None:
            self.fail(f"{side}: B for {describe(item)} at cycle {cycle} before its last W beat")
        if getattr(item, "maybe", False) and resp == SLVERR:
            # Ended by the flush, the write may or may not have landed
            if not item.refused:
                self._maybe_landed(other(side), item.record, cycle)
            expect = SLVERR
        elif item.refused:
            expect = SLVERR
        else:
            far_item = getattr(item, "far_item", None)
            if far_item is None or far_item.b_resp is None:
                self.fail(f"{side}: B for {describe(item)} at cycle {cycle} before the far memory "
                          f"answered it")
            expect = far_item.b_resp
            record = item.record
            record.done = cycle
            self.open_writes[other(side)].remove(record)
            if expect in (OKAY, EXOKAY):
                self._settle(other(side), record)
        if resp != expect:
            self.fail(f"{side}: B for {describe(item)} is {RESP_NAMES[resp]}, expected "
                      f"{RESP_NAMES[expect]}")
        if resp == EXOKAY:
            self.counts["exokay"] += 1
        item.resp = resp
        item.done_cycle = cycle
        self.on_done(item)

    def read_beat(self, host, ident, data, resp, last, cycle):
        side = host.name
        queue = self.outstanding[(side, False)].get(ident)
        if not queue:
            self.fail(f"{side}: R id={ident:#x} at cycle {cycle} with no read outstanding on that ID")
        item = queue[0]
        beat = item.beat_index
        what = f"{side}: R beat {beat} of {describe(item)} at cycle {cycle}"
        self.counts["beats"] += 1
        self.beat_cycles[side].append(cycle)
        if last != (beat == item.beats - 1):
            self.fail(f"{what}: RLAST {last}")
        if beat == 0:
            item.flushed = getattr(item, "maybe", False) and resp == SLVERR
        if item.refused or item.flushed:
            if resp != SLVERR or data:
                self.fail(f"{what}: refused read returns {RESP_NAMES[resp]} with data "
                          f"{'zero' if not data else 'not zero'}")
        else:
            far_item = getattr(item, "far_item", None)
            if far_item is None or len(far_item.r_sent) <= beat:
                self.fail(f"{what}: the far memory has not sent that beat yet")
            if beat == 0 and len(far_item.r_sent) < item.beats:
                self.fail(f"{what}: first beat given after {len(far_item.r_sent)} of {item.beats} "
                          f"beats came from the far memory")
            far_data, far_resp = far_item.r_sent[beat]
            if resp != far_resp:
                self.fail(f"{what}: RRESP {RESP_NAMES[resp]}, the far memory sent "
                          f"{RESP_NAMES[far_resp]}")
            if resp in (SLVERR, DECERR):
                self.counts["error_beats"] += 1
            if resp == EXOKAY:
                self.counts["exokay"] += 1
            address = item.addresses()[beat]
            low, high = beat_lanes(address, item.size)
            mask = lane_mask(8 * low, 8 * high)
            if data & ~mask:
                self.fail(f"{what}: data on lanes outside {low}..{high - 1}")
            if (data ^ far_data) & mask:
                lanes = [lane for lane in range(low, high) if ((data ^ far_data) >> (8 * lane)) & 0xFF]
                self.fail(f"{what}: data differs from the far memory's on lanes {lanes[:8]}")
            if far_resp in (OKAY, EXOKAY):
                self._check_bytes(item, beat, data, what)
        item.beat_index += 1
        if last:
            queue.popleft()
            if not item.refused and item in self.open_reads[other(side)]:
                self.open_reads[other(side)].remove(item)
            item.resp = resp
            item.done_cycle = cycle
            self.on_done(item)

    def _check_bytes(self, item, beat, data, what):
        address = item.addresses()[beat]
        base = address - address % BUS_BYTES
        low, high = beat_lanes(address, item.size)
        for lane in range(low, high):
            byte = (base + lane) & self.mask
            value = (data >> (8 * lane)) & 0xFF
            allowed = set(item.snapshot[byte])
            for write in item.later_writes:
                if byte in write.values:
                    allowed.add(write.values[byte])
            if value not in allowed:
                self.fail(f"{what}: byte {base + lane:#x} is {value:#04x}, the model allows "
                          f"{sorted(hex(v) for v in allowed)}")
            self.counts["exact_bytes" if len(allowed) == 1 else "loose_bytes"] += 1

    # Far side
    def far_request(self, side, far_item, cycle):
        expected = self.to_far[(side, far_item.write)]
        kind = "AW" if far_item.write else "AR"
        while (len(expected) > 1 and getattr(expected[0], "maybe", False)
               and expected[0].fields() != far_item.fields()):
            expected.popleft()
        if not expected:
            self.fail(f"far {side}: {kind} {describe(far_item)} at cycle {cycle} with nothing issued")
        item = expected.popleft()
        if item.fields() != far_item.fields():
            self.fail(f"far {side}: {kind} {describe(far_item)} at cycle {cycle}, the next one issued "
                      f"was {describe(item)} (fields {far_item.fields()} against {item.fields()})")
        item.far_item = far_item
        far_item.host_item = item

    def far_write_data(self, side, far_item, cycle):
        item = far_item.host_item
        cut = False
        for beat, address in enumerate(item.addresses()):
            mask = lane_mask(*beat_lanes(address, item.size))
            sent = item.strobes[beat] & mask
            seen = far_item.strobes[beat]
            if seen & ~mask:
                self.fail(f"far {side}: beat {beat} of {describe(item)} has strobes {seen:#x} outside "
                          f"its active lanes {mask:#x}")
            # Beats first presented after a flush carry no strobes, and all later ones neither
            if getattr(item, "maybe", False) and not seen and sent:
                cut = True
            if cut:
                if seen:
                    self.fail(f"far {side}: beat {beat} of {describe(item)} has strobes {seen:#x} after "
                              f"an earlier beat of the flushed burst had none")
                continue
            if seen != sent:
                self.fail(f"far {side}: beat {beat} of {describe(item)} has strobes {seen:#x}, the host "
                          f"sent {sent:#x}")
            strobed = 0
            for lane in range(BUS_BYTES):
                if (sent >> lane) & 1:
                    strobed |= 0xFF << (8 * lane)
            if (far_item.data[beat] ^ item.data[beat]) & strobed:
                self.fail(f"far {side}: beat {beat} of {describe(item)} carries other data at cycle {cycle}")

    # End of test
    def outstanding_count(self):
        return sum(len(q) for d in self.outstanding.values() for q in d.values())

    def check_idle(self):
        missing = [describe(item) for d in self.outstanding.values() for q in d.values() for item in q]
        if missing:
            self.fail(f"{len(missing)} responses missing, first {missing[:4]}")
        for key, queue in self.to_far.items():
            left = [item for item in queue if not getattr(item, "maybe", False)]
            if left:
                self.fail(f"far {key[0]}: {len(left)} requests never arrived, first {describe(left[0])}")

    def check_memory(self, side, actual):
        table = self.settled[side]
        bad = []
        for address, writes in table.items():
            if actual[address] not in {write.values[address] for write in writes}:
                bad.append(address)
        touched = set(table)
        for write in self.open_writes[side]:
            touched.update(write.values)
        initial = self.initial[side]
        if actual != initial:
            for address in range(MEM_SIZE):
                if actual[address] != initial[address] and address not in touched:
                    bad.append(address)
                    if len(bad) > 8:
                        break
        if bad:
            self.fail(f"far memory {side}: {len(bad)} bytes hold values no write left there, first "
                      f"{[hex(a) for a in bad[:6]]}")

    def summary(self):
        return ", ".join(f"{key} {value}" for key, value in self.counts.items())


class FarSlave(FarMemory):
    """AXI slave on a master port with random latency, ID reordering, beat interleaving and valid gaps.

    W beats may be taken before their AW. Reads snapshot the memory when the AR
    arrives and put random bytes on the lanes outside each beat's active range.
    ``read_error`` and ``write_error`` give the chance of an error response, and
    a read error hits one random beat onwards or a single beat.
    """

    def __init__(self, dut, prefix, clock, reset, memory, rng, name, model, side):
        super().__init__(dut, prefix, clock, reset, memory, rng, name, model, side)
        self.latency = (0, 200)
        self.ready_chance = 0.7
        self.valid_chance = 0.7
        self.w_early = True
        self.read_error = 0.0
        self.write_error = 0.0
        self.aw_orders = deque()
        self.w_beats = deque()
        self.open_count = {"read": 0, "write": 0}
        self.open_peak = {"read": 0, "write": 0}
        self.w_burst_open = False
        self.w_ready_last = False

    def _request_item(self, channel, write):
        fields = [channel[s].get() for s in ("id", "addr", "len", "size", "burst", "lock",
                                                  "cache", "prot", "qos", "region")]
        ident, addr, alen, asize, burst = fields[:5]
        item = Burst(write, ident, addr, alen + 1, 1 << asize, burst, lock=fields[5],
                     cache=fields[6], prot=fields[7], qos=fields[8], region=fields[9])
        item.b_resp = None
        item.r_sent = []
        self.model.far_request(self.side, item, self.cycle)
        return item

    def _error(self):
        return self.rng.choice((SLVERR, DECERR))

    def _good(self, item):
        return EXOKAY if item.lock else OKAY

    def _count(self, write, change):
        kind = "write" if write else "read"
        self.open_count[kind] += change
        self.open_peak[kind] = max(self.open_peak[kind], self.open_count[kind])
        if self.open_count[kind] > 64:
            self.errors.append(f"{self.name}: {self.open_count[kind]} {kind}s outstanding at cycle "
                               f"{self.cycle}")
            self.model.fail(self.errors[-1])

    def _take_write(self):
        """Complete the oldest AW once all its beats are in."""
        while self.aw_orders and len(self.w_beats) >= self.aw_orders[0].beats:
            item = self.aw_orders.popleft()
            for beat, address in enumerate(item.addresses()):
                data, strobe, last = self.w_beats.popleft()
                item.data.append(data)
                item.strobes.append(strobe)
                if last != (beat == item.beats - 1):
                    self.errors.append(f"{self.name}: WLAST {last} on beat {beat} of {describe(item)}")
            self.model.far_write_data(self.side, item, self.cycle)
            resp = self._error() if self.rng.random() < self.write_error else self._good(item)
            if resp in (OKAY, EXOKAY):
                for address, value in item.byte_writes():
                    self.memory[address & self.mask] = value
            item.b_resp = resp
            self.b_pending.setdefault(item.ident, deque()).append([self._delay(), item, resp])

    def step(self, in_reset):
        rng = self.rng
        self.cycle += 1
        if in_reset:
            self.flush_partial()
            self.aw_orders.clear()
            self.w_beats.clear()
            self.w_burst_open = False
            self.open_count = {"read": 0, "write": 0}
            return
        drives = self.drives

        # Handshakes of the edge just passed
        if drives["aw"] and self.aw["valid"].get():
            item = self._request_item(self.aw, True)
            item.data = []
            item.strobes = []
            self.aw_orders.append(item)
            self._count(True, 1)
        if drives["ar"] and self.ar["valid"].get():
            item = self._request_item(self.ar, False)
            self._count(False, 1)
            beats = []
            error_from = None
            single = False
            if rng.random() < self.read_error:
                error_from = rng.randrange(item.beats)
                single = rng.random() < 0.5
            code = self._error()
            for beat, address in enumerate(item.addresses()):
                base = (address - (address % BUS_BYTES)) & self.mask
                line = int.from_bytes(self.memory[base:base + BUS_BYTES], "little")
                low, high = beat_lanes(address, item.size)
                inside = lane_mask(8 * low, 8 * high)
                data = (line & inside) | (rng.getrandbits(8 * BUS_BYTES) & ~inside & FULL_DATA)
                resp = self._good(item)
                if error_from is not None and (beat == error_from or (not single and beat > error_from)):
                    resp = code
                beats.append((data, resp))
            self.r_pending.setdefault(item.ident, deque()).append([self._delay(), item, None, beats, 0])
        # Beats of a burst follow one a cycle while W ready is high
        w_valid = self.w["valid"].get()
        if drives["w"] and self.w_burst_open and not w_valid:
            self.errors.append(f"{self.name}: W valid low inside a burst with W ready high, cycle "
                               f"{self.cycle}")
            self.model.fail(self.errors[-1])
        if drives["w"] and w_valid:
            last = self.w["last"].get()
            self.w_beats.append((self.w["data"].get(), self.w["strb"].get(), last))
            self.w_burst_open = not last
        self._take_write()
        if drives["b"] and self.b["ready"].get():
            self.b_pending[self.b_current].popleft()
            self.b_current = None
            self.writes_done += 1
            self._count(True, -1)
        if drives["r"] and self.r["ready"].get():
            entry = self.r_pending[self.r_current][0]
            entry[1].r_sent.append(entry[3][entry[4]])
            entry[1].r_cycle = self.cycle
            entry[4] += 1
            if entry[4] == entry[1].beats:
                self.r_pending[self.r_current].popleft()
                self.r_current = None
                self.reads_done += 1
                self._count(False, -1)
            elif self.interleave and rng.random() < 0.5:
                self.r_current = None

        # Next cycle
        drives["aw"] = not self.stall and rng.random() < self.ready_chance
        drives["ar"] = not self.stall and rng.random() < self.ready_chance
        w_open = self.w_early or len(self.w_beats) < sum(i.beats for i in self.aw_orders)
        drives["w"] = not self.stall and w_open and rng.random() < self.ready_chance
        self.aw["ready"].set(int(drives["aw"]))
        self.ar["ready"].set(int(drives["ar"]))
        self.w["ready"].set(int(drives["w"]))

        # A raised valid stays until taken, and a gap is only ever placed before it
        if self.b_current is None and not self.stall and rng.random() < self.valid_chance:
            self.b_current = self._pick(self.b_pending)
        drives["b"] = self.b_current is not None
        if drives["b"]:
            entry = self.b_pending[self.b_current][0]
            self.b["id"].set(entry[1].ident)
            self.b["resp"].set(entry[2])
        self.b["valid"].set(int(drives["b"]))

        if self.r_current is None and not self.stall and rng.random() < self.valid_chance:
            self.r_current = self._pick(self.r_pending)
        drives["r"] = self.r_current is not None
        if drives["r"]:
            entry = self.r_pending[self.r_current][0]
            item = entry[1]
            data, resp = entry[3][entry[4]]
            self.r["id"].set(item.ident)
            self.r["data"].set(data)
            self.r["resp"].set(resp)
            self.r["last"].set(int(entry[4] == item.beats - 1))
        self.r["valid"].set(int(drives["r"]))


class CheckedHost(AxiHost):
    """The testbench host with checks of the response channels in every cycle.

    B and R must hold their transfer while they wait. The beats of one read
    come back together, and while R ready is held high they come one a cycle.
    """

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.held_b = None
        self.held_r = None
        self.r_open = None
        self.r_open_gap = False
        self.r_ready_always = False
        self.w_hold = False
        self.r_idle_limit = 1000
        self.w_ready_grace = 1
        self.problems = []

    def _check_r_idle(self, cycle):
        """R idle with R ready high while a read at the head of its ID had all its data long ago."""
        for queue in self.scoreboard.outstanding[(self.name, False)].values():
            if not queue:
                continue
            item = queue[0]
            far_item = getattr(item, "far_item", None)
            if item.refused or far_item is None or len(far_item.r_sent) < item.beats:
                continue
            if cycle - far_item.r_cycle > self.r_idle_limit:
                self._note(f"{self.name}: R idle at cycle {cycle} with R ready high, while "
                           f"{describe(item)} had all its data at the far port by cycle "
                           f"{far_item.r_cycle}")

    def _note(self, message):
        self.problems.append(message)
        self.scoreboard.fail(message)

    def step(self, in_reset):
        if in_reset:
            self.held_b = self.held_r = self.r_open = None
        if not in_reset and not self.in_reset:
            cycle = self.cycle + 1
            b_valid = self.b["valid"].get()
            r_valid = self.r["valid"].get()
            b_now = (self.b["id"].get(), self.b["resp"].get()) if b_valid else None
            r_now = ((self.r["id"].get(), self.r["data"].get(), self.r["resp"].get(),
                      self.r["last"].get()) if r_valid else None)
            if self.held_b is not None and b_now != self.held_b:
                self._note(f"{self.name}: B changed or dropped while waiting, cycle {cycle}")
            if self.held_r is not None and r_now != self.held_r:
                self._note(f"{self.name}: R changed or dropped while waiting, cycle {cycle}")
            self.held_b = b_now if b_valid and not self.b_drive else None
            self.held_r = r_now if r_valid and not self.r_drive else None
            if self.r_open is not None:
                if r_valid and r_now[0] != self.r_open:
                    self._note(f"{self.name}: R id={r_now[0]:#x} at cycle {cycle} inside the read of "
                               f"id={self.r_open:#x}")
                if self.r_ready_always and not r_valid:
                    self._note(f"{self.name}: R valid low at cycle {cycle} inside the read of "
                               f"id={self.r_open:#x} with R ready held high")
            if r_valid and self.r_drive:
                self.r_open = None if r_now[3] else r_now[0]
            if self.r_ready_always and not r_valid and self.r_open is None:
                self._check_r_idle(cycle)

            # An accepted AW keeps W ready high until its last beat
            if self.w_drive and not self.w["ready"].get():
                head = self.w_queue[0]
                if cycle > head.issue_cycle + self.w_ready_grace:
                    self._note(f"{self.name}: W ready low at cycle {cycle} for beat {self.w_beat} of "
                               f"{describe(head)}, whose AW was taken in cycle {head.issue_cycle}")

        # W held back: a beat that the base host just raised is withdrawn before the edge
        held = self.w_hold and not self.w_drive
        super().step(in_reset)
        if held and self.w_drive:
            self.w_drive = False
            self.w["valid"].set(0)


class RefEnv(TbEnv):
    """The two-adapter environment with the far slaves, host checks and model of this file."""

    def __init__(self, dut, seed=1, **kwargs):
        super().__init__(dut, seed=seed, **kwargs)
        self.model = OrderModel(self, self.memory, self.log)
        self.model.on_done = lambda item: None

    async def start(self, reset_cycles=20):
        # The base start builds its own host and far memory, which we swap before the first edge
        import abd_tb_env
        saved = (abd_tb_env.AxiHost, abd_tb_env.FarMemory)
        abd_tb_env.AxiHost = CheckedHost
        abd_tb_env.FarMemory = FarSlave
        try:
            await super().start(reset_cycles)
        finally:
            abd_tb_env.AxiHost, abd_tb_env.FarMemory = saved

    def queue(self, side, item):
        self.hosts[side].queue(item)

    async def drain(self, limit):
        await super().drain(limit)
        self.log.info("model: %s", self.model.summary())

    def summary(self):
        pending = {side: self.hosts[side].pending() for side in SIDES}
        return (f"pending requests {pending}, responses outstanding {self.model.outstanding_count()}, "
                f"{self.model.summary()}")


def make_burst(rng, write, ident, addr, beats, size, burst, sparse=0.0, outside=False):
    """A request with random data, strobes on the active lanes and optional holes."""
    item = Burst(write, ident, addr, beats, size, burst, cache=rng.randrange(16),
                 prot=rng.randrange(8), qos=rng.randrange(16), region=rng.randrange(16))
    if write:
        legal = not refused(item)
        for beat in range(beats):
            if legal:
                address = item.addresses()[beat]
                mask = lane_mask(*beat_lanes(address, min(size, BUS_BYTES)))
            else:
                mask = (1 << BUS_BYTES) - 1
            strobe = mask
            if sparse and rng.random() < sparse:
                strobe = rng.getrandbits(BUS_BYTES) & mask
            if outside:
                strobe |= rng.getrandbits(BUS_BYTES) & ~mask & ((1 << BUS_BYTES) - 1)
            item.data.append(rng.getrandbits(8 * BUS_BYTES))
            item.strobes.append(strobe)
    return item


def backpressure_all(env, host_valid=0.6, host_ready=0.6, far_ready=0.6, far_valid=0.6):
    """Random gaps on all five channels at both ends of both links."""
    for side in SIDES:
        env.hosts[side].valid_chance = host_valid
        env.hosts[side].ready_chance = host_ready
        env.far[side].ready_chance = far_ready
        env.far[side].valid_chance = far_valid
