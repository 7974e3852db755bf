"""Slot decode of sequenced flits seen by the flit monitor: run map, slot classes and payload."""
from collections import Counter, deque

from abd_tb_axi import beat_address, beat_lanes

SLOTS = 15
SLOT_BYTES = 16
SLOT_MASK = (1 << 128) - 1

RUN_IDLE = 0
RUN_CONTROL = 1
RUN_WRITE = 2
RUN_RESPONSE = 3

SLOT_IDLE = 0
SLOT_AW = 1
SLOT_AR = 2
SLOT_BDESC = 3
SLOT_RDESC = 4

FOLLOW_MAX = 60
REPLAY_WINDOW = 64


def flit_content(beat0, beat1):
    """Header and fifteen slots of a flit from its two 128-byte beats."""
    content = beat0.to_bytes(128, "little")[:124] + beat1.to_bytes(128, "little")[:124]
    header = int.from_bytes(content[:8], "little")
    slots = [int.from_bytes(content[8 + SLOT_BYTES * k:8 + SLOT_BYTES * (k + 1)], "little")
             for k in range(SLOTS)]
    return header, slots


def run_map(header):
    return dict(kind=header & 3, seq=(header >> 2) & 0xFF, det=(header >> 28) & 1,
                b0=(header >> 46) & 0xF, b1=(header >> 50) & 0xF,
                types=((header >> 54) & 7, (header >> 57) & 7, (header >> 60) & 7))


def packed_bytes(addr, length, size, burst):
    """Packed bytes T of a burst: the active bytes of every beat."""
    width = 1 << size
    beats = length + 1
    total = 0
    for n in range(beats):
        low, high = beat_lanes(beat_address(addr, n, width, burst, beats), width)
        total += high - low
    return total


def aw_slots(slot):
    """Data slots and strobe slots of the write burst an AW message announces."""
    addr = (slot >> 18) & ((1 << 64) - 1)
    length = (slot >> 82) & 0xFF
    size = (slot >> 90) & 7
    burst = (slot >> 93) & 3
    total = packed_bytes(addr, length, size, burst)
    strobes = -(-total // 128) if (slot >> 127) & 1 else 0
    return -(-total // SLOT_BYTES), strobes


class SlotDecoder:
    """Follows the slot streams of one transmitter's sequenced flits and counts payload.

    Only the first copy of each sequence number counts, so replays are skipped.
    W slots are told apart (data or strobe) once the AW of their burst has been
    seen, which may be in a later flit, and they are then counted at the cycle
    of the flit that carried them.
    """

    def __init__(self, clock=None):
        self.clock = clock
        self.expected_seq = None
        self.remaining = 0
        self.w_waiting = deque()
        self.bursts = deque()
        self.burst_left = None
        self.counts = Counter()
        self.timeline = []
        self.overhead = []
        self.flit_cycles = []
        self.errors = []
        self.flits = 0

    def error(self, message):
        if len(self.errors) < 50:
            self.errors.append(message)

    def restart(self):
        """Link initialisation or flush: every stream starts at a boundary again."""
        self.expected_seq = None
        self.remaining = 0
        self.w_waiting.clear()
        self.bursts.clear()
        self.burst_left = None

    def flit(self, beat0, beat1, cycle=0):
        if self.clock is not None:
            cycle = self.clock()
        header, slots = flit_content(beat0, beat1)
        fields = run_map(header)
        if fields["kind"] != 1:
            return
        seq = fields["seq"]
        if self.expected_seq is not None and seq != self.expected_seq:
            behind = (self.expected_seq - seq) & 0xFF
            if 0 < behind <= REPLAY_WINDOW:
                self.counts["replayed"] += 1
                return
            self.error(f"sequence {seq} after {self.expected_seq - 1}, cycle {cycle}")
        self.expected_seq = (seq + 1) & 0xFF
        self.flits += 1
        self.flit_cycles.append(cycle)
        self._slots(fields, slots, cycle)
        self._sort_w()

    def _slots(self, fields, slots, cycle):
        count = self.counts
        last = SLOTS - 1 if fields["det"] or fields["seq"] % 4 == 0 else SLOTS
        b0, b1 = fields["b0"], fields["b1"]
        if not b0 <= b1 <= last:
            self.error(f"seq {fields['seq']}: run ends {b0}, {b1} with {last} slots, cycle {cycle}")
            return
        payload = 0
        if fields["det"]:
            count["det"] += 1
            payload += 1
        elif last == SLOTS - 1:
            count["reserved"] += 1
            if slots[SLOTS - 1]:
                self.error(f"seq {fields['seq']}: reserved slot 14 not zero, cycle {cycle}")
        aw = ar = 0
        for start, end, kind in zip((0, b0, b1), (b0, b1, last), fields["types"]):
            for index in range(start, end):
                slot = slots[index]
                where = f"seq {fields['seq']} slot {index}, cycle {cycle}"
                if kind == RUN_IDLE:
                    count["empty"] += 1
                    if slot:
                        self.error(f"{where}: slot of an idle run not zero")
                elif kind == RUN_CONTROL:
                    code = slot & 0xF
                    if code == SLOT_AW:
                        aw += 1
                        if ar:
                            self.error(f"{where}: AW after AR in one control run")
                        self.bursts.append(aw_slots(slot))
                        count["aw"] += 1
                        payload += 1
                    elif code == SLOT_AR:
                        ar += 1
                        count["ar"] += 1
                        payload += 1
                    elif slot == 0:
                        count["pad"] += 1
                    else:
                        self.error(f"{where}: control slot of class {code}")
                elif kind == RUN_WRITE:
                    self.w_waiting.append(cycle)
                elif kind == RUN_RESPONSE:
                    payload += self._response(slot, where, cycle)
                else:
                    count[f"stream{kind - 4}"] += 1
                    payload += 1
        if aw > 2 or ar > 2:
            self.error(f"seq {fields['seq']}: {aw} AW and {ar} AR in one flit, cycle {cycle}")
        self.timeline.append((cycle, payload))

    def _response(self, slot, where, cycle):
        """One slot of a response run, 1 when it is R data."""
        if self.remaining:
            self.remaining -= 1
            self.counts["rdata"] += 1
            return 1
        code = slot & 0xF
        entries = (slot >> 4) & 0xF
        if code in (SLOT_BDESC, SLOT_RDESC):
            self.overhead.append((cycle, "bdesc" if code == SLOT_BDESC else "rdesc"))
        if code == SLOT_BDESC:
            self.counts["bdesc"] += 1
            if not entries:
                self.error(f"{where}: B descriptor with no entry")
        elif code == SLOT_RDESC:
            self.counts["rdesc"] += 1
            follow = (slot >> 116) & 0x3F
            if not 1 <= entries <= 12 or follow > FOLLOW_MAX or slot >> 122:
                self.error(f"{where}: R descriptor with {entries} entries, FOLLOW {follow}, "
                           f"top bits {slot >> 122:#x}")
            self.remaining = follow
        else:
            self.error(f"{where}: descriptor expected, slot of class {code}")
        return 0

    def _sort_w(self):
        """Tell waiting W slots apart once the AW of their burst is known."""
        while self.w_waiting:
            if self.burst_left is None:
                if not self.bursts:
                    return
                self.burst_left = list(self.bursts.popleft())
            cycle = self.w_waiting.popleft()
            if self.burst_left[0]:
                self.burst_left[0] -= 1
                self.counts["wdata"] += 1
                self.timeline.append((cycle, 1))
            else:
                self.burst_left[1] -= 1
                self.counts["wstrobe"] += 1
                self.overhead.append((cycle, "wstrobe"))
            if self.burst_left == [0, 0]:
                self.burst_left = None

    def payload_between(self, first, last):
        """Payload slots of the flits sent in cycles ``first`` to ``last``."""
        return sum(slots for cycle, slots in self.timeline if first <= cycle <= last)

    def overhead_between(self, first, last):
        """Descriptor and strobe slots of the flits sent in cycles ``first`` to ``last``."""
        return Counter(kind for cycle, kind in self.overhead if first <= cycle <= last)

    def flits_between(self, first, last):
        return sum(1 for cycle in self.flit_cycles if first <= cycle <= last)

    def summary(self):
        keys = ("aw", "ar", "wdata", "wstrobe", "bdesc", "rdesc", "rdata", "stream0", "stream1",
                "stream2", "stream3", "det", "pad", "empty", "reserved", "replayed")
        return ", ".join(f"{key} {self.counts[key]}" for key in keys)
