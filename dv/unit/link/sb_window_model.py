"""Register window of the sideband at message level, written from the link specification."""

TAG_BITS = 4
SENDS = 5
GIVE_UP_LIMIT = 7


class FarRegisters:
    """Registers of the responding die: a write to ``count_addr`` counts writes, addresses at
    or above ``bad_addr`` answer an error, and every other address stores its data."""

    def __init__(self, count_addr, bad_addr):
        self.count_addr = count_addr
        self.bad_addr = bad_addr
        self.values = {}
        self.writes = 0
        self.accesses = []

    def access(self, write, addr, wdata):
        self.accesses.append((write, addr, wdata))
        if addr >= self.bad_addr:
            return 0, 1
        if write:
            if addr == self.count_addr:
                self.writes += 1
            else:
                self.values[addr] = wdata
            return 0, 0
        if addr == self.count_addr:
            return self.writes, 0
        return self.values.get(addr, 0), 0


class WindowModel:
    """One direction of the register window: the requester on one die and the responder and
    registers on the other. Frames on each line are numbered from zero in the order they are
    sent, and ``lost_requests`` and ``lost_replies`` name the frames that never arrive."""

    def __init__(self, registers, tag_bits=TAG_BITS, sends=SENDS, limit=GIVE_UP_LIMIT):
        self.registers = registers
        self.tag_mask = (1 << tag_bits) - 1
        self.sends = sends
        self.limit = limit
        self.tag = 0
        self.give_ups = 0
        self.store = None
        self.requests = 0
        self.request_frames = 0
        self.reply_frames = 0
        self.sent = []
        self.lost_requests = set()
        self.lost_replies = set()

    def requester_restart(self):
        """Reset of the requesting die, or its entry into SBINIT."""
        self.tag = 0
        self.give_ups = 0

    def responder_restart(self):
        """The responding die is reset, enters SBINIT or receives an SBINIT request."""
        self.store = None

    def flush_next(self):
        """True when the next request goes out as a flush."""
        return self.give_ups == self.limit

    def request(self, write, addr, wdata):
        """Response (rdata, err) to one request taken while the session is open."""
        flush = self.flush_next()
        self.requests += 1
        self.tag = (self.tag + 1) & self.tag_mask
        for _ in range(self.sends):
            frame = self.request_frames
            self.request_frames += 1
            self.sent.append((frame, self.tag, flush))
            if frame in self.lost_requests:
                continue
            if flush:
                self.store = None
            elif self.store is None or self.store[0] != self.tag:
                rdata, err = self.registers.access(write, addr, wdata)
                self.store = (self.tag, rdata, err, self.requests)

            # The rules must never answer one request with the reply of another
            assert flush or self.store[3] == self.requests, "answered from the store of an older request"

            frame = self.reply_frames
            self.reply_frames += 1
            if frame in self.lost_replies:
                continue
            self.give_ups = 0
            return (0, 1) if flush else (self.store[1], self.store[2])
        if not flush:
            self.give_ups += 1
        return 0, 1

    def request_failed_by_far_sbinit(self, write, addr, wdata):
        """A request that runs on the far die, but whose reply comes after an SBINIT request
        of the far die that fails it. Its reply frame is still sent."""
        assert not self.flush_next()
        self.requests += 1
        self.tag = (self.tag + 1) & self.tag_mask
        self.sent.append((self.request_frames, self.tag, False))
        self.request_frames += 1
        rdata, err = self.registers.access(write, addr, wdata)
        self.store = (self.tag, rdata, err, self.requests)
        self.reply_frames += 1
        self.give_ups += 1
        return 0, 1

    def request_failed_by_own_sbinit(self, write, addr, wdata):
        """A request that runs on the far die, after which the requesting die enters SBINIT
        before the reply has gone out. The far die drops the reply when its store is emptied."""
        assert not self.flush_next()
        self.requests += 1
        self.tag = (self.tag + 1) & self.tag_mask
        self.sent.append((self.request_frames, self.tag, False))
        self.request_frames += 1
        self.registers.access(write, addr, wdata)
        self.requester_restart()
        self.responder_restart()
        return 0, 1

    def line_tags(self):
        """Tags and flush bits of every register request sent, lost or not, in order."""
        return [(tag, int(flush)) for _, tag, flush in self.sent]
