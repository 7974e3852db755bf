"""Transaction-level reference model of two adapters carrying AXI, and its scoreboard."""
from collections import Counter, deque

from abd_tb_axi import (BUS_BYTES, OKAY, SLVERR, RESP_NAMES, beat_lanes, lane_mask)
from abd_tb_cover import CoverCounter

SIDES = ("a", "b")


def other(side):
    return "b" if side == "a" else "a"


class ScoreboardError(AssertionError):
    pass


class RefModel:
    """Predicts every AXI delivery per host ID, the far memories and a cycle window.

    A request that breaks the 256-byte or 4 KB rule gets SLVERR from the near
    adapter and never reaches the far memory. Any other request reaches the far
    memory with every field unchanged, in issue order among requests of its ID,
    and its response comes back in that order. Writes change the far memory in
    issue order, which decides the outcome because the generators only let
    writes of one ID overlap.
    """

    def __init__(self, memories, mem_size, min_remote=16, max_latency=6000, log=None):
        self.log = log
        self.mem_size = mem_size
        self.mask = mem_size - 1
        self.expected = {side: bytearray(memories[side]) for side in SIDES}
        self.unknown = {side: set() for side in SIDES}
        self.error_regions = {side: [] for side in SIDES}
        self.far_queues = {side: {} for side in SIDES}
        self.outstanding = {(side, write): {} for side in SIDES for write in (False, True)}
        self.min_remote = min_remote
        self.max_latency = max_latency
        self.delivered = {side: 0 for side in SIDES}
        self.far_seen = {side: 0 for side in SIDES}
        self.read_beats = {side: 0 for side in SIDES}
        self.local_errors = 0
        self.flush_events = 0
        self.latencies = {side: [] for side in SIDES}
        self.on_done = lambda item: None
        self.coverage = CoverCounter()
        self.peak = Counter()
        self.tracked = {side: True for side in SIDES}
        self.cycles_per_beat = 4

    def fail(self, message):
        if self.log:
            self.log.error(message)
        raise ScoreboardError(message)

    def region_resp(self, side, address):
        for low, high, resp in self.error_regions[side]:
            if low <= address < high:
                return resp
        return OKAY

    def cover(self, host, item):
        kind = "write" if item.write else "read"
        cover = self.coverage
        cover[(kind, item.burst, item.size)] += 1
        if item.local_error():
            cover[(kind, "over 256" if item.total_bytes() > 256 else "across 4 KB")] += 1
        if item.addr % item.size:
            cover[(kind, "unaligned")] += 1
        if item.total_bytes() == 256 and item.size < 64:
            cover[(kind, "narrow 256")] += 1
        if item.write:
            full = [lane_mask(*beat_lanes(a, item.size)) for a in item.addresses()]
            if any(strobe != mask for strobe, mask in zip(item.strobes, full)):
                cover[(kind, "partial strobes")] += 1
        queue = self.outstanding[(host.name, item.write)].get(item.ident)
        if queue:
            cover[(kind, "same id outstanding")] += 1
        out = host.writes_out if item.write else host.reads_out
        self.peak[(host.name, kind)] = max(self.peak[(host.name, kind)], out)

    def missing_cover(self, kinds=("read", "write"), bursts=(0, 1, 2), sizes=(1, 2, 4, 8, 16, 32, 64)):
        return [(k, b, s) for k in kinds for b in bursts for s in sizes if not self.coverage[(k, b, s)]]

    # Requests taken by a host port
    def issued(self, host, item):
        side = host.name
        far = other(side)
        item.host = side
        self.cover(host, item)
        if item.local_error():
            item.remote = False
            item.expect = SLVERR
            item.allowed = {SLVERR}
            item.window = (item.issue_cycle + 1, self._latest(host, item))
            self.local_errors += 1
        else:
            item.remote = True
            item.expect = self.region_resp(far, item.addr)
            item.allowed = {item.expect}
            item.window = (item.issue_cycle + self.min_remote, self._latest(host, item))
            if self.tracked[far]:
                self.far_queues[far].setdefault((item.write, item.ident), deque()).append(item)
            if item.write:
                if item.expect == OKAY:
                    memory = self.expected[far]
                    unknown = self.unknown[far]
                    for address, value in item.byte_writes():
                        memory[address & self.mask] = value
                        unknown.discard(address & self.mask)
            else:
                item.expect_beats = []
                memory = self.expected[far]
                for address in item.addresses():
                    base = (address - (address % BUS_BYTES)) & self.mask
                    item.expect_beats.append(int.from_bytes(memory[base:base + BUS_BYTES], "little"))
        if item.maybe_error:
            # SLVERR is allowed and a write may or may not land
            item.allowed = set(item.allowed) | {SLVERR}
            item.flushed = True
            if item.write and item.remote:
                for address in item.touched():
                    self.unknown[far].add(address & self.mask)
        self.outstanding[(side, item.write)].setdefault(item.ident, deque()).append(item)

    def _latest(self, host, item):
        """Latest cycle for the response: a fixed bound plus the beats queued ahead of it."""
        ahead = item.beats + sum(other.beats - other.beat_index for queue in
                                 self.outstanding[(host.name, item.write)].values() for other in queue)
        return item.issue_cycle + self.max_latency + self.cycles_per_beat * ahead

    def _check_window(self, item, cycle, what):
        low, high = item.window
        if not low <= cycle <= high:
            self.fail(f"{item.host}: {what} of {item.describe()} at cycle {cycle}, "
                      f"outside window {low}..{high}")

    def write_response(self, host, ident, resp, cycle):
        queue = self.outstanding[(host.name, True)].get(ident)
        if not queue:
            self.fail(f"{host.name}: B id={ident:#x} resp={RESP_NAMES[resp]} at cycle {cycle} "
                      f"with no write outstanding on that ID")
        item = queue.popleft()
        if item.w_done_cycle is None:
            self.fail(f"{host.name}: B for {item.describe()} at cycle {cycle} before its last W beat")
        if resp not in item.allowed:
            self.fail(f"{host.name}: B for {item.describe()} is {RESP_NAMES[resp]}, expected "
                      f"{'/'.join(RESP_NAMES[r] for r in sorted(item.allowed))}")
        self._check_window(item, cycle, "B")
        item.resp = resp
        item.done_cycle = cycle
        self.delivered[host.name] += 1
        self.latencies[host.name].append(cycle - item.issue_cycle)
        self.on_done(item)

    def read_beat(self, host, ident, data, resp, last, cycle):
        queue = self.outstanding[(host.name, False)].get(ident)
        if not queue:
            self.fail(f"{host.name}: R id={ident:#x} at cycle {cycle} with no read outstanding "
                      f"on that ID")
        item = queue[0]
        beat = item.beat_index
        if resp not in item.allowed:
            self.fail(f"{host.name}: R beat {beat} of {item.describe()} is {RESP_NAMES[resp]}, "
                      f"expected {'/'.join(RESP_NAMES[r] for r in sorted(item.allowed))}")
        address = item.addresses()[beat]
        low, high = beat_lanes(address, item.size)
        if data & ~lane_mask(8 * low, 8 * high):
            self.fail(f"{host.name}: R beat {beat} of {item.describe()} has data outside its "
                      f"active lanes {low}..{high - 1}")
        if not item.remote and data:
            self.fail(f"{host.name}: refused {item.describe()} returns data other than zero")
        if resp == OKAY and item.expect == OKAY and not item.flushed:
            mask = 0
            base = (address - (address % BUS_BYTES)) & self.mask
            unknown = self.unknown[other(host.name)]
            for lane in range(low, high):
                if (base + lane) not in unknown:
                    mask |= 0xFF << (8 * lane)
            if (data ^ item.expect_beats[beat]) & mask:
                diff = [lane for lane in range(low, high)
                        if ((data ^ item.expect_beats[beat]) >> (8 * lane)) & 0xFF]
                self.fail(f"{host.name}: R beat {beat} of {item.describe()} data differs on "
                          f"lanes {diff[:8]} at cycle {cycle}")
        if last != (beat == item.beats - 1):
            self.fail(f"{host.name}: RLAST={last} on beat {beat} of {item.describe()}")
        if beat == 0:
            self._check_window(item, cycle, "first R beat")
        item.beat_index += 1
        self.read_beats[host.name] += 1
        if last:
            queue.popleft()
            self._check_window(item, cycle, "last R beat")
            item.resp = resp
            item.done_cycle = cycle
            self.delivered[host.name] += 1
            self.latencies[host.name].append(cycle - item.issue_cycle)
            self.on_done(item)

    # Requests seen at a far memory
    def far_request(self, side, item, cycle):
        queue = self.far_queues[side].get((item.write, item.ident))
        while queue:
            head = queue[0]
            if head.fields() == item.fields():
                queue.popleft()
                item.host_item = head
                self.far_seen[side] += 1
                return
            if not head.flushed:
                break
            # A request caught by a reset may never have left its die
            queue.popleft()
        self.fail(f"far memory {side}: {item.describe()} at cycle {cycle} is not the next request "
                  f"issued on its ID")

    def far_write_data(self, side, item, cycle):
        source = item.host_item
        if source.flushed:
            return
        mine = sorted(item.byte_writes())
        theirs = sorted(source.byte_writes())
        if mine != theirs:
            detail = ""
            for beat, address in enumerate(source.addresses()):
                mask = lane_mask(*beat_lanes(address, source.size))
                sent = source.strobes[beat] & mask
                seen = item.strobes[beat] & mask
                strobed = sum(0xFF << (8 * lane) for lane in range(BUS_BYTES) if (sent >> lane) & 1)
                if sent != seen or (source.data[beat] ^ item.data[beat]) & strobed:
                    detail = (f", first bad beat {beat} of {source.beats}: strobes sent {sent:#x} "
                              f"seen {seen:#x}")
                    break
            self.fail(f"far memory {side}: data or strobes of {source.describe()} differ at "
                      f"cycle {cycle} ({len(mine)} bytes written, {len(theirs)} expected{detail})")

    # Reset of one die alone
    def flush(self, reset_side, hosts, window):
        """Everything outstanding may now end in SLVERR and its writes may or may not land."""
        self.flush_events += 1
        for side in SIDES:
            for write in (False, True):
                for queue in self.outstanding[(side, write)].values():
                    for item in queue:
                        item.flushed = True
                        item.allowed = set(item.allowed) | {SLVERR}
                        item.window = (item.window[0], max(item.window[1], window))
                        if write and item.remote:
                            for address in item.touched():
                                self.unknown[other(side)].add(address & self.mask)
            for queue in self.far_queues[side].values():
                for item in queue:
                    item.flushed = True
        hosts[reset_side].abandon()
        for write in (False, True):
            for queue in self.outstanding[(reset_side, write)].values():
                for item in queue:
                    self.on_done(item)
            self.outstanding[(reset_side, write)].clear()

    # End of test
    def outstanding_count(self):
        return sum(len(q) for d in self.outstanding.values() for q in d.values())

    def check_idle(self):
        missing = [item.describe() for d in self.outstanding.values() for q in d.values()
                   for item in q]
        if missing:
            self.fail(f"{len(missing)} responses missing, first: {missing[:4]}")
        for side in SIDES:
            left = [item.describe() for q in self.far_queues[side].values() for item in q
                    if not item.flushed]
            if left:
                self.fail(f"far memory {side}: {len(left)} requests never arrived, first: {left[:4]}")

    def check_memory(self, side, actual):
        expected = self.expected[side]
        unknown = self.unknown[side]
        if expected == actual:
            return
        bad = [i for i in range(self.mem_size) if expected[i] != actual[i] and i not in unknown]
        if bad:
            self.fail(f"far memory {side}: {len(bad)} bytes differ from the model, first at "
                      f"{[hex(x) for x in bad[:6]]}")


class AddressBook:
    """Keeps concurrent requests from making the outcome depend on arrival order.

    A write may overlap only writes of its own ID. A read may not overlap any
    outstanding write. Tracking is per 64-byte line of the far memory.
    """

    def __init__(self, mask):
        self.mask = mask
        self.writes = {}
        self.reads = {}

    def lines(self, item):
        return {(address & self.mask) // BUS_BYTES for address in item.touched()}

    def can_issue(self, item, lines=None):
        lines = lines if lines is not None else self.lines(item)
        if item.write:
            for line in lines:
                if self.reads.get(line):
                    return False
                owner = self.writes.get(line)
                if owner and owner[0] != item.ident:
                    return False
            return True
        return not any(self.writes.get(line) for line in lines)

    def take(self, item, lines=None):
        item.lines = lines if lines is not None else self.lines(item)
        for line in item.lines:
            if item.write:
                owner = self.writes.get(line)
                self.writes[line] = (item.ident, (owner[1] if owner else 0) + 1)
            else:
                self.reads[line] = self.reads.get(line, 0) + 1

    def release(self, item):
        for line in getattr(item, "lines", ()):
            if item.write:
                ident, count = self.writes[line]
                if count == 1:
                    del self.writes[line]
                else:
                    self.writes[line] = (ident, count - 1)
            else:
                count = self.reads[line]
                if count == 1:
                    del self.reads[line]
                else:
                    self.reads[line] = count - 1
