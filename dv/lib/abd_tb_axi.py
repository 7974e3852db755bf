"""AXI burst arithmetic, host driver and far memory model for the two-adapter testbench."""
from collections import deque

BUS_BYTES = 64
FIXED = 0
INCR = 1
WRAP = 2
OKAY = 0
EXOKAY = 1
SLVERR = 2
DECERR = 3
MAX_BURST_BYTES = 256

RESP_NAMES = {OKAY: "OKAY", EXOKAY: "EXOKAY", SLVERR: "SLVERR", DECERR: "DECERR"}
BURST_NAMES = {FIXED: "FIXED", INCR: "INCR", WRAP: "WRAP"}


class Sig:
    """Cheap access to one signal: raw reads, and writes only when the value changes.

    Only the owner of an input may write it through here, because the cached
    value would miss anyone else's writes.
    """

    __slots__ = ("handle", "raw", "last", "wide", "mask")

    def __init__(self, handle):
        self.handle = handle
        self.raw = handle._handle
        self.last = None
        self.wide = len(handle) > 32
        self.mask = (1 << len(handle)) - 1

    def get(self):
        if self.wide:
            return int(self.raw.get_signal_val_binstr(), 2)
        # Signed for a full 32-bit value, so mask it
        return self.raw.get_signal_val_long() & self.mask

    def set(self, value):
        if value != self.last:
            self.handle.value = value
            self.last = value


def wrap(handle):
    return Sig(handle) if hasattr(handle, "_handle") else handle


def bus_signals(dut, prefix):
    """The five AXI channels of one port as dictionaries of Sig."""
    get = lambda s: wrap(getattr(dut, f"{prefix}_{s}"))
    request = ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos", "region",
               "valid", "ready")
    return ({s: get("aw" + s) for s in request},
            {s: get("w" + s) for s in ("data", "strb", "last", "valid", "ready")},
            {s: get("b" + s) for s in ("id", "resp", "valid", "ready")},
            {s: get("ar" + s) for s in request},
            {s: get("r" + s) for s in ("id", "data", "resp", "last", "valid", "ready")})


def beat_address(addr, beat, size, burst, beats):
    """Address of beat ``beat`` as AXI defines it."""
    if burst == FIXED:
        return addr
    aligned = addr - (addr % size)
    if burst == INCR:
        return addr if beat == 0 else aligned + beat * size
    total = size * beats
    lower = addr - (addr % total)
    return lower + ((aligned + beat * size - lower) % total)


def beat_lanes(address, size):
    """First and one-past-last active byte lane of a beat at ``address``."""
    low = address % BUS_BYTES
    high = (low // size + 1) * size
    return low, high


def lane_mask(low, high):
    return ((1 << (high - low)) - 1) << low


class Burst:
    """One AXI read or write request with its data, as the host issues it."""

    _serial = 0

    def __init__(self, write, ident, addr, beats, size, burst, data=None, strobes=None,
                 lock=0, cache=0, prot=0, qos=0, region=0):
        Burst._serial += 1
        self.serial = Burst._serial
        self.write = write
        self.ident = ident
        self.addr = addr
        self.beats = beats
        self.size = size
        self.burst = burst
        self.lock = lock
        self.cache = cache
        self.prot = prot
        self.qos = qos
        self.region = region
        self.data = data or []
        self.strobes = strobes or []
        # Filled in by the model and the host
        self.expect = OKAY
        self.allowed = {OKAY}
        self.remote = True
        self.expect_beats = []
        self.issue_cycle = None
        self.done_cycle = None
        self.resp = None
        self.window = (0, 1 << 40)
        self.beat_index = 0
        self.flushed = False
        self.maybe_error = False
        self.w_done_cycle = None

    @property
    def awlen(self):
        return self.beats - 1

    @property
    def awsize(self):
        return self.size.bit_length() - 1

    def addresses(self):
        return [beat_address(self.addr, n, self.size, self.burst, self.beats)
                for n in range(self.beats)]

    def total_bytes(self):
        """Length times size, the figure the 256-byte rule is applied to."""
        return self.beats * self.size

    def crosses_4k(self):
        addrs = self.addresses()
        low = min(a - (a % self.size) for a in addrs)
        high = max(a - (a % self.size) + self.size - 1 for a in addrs)
        return (low >> 12) != (high >> 12)

    def local_error(self):
        return self.total_bytes() > MAX_BURST_BYTES or self.crosses_4k()

    def byte_writes(self):
        """(address, value) of every strobed byte in beat order."""
        out = []
        for n, address in enumerate(self.addresses()):
            base = address - (address % BUS_BYTES)
            low, high = beat_lanes(address, self.size)
            data = self.data[n]
            strobe = self.strobes[n]
            for lane in range(low, high):
                if (strobe >> lane) & 1:
                    out.append((base + lane, (data >> (8 * lane)) & 0xFF))
        return out

    def touched(self):
        """Every byte address that an active lane of some beat covers."""
        out = set()
        for address in self.addresses():
            base = address - (address % BUS_BYTES)
            low, high = beat_lanes(address, self.size)
            out.update(range(base + low, base + high))
        return out

    def fields(self):
        return (self.ident, self.addr, self.awlen, self.awsize, self.burst, self.lock,
                self.cache, self.prot, self.qos, self.region)

    def describe(self):
        kind = "write" if self.write else "read"
        return (f"{kind} #{self.serial} id={self.ident:#x} addr={self.addr:#x} beats={self.beats} "
                f"size={self.size} {BURST_NAMES[self.burst]}")


def random_legal_burst(rng, write, ident, addr_low, addr_high, max_bytes=MAX_BURST_BYTES,
                       bursts=(INCR, WRAP, FIXED)):
    """A legal burst of at most ``max_bytes`` (length times size) inside the range."""
    while True:
        burst = rng.choice(bursts)
        size = 1 << rng.randint(0, 6)
        if burst == WRAP:
            beats = rng.choice([b for b in (2, 4, 8, 16) if b * size <= max_bytes] or [2])
            if beats * size > max_bytes:
                continue
            addr = rng.randrange(addr_low, addr_high - beats * size, size)
        elif burst == FIXED:
            beats = rng.randint(1, min(16, max_bytes // size))
            addr = rng.randrange(addr_low, addr_high - size)
        else:
            beats = rng.randint(1, min(256, max_bytes // size))
            addr = rng.randrange(addr_low, addr_high - beats * size - size)
        item = Burst(write, ident, addr, beats, size, burst,
                     cache=rng.randrange(16), prot=rng.randrange(8), qos=rng.randrange(16),
                     region=rng.randrange(16))
        if item.crosses_4k():
            continue
        if write:
            fill_write(rng, item)
        return item


def fill_write(rng, item, sparse=0.2):
    """Random data and strobes on the active lanes, sometimes with holes."""
    item.data = []
    item.strobes = []
    for address in item.addresses():
        low, high = beat_lanes(address, item.size)
        mask = lane_mask(low, high)
        strobe = mask
        if rng.random() < sparse:
            strobe = rng.getrandbits(BUS_BYTES) & mask
        item.data.append(rng.getrandbits(8 * BUS_BYTES))
        item.strobes.append(strobe)


class AxiHost:
    """AXI4 master on an adapter's slave port, with random valid gaps and ready backpressure.

    Requests go out in the order they are queued. Every response is handed to the
    scoreboard with the cycle it was seen in.
    """

    def __init__(self, dut, prefix, clock, reset, scoreboard, rng, name):
        self.name = name
        self.clock = clock
        self.reset = reset
        self.scoreboard = scoreboard
        self.rng = rng
        self.aw, self.w, self.b, self.ar, self.r = bus_signals(dut, prefix)
        self.aw_queue = deque()
        self.ar_queue = deque()
        self.w_queue = deque()
        self.w_beat = 0
        self.max_writes = 64
        self.max_reads = 64
        self.writes_out = 0
        self.reads_out = 0
        self.valid_chance = 1.0
        self.ready_chance = 1.0
        self.b_ready_hold = False
        self.r_ready_hold = False
        self.cycle = 0
        self.in_reset = True
        self.aw_drive = False
        self.ar_drive = False
        self.w_drive = False
        self.b_drive = False
        self.r_drive = False
        self._idle_outputs()

    def _idle_outputs(self):
        self.aw["valid"].set(0)
        self.ar["valid"].set(0)
        self.w["valid"].set(0)
        self.b["ready"].set(0)
        self.r["ready"].set(0)
        self.aw_drive = self.ar_drive = self.w_drive = False
        self.b_drive = self.r_drive = False

    def queue(self, item):
        (self.aw_queue if item.write else self.ar_queue).append(item)

    def pending(self):
        return (len(self.aw_queue) + len(self.ar_queue) + len(self.w_queue)
                + self.writes_out + self.reads_out)

    def abandon(self):
        """Drop everything, as a reset of the host's own die does."""
        lost = list(self.aw_queue) + list(self.ar_queue) + list(self.w_queue)
        self.aw_queue.clear()
        self.ar_queue.clear()
        self.w_queue.clear()
        self.w_beat = 0
        self.writes_out = 0
        self.reads_out = 0
        self._idle_outputs()
        return lost

    def _drive_request(self, channel, item):
        channel["id"].set(item.ident)
        channel["addr"].set(item.addr)
        channel["len"].set(item.awlen)
        channel["size"].set(item.awsize)
        channel["burst"].set(item.burst)
        channel["lock"].set(item.lock)
        channel["cache"].set(item.cache)
        channel["prot"].set(item.prot)
        channel["qos"].set(item.qos)
        channel["region"].set(item.region)
        channel["valid"].set(1)

    def step(self, in_reset):
        """One clock edge: take the handshakes that just happened, then drive the next cycle."""
        rng = self.rng
        self.cycle += 1
        if in_reset:
            if not self.in_reset:
                self._idle_outputs()
            self.in_reset = True
            return
        self.in_reset = False

        # Handshakes of the edge just passed
        if self.aw_drive and self.aw["ready"].get():
            item = self.aw_queue.popleft()
            item.issue_cycle = self.cycle
            self.writes_out += 1
            self.w_queue.append(item)
            self.scoreboard.issued(self, item)
            self.aw_drive = False
        if self.ar_drive and self.ar["ready"].get():
            item = self.ar_queue.popleft()
            item.issue_cycle = self.cycle
            self.reads_out += 1
            self.scoreboard.issued(self, item)
            self.ar_drive = False
        if self.w_drive and self.w["ready"].get():
            self.w_beat += 1
            if self.w_beat == self.w_queue[0].beats:
                self.w_queue[0].w_done_cycle = self.cycle
                self.w_queue.popleft()
                self.w_beat = 0
            self.w_drive = False
        if self.b_drive and self.b["valid"].get():
            self.writes_out -= 1
            self.scoreboard.write_response(self, self.b["id"].get(),
                                           self.b["resp"].get(), self.cycle)
        if self.r_drive and self.r["valid"].get():
            last = self.r["last"].get()
            if last:
                self.reads_out -= 1
            self.scoreboard.read_beat(self, self.r["id"].get(),
                                      self.r["data"].get(),
                                      self.r["resp"].get(), last, self.cycle)

        # Next requests, a valid once raised stays until taken
        if not self.aw_drive:
            self.aw_drive = (bool(self.aw_queue) and self.writes_out < self.max_writes
                             and rng.random() < self.valid_chance)
            if self.aw_drive:
                self._drive_request(self.aw, self.aw_queue[0])
            else:
                self.aw["valid"].set(0)
        if not self.ar_drive:
            self.ar_drive = (bool(self.ar_queue) and self.reads_out < self.max_reads
                             and rng.random() < self.valid_chance)
            if self.ar_drive:
                self._drive_request(self.ar, self.ar_queue[0])
            else:
                self.ar["valid"].set(0)

        # W follows accepted AW in order
        if not self.w_drive:
            self.w_drive = bool(self.w_queue) and rng.random() < self.valid_chance
            if self.w_drive:
                item = self.w_queue[0]
                self.w["data"].set(item.data[self.w_beat])
                self.w["strb"].set(item.strobes[self.w_beat])
                self.w["last"].set(int(self.w_beat == item.beats - 1))
                self.w["valid"].set(1)
            else:
                self.w["valid"].set(0)

        self.b_drive = not self.b_ready_hold and rng.random() < self.ready_chance
        self.r_drive = not self.r_ready_hold and rng.random() < self.ready_chance
        self.b["ready"].set(int(self.b_drive))
        self.r["ready"].set(int(self.r_drive))


class FarMemory:
    """AXI4 slave on an adapter's master port that completes different IDs out of order.

    Same-ID responses keep their order, as AXI requires. Reads of different IDs
    interleave beat by beat when ``interleave`` is set. Every AW and AR is checked
    against the reference model as it arrives.
    """

    def __init__(self, dut, prefix, clock, reset, memory, rng, name, model=None, side=None):
        self.name = name
        self.clock = clock
        self.reset = reset
        self.memory = memory
        self.mask = len(memory) - 1
        self.rng = rng
        self.model = model
        self.side = side
        self.aw, self.w, self.b, self.ar, self.r = bus_signals(dut, prefix)
        self.latency = (4, 60)
        self.ready_chance = 0.8
        self.interleave = True
        self.stall = False
        self.error_regions = []
        self.cycle = 0
        self.w_orders = deque()
        self.b_pending = {}
        self.r_pending = {}
        self.r_current = None
        self.b_current = None
        self.errors = []
        self.writes_done = 0
        self.reads_done = 0
        self.read_bytes = 0
        self.first_read_cycle = None
        self.last_read_cycle = None
        self.drives = dict(aw=False, ar=False, w=False, b=False, r=False)
        self._idle_outputs()

    def _idle_outputs(self):
        self.aw["ready"].set(0)
        self.ar["ready"].set(0)
        self.w["ready"].set(0)
        self.b["valid"].set(0)
        self.r["valid"].set(0)
        for key in self.drives:
            self.drives[key] = False

    def region_resp(self, address):
        for low, high, resp in self.error_regions:
            if low <= address < high:
                return resp
        return OKAY

    def _request(self, channel, write):
        fields = [channel[s].get() for s in ("id", "addr", "len", "size", "burst", "lock",
                                                  "cache", "prot", "qos", "region")]
        ident, addr, alen, asize, burst = fields[:5]
        item = Burst(write, ident, addr, alen + 1, 1 << asize, burst, lock=fields[5],
                     cache=fields[6], prot=fields[7], qos=fields[8], region=fields[9])
        if self.model is not None:
            self.model.far_request(self.side, item, self.cycle)
        return item

    def _delay(self):
        return self.cycle + self.rng.randint(*self.latency)

    def flush_partial(self):
        """Forget requests in flight, as a reset of the die in front of us does."""
        self.w_orders.clear()
        self.b_pending.clear()
        self.r_pending.clear()
        self.r_current = None
        self.b_current = None
        self._idle_outputs()

    def _pick(self, pending):
        ready = [ident for ident, queue in pending.items() if queue and queue[0][0] <= self.cycle]
        if not ready:
            return None
        return self.rng.choice(ready)

    def step(self, in_reset):
        """One clock edge of the slave."""
        rng = self.rng
        self.cycle += 1
        if in_reset:
            self.flush_partial()
            return
        drives = self.drives

        # Requests
        if drives["aw"] and self.aw["valid"].get():
            item = self._request(self.aw, True)
            item.data = []
            item.strobes = []
            self.w_orders.append(item)
        if drives["ar"] and self.ar["valid"].get():
            item = self._request(self.ar, False)
            resp = self.region_resp(item.addr)
            beats = []
            for address in item.addresses():
                base = (address - (address % BUS_BYTES)) & self.mask
                beats.append(int.from_bytes(self.memory[base:base + BUS_BYTES], "little"))
            self.r_pending.setdefault(item.ident, deque()).append([self._delay(), item, resp, beats, 0])
        if drives["w"] and self.w["valid"].get():
            if not self.w_orders:
                self.errors.append(f"{self.name}: W beat with no AW at cycle {self.cycle}")
            else:
                item = self.w_orders[0]
                address = item.addresses()[len(item.data)]
                low, high = beat_lanes(address, item.size)
                strobe = self.w["strb"].get()
                if strobe & ~lane_mask(low, high):
                    self.errors.append(f"{self.name}: strobes {strobe:#x} outside active lanes "
                                       f"of {item.describe()} beat {len(item.data)}")
                item.data.append(self.w["data"].get())
                item.strobes.append(strobe)
                last = self.w["last"].get()
                if last != (len(item.data) == item.beats):
                    self.errors.append(f"{self.name}: WLAST {last} on beat {len(item.data)} "
                                       f"of {item.describe()}")
                if len(item.data) == item.beats:
                    self.w_orders.popleft()
                    resp = self.region_resp(item.addr)
                    if resp == OKAY:
                        for address, value in item.byte_writes():
                            self.memory[address & self.mask] = value
                    if self.model is not None:
                        self.model.far_write_data(self.side, item, self.cycle)
                    self.b_pending.setdefault(item.ident, deque()).append([self._delay(), item, resp])
        if drives["b"] and self.b["ready"].get():
            self.b_pending[self.b_current].popleft()
            self.b_current = None
            self.writes_done += 1
        if drives["r"] and self.r["ready"].get():
            entry = self.r_pending[self.r_current][0]
            entry[4] += 1
            item = entry[1]
            self.read_bytes += BUS_BYTES
            if self.first_read_cycle is None:
                self.first_read_cycle = self.cycle
            self.last_read_cycle = self.cycle
            if entry[4] == item.beats:
                self.r_pending[self.r_current].popleft()
                self.r_current = None
                self.reads_done += 1
            elif self.interleave:
                self.r_current = None

        # Next cycle
        drives["aw"] = not self.stall and rng.random() < self.ready_chance
        drives["ar"] = not self.stall and rng.random() < self.ready_chance
        # WREADY waits for an AW, which AXI allows, so no beat arrives ahead of its burst
        drives["w"] = not self.stall and bool(self.w_orders) and rng.random() < self.ready_chance
        self.aw["ready"].set(int(drives["aw"]))
        self.ar["ready"].set(int(drives["ar"]))
        self.w["ready"].set(int(drives["w"]))

        if self.b_current is None and not self.stall:
            self.b_current = self._pick(self.b_pending)
        drives["b"] = self.b_current is not None
        if drives["b"]:
            entry = self.b_pending[self.b_current][0]
            self.b["id"].set(entry[1].ident)
            self.b["resp"].set(entry[2])
        self.b["valid"].set(int(drives["b"]))

        if self.r_current is None and not self.stall:
            self.r_current = self._pick(self.r_pending)
        drives["r"] = self.r_current is not None
        if drives["r"]:
            entry = self.r_pending[self.r_current][0]
            item = entry[1]
            self.r["id"].set(item.ident)
            self.r["data"].set(entry[3][entry[4]])
            self.r["resp"].set(entry[2])
            self.r["last"].set(int(entry[4] == item.beats - 1))
        self.r["valid"].set(int(drives["r"]))
