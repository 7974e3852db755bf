"""Deterministic message wait at the packer's port, acceptance to the first hand-over of its flit."""
from bisect import bisect_left, bisect_right
from collections import Counter, deque

from abd_tb_axi import Sig
from abd_tb_flit import KIND_SEQ, KIND_TIME

BOUND = {False: 8, True: 4}
FLIT_CYCLES = {False: 2, True: 4}
HEADER_DET = 28

# Longest run of rp_flit_ready low while the replay unit takes a flit every flit time
NOMINAL_LOW = {False: 1, True: 3}

# Flits a retrain can leave planned at 16 lanes: one offered and one being built
HELD_AT_RETRAIN = 2

# Per cycle: sequenced or time flit handed over, flit offered, replay unit ready, replay RAM full
TRACE = {(kind, ready, valid, full): ord("S" if kind == KIND_SEQ else "T" if kind else
                                         "F" if full else "o" if valid else "r" if ready else ".")
         for kind in (0, KIND_SEQ, KIND_TIME) for ready in (0, 1) for valid in (0, 1) for full in (0, 1)}

SIGNALS = ("dt_valid", "pk_dt_ready", "dt_deadline", "pk_flit_valid", "pk_flit_kind", "pk_flit_deadline",
           "pk_flit_data", "rp_flit_ready", "rp_full", "ls_tx_width8", "ls_link_init")


class HandOver:
    __slots__ = ("accepted", "deadline", "width8", "early", "handed")

    def __init__(self, accepted, deadline, width8, early):
        self.accepted = accepted
        self.deadline = deadline
        self.width8 = width8
        self.early = early
        self.handed = None


class HandOverProbe:
    """Follows ``dt_*`` and the flit hand-over of one die's packer by hierarchy.

    A message belongs to the first sequenced flit handed over with its
    ``dt_deadline`` on ``pk_flit_deadline``. Replays go out of the replay RAM,
    so a flit reaches this port once. The bound assumes the replay unit takes
    a flit every flit time, so we also keep the stretches where it could not:
    runs of ``rp_flit_ready`` low longer than in steady flow (markers, PHY
    gaps, replays, retrains), ``rp_full`` and time flits.
    """

    def __init__(self, side, signals):
        self.side = side
        self.sig = signals
        self.pending = deque()
        self.messages = []
        self.strays = []
        self.holds = []
        self.low_runs = Counter()
        self.low_since = None
        self.low_width8 = False
        self.full = []
        self.full_since = None
        self.time_flits = []
        self.flits = []
        self.count = 0
        self.seen_16 = False
        self.handed_at_8 = 0
        self.eight_lanes_from = None
        self.edge = 0
        self.first_edge = None
        self.trace = bytearray()
        self.breach = None

    @classmethod
    def on_die(cls, env, side):
        top = getattr(env.dut, f"u_die_{side}")
        return cls(side, {name: Sig(getattr(top, name)) for name in SIGNALS})

    def step(self, edge, instant):
        s = self.sig
        self.edge = edge
        if s["ls_link_init"].get():
            self.count = 0

        # Acceptance
        if s["pk_dt_ready"].get() and s["dt_valid"].get():
            width8 = bool(s["ls_tx_width8"].get())
            early = width8 and self.seen_16 and self.eight_lanes_from is None
            message = HandOver(edge, s["dt_deadline"].get(), width8, early)
            self.pending.append(message)
            self.messages.append(message)

        # Replay unit held beyond its rate, and replay RAM full
        ready = s["rp_flit_ready"].get()
        if not ready and self.low_since is None:
            self.low_since = edge
            self.low_width8 = bool(s["ls_tx_width8"].get())
        elif ready and self.low_since is not None:
            length = edge - self.low_since
            self.low_runs[length] += 1
            if length > NOMINAL_LOW[self.low_width8]:
                self.holds.append((self.low_since, edge - 1))
            self.low_since = None
        full = s["rp_full"].get()
        if full and self.full_since is None:
            self.full_since = edge
        elif not full and self.full_since is not None:
            self.full.append((self.full_since, edge - 1))
            self.full_since = None

        # Hand-over, with one letter a cycle kept for the breach report
        if self.first_edge is None:
            self.first_edge = edge
        valid = s["pk_flit_valid"].get()
        kind = s["pk_flit_kind"].get() if ready and valid else 0
        self.trace.append(TRACE[(kind, ready, valid, full)])
        if not (ready and valid):
            return
        if kind == KIND_TIME:
            self.time_flits.append(edge)
            return
        if kind != KIND_SEQ:
            return
        width8 = bool(s["ls_tx_width8"].get())
        if not width8:
            self.seen_16 = True
        elif self.seen_16 and self.eight_lanes_from is None:
            self.handed_at_8 += 1
            if self.handed_at_8 > HELD_AT_RETRAIN:
                self.eight_lanes_from = edge
        deadline = s["pk_flit_deadline"].get()

        # A deadline of 0 is legal, so only then look at the header
        carries = deadline != 0
        if not carries and self.pending and self.pending[0].deadline == 0:
            carries = bool(s["pk_flit_data"].get() >> HEADER_DET & 1)
        self.flits.append((edge, self.count % 4 == 0, carries))
        self.count += 1
        if not carries:
            return
        if self.pending and self.pending[0].deadline == deadline:
            message = self.pending.popleft()
            message.handed = edge
        else:
            self.strays.append((edge, deadline))

    def finish(self):
        if self.low_since is not None:
            self.holds.append((self.low_since, self.edge))
        if self.full_since is not None:
            self.full.append((self.full_since, self.edge))

    # Evaluation
    def _cause(self, message):
        first, last = message.accepted, message.handed
        if message.early:
            return "planned at 16 lanes"
        if _overlaps(self.holds, first, last):
            return "replay unit held"
        if _overlaps(self.full, first, last):
            return "replay RAM full"
        at = bisect_left(self.time_flits, first)
        if at < len(self.time_flits) and self.time_flits[at] <= last:
            return "time flit"
        return None

    def _lost(self, message):
        """Cycles of the wait in which the replay unit was held beyond its rate or took a time flit."""
        first, last = message.accepted, message.handed
        lost = sum(max(0, length - NOMINAL_LOW[message.width8]) for length in _clipped(self.holds, first, last))
        lost += sum(_clipped(self.full, first, last))
        times = bisect_right(self.time_flits, last) - bisect_left(self.time_flits, first)
        return lost + FLIT_CYCLES[message.width8] * times

    def evaluate(self, log, expected):
        """Log the wait of every message and return what fails.

        Breaches of the bound are the figure, not a functional failure, so they
        go to ``breach`` for the test to compare on its own.
        """
        side = self.side
        problems = []
        done = [m for m in self.messages if m.handed is not None]
        if len(done) != expected or self.pending or self.strays:
            problems.append(f"{side} packer: {len(self.messages)} messages accepted, {len(done)} handed over, "
                            f"{expected} sent, {len(self.pending)} never handed over, flits with a deadline "
                            f"no waiting message had {self.strays[:4]}")
        if not done:
            return problems
        every = Counter(m.handed - m.accepted for m in done)
        checked = Counter()
        excluded = {}
        breaches = []
        net = 0
        for message in done:
            wait = message.handed - message.accepted
            net = max(net, wait - self._lost(message))
            cause = self._cause(message)
            if cause is None:
                checked[wait] += 1
                if wait > BOUND[message.width8]:
                    breaches.append(message)
            else:
                excluded.setdefault(cause, Counter())[wait] += 1
        lanes = sorted({8 if m.width8 else 16 for m in done})
        log.info("%s packer, deterministic wait in cycles at %s lanes, all %d messages: %s", side, lanes,
                 len(done), dict(sorted(every.items())))
        log.info("%s packer, wait with the replay unit at its rate (%d messages, bound %s): %s", side,
                 sum(checked.values()), [BOUND[w == 8] for w in lanes], dict(sorted(checked.items())))
        for cause, waits in sorted(excluded.items()):
            log.info("%s packer, wait with %s: %d messages, %s", side, cause, sum(waits.values()),
                     dict(sorted(waits.items())))
        log.info("%s packer, largest wait less the cycles the replay unit lost: %d", side, net)
        log.info("%s packer, rp_flit_ready low runs by length: %s", side, dict(sorted(self.low_runs.items())))

        # Reserved slots over the message phase
        first = done[0].accepted
        last = done[-1].handed
        window = [(reserved, carries) for edge, reserved, carries in self.flits if first <= edge <= last]
        reserved = sum(1 for r, _ in window if r)
        empty = sum(1 for r, c in window if r and not c)
        elsewhere = sum(1 for r, c in window if c and not r)
        log.info("%s packer, %d sequenced flits from the first acceptance to the last message handed over, "
                 "%d reserved, %d of them sent without a message, %d messages in unreserved flits", side,
                 len(window), reserved, empty, elsewhere)

        accepted = [m.accepted for m in self.messages]
        for message in breaches[:10]:
            at = bisect_left(accepted, message.accepted)
            gap = message.accepted - accepted[at - 1] if at else None
            start = max(0, message.accepted - 8 - self.first_edge)
            cut = message.accepted - self.first_edge - start
            cycles = self.trace[start:message.handed + 1 - self.first_edge].decode()
            log.error("%s packer: message accepted at cycle %d at %d lanes handed over %d cycles later, "
                      "bound %d, %s cycles after the message before, flits %s|%s", side,
                      message.accepted, 8 if message.width8 else 16, message.handed - message.accepted,
                      BOUND[message.width8], gap, cycles[:cut], cycles[cut:])
        if breaches:
            worst = max(m.handed - m.accepted for m in breaches)
            self.breach = (f"{side} packer: {len(breaches)} deterministic messages handed over after the "
                           f"bound with the replay unit at its rate, up to {worst} cycles")
        return problems


def _clipped(spans, first, last):
    """Lengths of the disjoint (start, end) spans, sorted by start, cut to first..last."""
    at = max(0, bisect_left(spans, (first + 1,)) - 1)
    lengths = []
    while at < len(spans) and spans[at][0] <= last:
        start, end = spans[at]
        if end >= first:
            lengths.append(min(end, last) - max(start, first) + 1)
        at += 1
    return lengths


def _overlaps(spans, first, last):
    return bool(_clipped(spans, first, last))
