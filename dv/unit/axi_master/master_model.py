"""Wire formats of the master side, written from the flit format specification."""

FIXED, INCR, WRAP = 0, 1, 2
SC_IDLE, SC_AW, SC_AR, SC_WDATA = 0, 1, 2, 5
CT_AW, CT_AR, CT_BDESC, CT_RDESC = 1, 2, 3, 4


def beat_addresses(addr, length, size, burst):
    """Address of every beat as AXI defines it."""
    step = 1 << size
    beats = length + 1
    if burst == FIXED:
        return [addr] * beats
    if burst == WRAP:
        span = beats * step
        base = addr - addr % span
        return [base + (addr - base + n * step) % span for n in range(beats)]
    aligned = addr - addr % step
    return [addr] + [aligned + n * step for n in range(1, beats)]


def active_lanes(address, size):
    """Byte lanes of a beat that carry packed bytes."""
    step = 1 << size
    first = address % 64
    return list(range(first, first + step - address % step))


def packed_layout(addr, length, size, burst):
    """(beat, lane) of every packed byte, in packed order."""
    layout = []
    for beat, address in enumerate(beat_addresses(addr, length, size, burst)):
        layout += [(beat, lane) for lane in active_lanes(address, size)]
    return layout


class Txn:
    """One AXI transaction as the far slave side sends it."""

    def __init__(self, write, tag, ident, addr, length, size, burst,
                 lock=0, cache=0, prot=0, qos=0, region=0):
        self.write = write
        self.tag = tag
        self.id = ident
        self.addr = addr
        self.len = length
        self.size = size
        self.burst = burst
        self.lock = lock
        self.cache = cache
        self.prot = prot
        self.qos = qos
        self.region = region
        self.layout = packed_layout(addr, length, size, burst)
        self.total = len(self.layout)
        self.data = b""
        self.strobe = []

    def fields(self):
        return (self.id, self.addr, self.len, self.size, self.burst, self.lock,
                self.cache, self.prot, self.qos, self.region)

    def strobe_range(self):
        """(first, last) when the strobes are one contiguous range, else None."""
        ones = [j for j, bit in enumerate(self.strobe) if bit]
        if ones and ones[-1] - ones[0] + 1 == len(ones):
            return ones[0], ones[-1]
        return None

    def control_slot(self):
        value = CT_AW if self.write else CT_AR
        value |= self.tag << 4 | self.id << 10 | self.addr << 18 | self.len << 82
        value |= self.size << 90 | self.burst << 93 | self.lock << 95
        value |= self.cache << 96 | self.prot << 100 | self.qos << 103
        value |= self.region << 107
        if self.write:
            span = self.strobe_range()
            if span is None:
                value |= 1 << 127
            else:
                value |= span[0] << 111 | span[1] << 119
        return value

    def data_slots(self):
        """Packed W data slots, then the strobe slots where they are needed."""
        padded = self.data + bytes(-len(self.data) % 16)
        slots = [int.from_bytes(padded[i:i + 16], "little")
                 for i in range(0, len(padded), 16)]
        if self.strobe_range() is None:
            bits = sum(bit << j for j, bit in enumerate(self.strobe))
            for i in range((self.total + 127) // 128):
                slots.append((bits >> (128 * i)) & ((1 << 128) - 1))
        return slots

    def expected_beats(self):
        """Per W beat: (data lanes dict, strobe mask) as the AXI slave must see it."""
        beats = [[{}, 0] for _ in range(self.len + 1)]
        for j, (beat, lane) in enumerate(self.layout):
            if self.strobe[j]:
                beats[beat][0][lane] = self.data[j]
                beats[beat][1] |= 1 << lane
        return beats

    def slots_completed(self, beat):
        """R data slots that beat `beat` completes, under the R-data rule."""
        upto = sum(1 for b, _ in self.layout if b <= beat)
        before = sum(1 for b, _ in self.layout if b < beat)
        count = upto // 16 - before // 16
        if beat == self.len and upto % 16:
            count += 1
        return count


def decode_bdesc(slot):
    count = (slot >> 4) & 0xF
    return [((slot >> (8 + 8 * k)) & 0x3F, (slot >> (14 + 8 * k)) & 3)
            for k in range(count)]


def decode_rdesc(slot):
    count = (slot >> 4) & 0xF
    out = []
    for k in range(count):
        entry = (slot >> (8 + 9 * k)) & 0x1FF
        out.append((entry & 0x3F, (entry >> 6) & 3, entry >> 8))
    return out
