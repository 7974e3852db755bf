"""Sideband frame and message model written from the link specification."""

FRAME_BITS = 74
DATA_BITS = 64
CRC_POLY = 0x07
MIN_BIT_TIME = 3
BREAK_BITS = 76
GUARD_BITS = 2
ARM_BITS = 75

TYPE_SBINIT_REQ = 0x1
TYPE_SBINIT_RSP = 0x2
TYPE_LT_REQ = 0x3
TYPE_LT_RSP = 0x4
TYPE_MAP_REQ = 0x5
TYPE_MAP_RSP = 0x6
TYPE_ALN_REQ = 0x7
TYPE_ALN_RSP = 0x8
TYPE_RW_REQ = 0x9
TYPE_RW_RSP = 0xA
TYPE_ERROR = 0xB


def crc8_bits(bits, crc=0):
    for b in bits:
        feedback = ((crc >> 7) & 1) ^ (b & 1)
        crc = ((crc << 1) & 0xFF) ^ (CRC_POLY if feedback else 0)
    return crc


def crc8_bytes(data):
    bits = []
    for byte in data:
        bits += [(byte >> (7 - i)) & 1 for i in range(8)]
    return crc8_bits(bits)


def msg_bits(msg):
    return [(msg >> (63 - i)) & 1 for i in range(DATA_BITS)]


def frame_bits(msg):
    """Line levels of one frame, one entry per bit time."""
    data = msg_bits(msg)
    crc = crc8_bits(data)
    return [0] + data + [(crc >> (7 - i)) & 1 for i in range(8)] + [1]


def bit_time_in_use(bit_time):
    return max(bit_time, MIN_BIT_TIME)


def rw_req(tag, write, addr, wdata):
    return (TYPE_RW_REQ << 60) | (tag << 59) | (write << 48) | (addr << 32) | wdata


def msg_type(msg):
    return (msg >> 60) & 0xF


def msg_tag(msg):
    return (msg >> 59) & 1


# The standard check value of this CRC-8 (SMBus PEC) over "123456789"
assert crc8_bytes(b"123456789") == 0xF4


class Wire:
    """One sideband direction: copies the line, can drop or corrupt frames
    and decodes every frame it sees from the line levels alone. A frame whose
    stop bit is low with the line still low one bit time later is a break. It
    goes into ``breaks`` (its first cycle), not into ``frames``, and the next
    frame is looked for once the line has been high for one bit time."""

    def __init__(self, bit_time):
        self.bit_time = bit_time_in_use(bit_time)
        self.breaks = []
        self.stop_check = None
        self.stop_broken = False
        self.high_needed = False
        self.high_run = 0
        self.actions = {}
        self.frames = []
        self.frame_count = 0
        self.cycle = 0
        self.start = None
        self.samples = []
        self.action = None
        self.drop_all = False
        self.injections = []
        self.injected = []
        self.at_once = False
        self.levels = []

    def inject(self, msg, at_once=False):
        """Send ``msg`` as a frame of this line's own, once the sender leaves the line idle, or
        at once, cutting into the sender's frame. A frame of the sender that starts meanwhile, or
        is cut, is lost."""
        self.injections.append(msg)
        self.at_once = at_once

    def step(self, level):
        out = level
        if not self.levels and self.injections and self.start is not None and self.at_once:
            self.action = "drop"
        if not self.levels and self.injections and ((self.start is None and level == 1) or
                                                    self.at_once):
            msg = self.injections.pop(0)
            self.injected.append((self.cycle, msg))
            self.levels = [b for b in frame_bits(msg) for _ in range(self.bit_time)] + [1]
        if self.high_needed:
            self.high_run = self.high_run + 1 if level else 0
            if self.high_run >= self.bit_time:
                self.high_needed = False
        elif self.stop_check is not None:
            start, samples, deadline = self.stop_check
            if level == 1:
                self.frames.append((start, samples))
                self.stop_check = None
            elif self.cycle >= deadline:
                self.breaks.append(start)
                self.frame_count -= 1
                self.stop_check = None
                self.high_needed = True
                self.high_run = 0
        elif self.start is None:
            if level == 0:
                self.start = self.cycle
                self.samples = []
                self.action = "drop" if self.drop_all else self.actions.get(self.frame_count)
                if self.levels:
                    self.action = "drop"
                self.frame_count += 1
        if self.start is not None:
            offset = self.cycle - self.start
            bit = offset // self.bit_time
            if offset % self.bit_time == self.bit_time // 2:
                self.samples.append(level)
                self.stop_broken = False
            elif len(self.samples) == FRAME_BITS and level == 1:
                self.stop_broken = True
            if self.action == "drop":
                out = 1
            elif isinstance(self.action, tuple) and self.action[0] == "flip":
                if bit == self.action[1]:
                    out = level ^ 1
            if offset == FRAME_BITS * self.bit_time - 1:
                if self.samples[-1] == 1 or self.stop_broken:
                    self.frames.append((self.start, list(self.samples)))
                else:
                    stop_sample = self.start + (FRAME_BITS - 1) * self.bit_time + self.bit_time // 2
                    self.stop_check = (self.start, list(self.samples), stop_sample + self.bit_time)
                self.start = None
        if self.levels:
            out = self.levels.pop(0)
        self.cycle += 1
        return out


def decode(samples):
    """Message of a frame's mid-bit samples, or None when it is not a good frame."""
    if len(samples) != FRAME_BITS or samples[0] != 0 or samples[-1] != 1:
        return None
    data = samples[1:1 + DATA_BITS]
    crc = 0
    for b in samples[1 + DATA_BITS:1 + DATA_BITS + 8]:
        crc = (crc << 1) | b
    if crc8_bits(data) != crc:
        return None
    msg = 0
    for b in data:
        msg = (msg << 1) | b
    return msg


class Slip:
    """Line seen from a receiver whose clock is slower than the sender's: one cycle of
    the sender's levels is lost every ``period`` cycles. The lost cycles are given back
    in idle runs longer than any high run inside a frame, so the delay through the
    model stays bounded."""

    def __init__(self, period, bit_time, depth=16):
        self.period = period
        self.idle = ARM_BITS * bit_time_in_use(bit_time)
        self.depth = depth
        self.delay = [1] * depth
        self.cycle = 0
        self.high_run = 0

    def step(self, level):
        self.delay.append(level)
        self.cycle += 1
        self.high_run = self.high_run + 1 if level else 0
        if self.cycle % self.period == 0 and len(self.delay) > 2:
            self.delay.pop(0)
        if len(self.delay) < self.depth and self.high_run > self.idle + self.depth:
            self.delay.insert(0, 1)
        return self.delay.pop(0)
