"""Use of the flit times at a transmitter, and what the packer's sources and credits offered meanwhile."""
from bisect import bisect_left, bisect_right
from collections import Counter

from cocotb.triggers import RisingEdge

from abd_tb_axi import Sig
from abd_tb_flit import KIND_NULL, KIND_SEQ, KIND_TIME, LANE_MASK, FlitMonitor, header_fields
from abd_tb_slots import RUN_IDLE, SLOTS, run_map

CREDIT_BITS = 10
USE_BITS = 5
STREAMS = 4
CLASSES = 8
CLASS_DATA = 2
CLASS_RESPONSE = 3
BUFFER_UNITS = {CLASS_DATA: 320, CLASS_RESPONSE: 320}

# Packer sources by name, with the credit class each one needs
SOURCES = ("aw", "ar", "w", "rsp", "stream0", "stream1", "stream2", "stream3", "det")
SOURCE_CLASS = {"aw": 0, "ar": 1, "w": CLASS_DATA, "rsp": CLASS_RESPONSE,
                "stream0": 4, "stream1": 5, "stream2": 6, "stream3": 7, "det": None}

EMPTY = ("null", "filler")


class FlitTimeMonitor(FlitMonitor):
    """Flit monitor that also files every marker word and flit slot by what it carried.

    A flit slot is two words at 16 lanes, so each entry stands for two cycles of
    the lanes and a marker for one. New sequenced flits are numbered from link
    start by their sequence number, which matches them with the packer's
    hand-overs.
    """

    def __init__(self, name, clock):
        super().__init__(name)
        self.clock = clock
        self.marks = []
        self.fresh_cycles = {}
        self.idle_slots = {}
        self.slot14 = []
        self.next_index = None

    def observe(self, word, cycle):
        bad_before = self.bad_crc
        word = super().observe(word, cycle)
        if self.position is None:
            return word
        now = self.clock()
        if self.position == 0:
            self.marks.append((now, "marker"))
            return word
        if (self.position - 1) % 2:
            return word

        # First word of a flit slot
        if self.pending is None:
            self.marks.append((now, "undecoded" if self.bad_crc > bad_before else "filler"))
            return word
        fields = header_fields(self.pending[0] & LANE_MASK)
        kind = fields["kind"]
        if kind == KIND_SEQ:
            self.marks.append((now, self._number(self.pending[0] & LANE_MASK, now)))
        elif kind == KIND_TIME:
            self.marks.append((now, "time"))
        elif kind == KIND_NULL:
            self.marks.append((now, "null"))
        else:
            self.marks.append((now, "undecoded"))
        return word

    def _number(self, header, now):
        fields = header_fields(header)
        seq = fields["seq"]
        if self.next_index is None:
            self.next_index = seq
        ahead = (seq - self.next_index) & 0xFF
        if ahead >= 192:
            return "replay"
        index = self.next_index + ahead
        self.fresh_cycles[index] = now
        self.idle_slots[index] = idle_run_slots(header)
        self.slot14.append((now, index, seq % 4 == 0, fields["det"]))
        self.next_index = index + 1
        return "seq"

    def shares(self, first, last):
        """Cycles of each kind of use in ``first`` to ``last``, stalls and gaps as the rest."""
        words = Counter()
        for cycle, kind in self.marks:
            if first <= cycle <= last:
                words[kind] += 1 if kind == "marker" else 2
        cycles = last - first + 1
        words["stall"] = cycles - sum(words.values())
        return words, cycles

    def empty_cycles(self, first, last):
        return [cycle for cycle, kind in self.marks if first <= cycle <= last and kind in EMPTY]

    def slot14_use(self, first, last):
        """Reserved flits, those of them sent without a message, and messages in reserved and other flits."""
        use = Counter()
        for cycle, _, reserved, det in self.slot14:
            if not first <= cycle <= last:
                continue
            if reserved:
                use["reserved"] += 1
                use["reserved empty" if not det else "det reserved"] += 1
            elif det:
                use["det other"] += 1
        return use


def idle_run_slots(header):
    """Slots of a sequenced flit that its run map leaves idle, slot 14 not counted when reserved."""
    fields = run_map(header)
    last = SLOTS - 1 if fields["det"] or fields["seq"] % 4 == 0 else SLOTS
    ends = (fields["b0"], fields["b1"], last)
    starts = (0, fields["b0"], fields["b1"])
    return sum(end - start for start, end, kind in zip(starts, ends, fields["types"]) if kind == RUN_IDLE)


def field(value, index, bits):
    return (value >> (bits * index)) & ((1 << bits) - 1)


class SourceProbe:
    """Samples the packer's source ports and the credit unit of one die every cycle.

    The ports are read inside ``abd_top`` by hierarchy. A source waits with
    credit when it offers a slot (``count`` above zero or ``valid``) and its
    class has at least one unit in ``cr_avail``.
    """

    def __init__(self, env, side):
        self.env = env
        self.side = side
        top = getattr(env.dut, f"u_die_{side}")
        names = ("as_aw_valid", "as_ar_valid", "as_w_count", "am_rsp_count", "st_tx_count", "dt_valid",
                 "cr_avail", "rp_full", "pk_flit_valid", "pk_flit_kind", "rp_flit_ready",
                 "pk_cr_use_valid", "pk_cr_use", "rx_cr_ret_valid", "rx_cr_ret_class", "rx_cr_ret_count",
                 "rcv_used", "ls_active", "pk_dt_ready")
        self.sig = {name: Sig(getattr(top, name)) for name in names}
        self.waiting = {}
        self.blocked = {}
        self.full = {}
        self.handovers = []
        self.det_accepts = []
        self.used = [0] * CLASSES
        self.returned = [0] * CLASSES
        self.use_events = {c: [] for c in BUFFER_UNITS}
        self.return_events = {c: [] for c in BUFFER_UNITS}
        self.held = {c: [] for c in BUFFER_UNITS}
        self.running = True

    def sample(self):
        s = self.sig
        avail = s["cr_avail"].get()
        streams = s["st_tx_count"].get()
        offered = {"aw": s["as_aw_valid"].get(), "ar": s["as_ar_valid"].get(),
                   "w": s["as_w_count"].get(), "rsp": s["am_rsp_count"].get(),
                   "det": s["dt_valid"].get()}
        for c in range(STREAMS):
            offered[f"stream{c}"] = field(streams, c, 3)
        waiting = blocked = 0
        for bit, name in enumerate(SOURCES):
            if not offered[name]:
                continue
            credit_class = SOURCE_CLASS[name]
            if credit_class is None or field(avail, credit_class, CREDIT_BITS):
                waiting |= 1 << bit
            else:
                blocked |= 1 << bit
        return waiting, blocked

    async def run(self):
        s = self.sig
        clock = self.env.clock[self.side]
        while self.running:
            await RisingEdge(clock)
            if self.env.in_reset[self.side]:
                continue
            cycle = self.env.cycles[self.side]
            if s["ls_active"].get():
                self.waiting[cycle], self.blocked[cycle] = self.sample()
                self.full[cycle] = s["rp_full"].get()
            if s["pk_flit_valid"].get() and s["rp_flit_ready"].get() and s["pk_flit_kind"].get() == KIND_SEQ:
                self.handovers.append(cycle)
            if s["dt_valid"].get() and s["pk_dt_ready"].get():
                self.det_accepts.append(cycle)

            # Credit loop of the data and response classes
            if s["pk_cr_use_valid"].get():
                use = s["pk_cr_use"].get()
                for c in BUFFER_UNITS:
                    units = field(use, c, USE_BITS)
                    if units:
                        self.used[c] += units
                        self.use_events[c].append((cycle, self.used[c]))
            if s["rx_cr_ret_valid"].get():
                c = s["rx_cr_ret_class"].get()
                if c in BUFFER_UNITS:
                    self.returned[c] += s["rx_cr_ret_count"].get()
                    self.return_events[c].append((cycle, self.returned[c]))
            used = s["rcv_used"].get()
            for c in BUFFER_UNITS:
                self.held[c].append((cycle, field(used, c, CREDIT_BITS)))

    def source_shares(self, first, last):
        """Share of cycles in which each source waited with credit, and without."""
        cycles = [c for c in range(first, last + 1) if c in self.waiting]
        out = {}
        for bit, name in enumerate(SOURCES):
            ready = sum(1 for c in cycles if self.waiting[c] >> bit & 1)
            stuck = sum(1 for c in cycles if self.blocked[c] >> bit & 1)
            out[name] = (ready / max(1, len(cycles)), stuck / max(1, len(cycles)))
        return out

    def credit_round_trip(self, credit_class, first, last):
        """Cycles from the use of each unit to the return that gives it back, for units used in the window.

        The far receiver returns its whole buffer once at link start, so unit ``u``
        comes back with returned unit ``u + size``.
        """
        size = BUFFER_UNITS[credit_class]
        returns = self.return_events[credit_class]
        return_totals = [total for _, total in returns]
        trips = []
        for cycle, total in self.use_events[credit_class]:
            if first <= cycle <= last:
                # The last unit of each flit stands for the flit
                at = bisect_right(return_totals, total + size - 1)
                if at < len(returns):
                    trips.append(returns[at][0] - cycle)
        return trips


def empty_causes(monitor, probe, first, last):
    """Why each empty flit time of the window went out empty, judged at its hand-over cycle.

    The hand-over cycle is the PHY cycle less the delay of the last fresh sequenced
    flit before it. Fresh flits are numbered from 0 at link start, as the packer
    counts its sequenced hand-overs, so the number picks the hand-over.
    """
    fresh = sorted((cycle, index) for index, cycle in monitor.fresh_cycles.items())
    fresh_cycles = [cycle for cycle, _ in fresh]
    causes = Counter()
    waiting_sources = Counter()
    cases = []
    for cycle in monitor.empty_cycles(first, last):
        at = bisect_right(fresh_cycles, cycle) - 1
        if at < 0:
            causes["unmatched"] += 1
            continue
        phy_cycle, index = fresh[at]
        if index >= len(probe.handovers):
            causes["unmatched"] += 1
            continue
        delay = phy_cycle - probe.handovers[index]
        decided = cycle - delay
        window = [decided - 1, decided]
        if any(probe.full.get(c) for c in window):
            causes["replay full"] += 1
            continue
        waiting = ~0
        blocked = 0
        for c in window:
            waiting &= probe.waiting.get(c, 0)
            blocked |= probe.blocked.get(c, 0)
        if waiting:
            causes["sources waited with credit"] += 1
            names = [name for bit, name in enumerate(SOURCES) if waiting >> bit & 1]
            waiting_sources.update(names)
            if len(cases) < 20:
                cases.append((cycle, decided, delay, names))
        elif blocked:
            causes["sources waited without credit"] += 1
        else:
            causes["no source offered"] += 1
    return causes, waiting_sources, cases


def reserved_missed(monitor, probe, first, last):
    """Reserved flits of the window sent empty although a deterministic message waited before their hand-over.

    Messages go into slot 14 in the order they were accepted, so the message
    still waiting when reserved flit ``i`` is handed over is the one after the
    messages carried by flits up to ``i``. Returns its wait up to that hand-over
    for every such flit.
    """
    carried = sorted(index for _, index, _, det in monitor.slot14 if det)
    accepts = probe.det_accepts
    waits = []
    for cycle, index, reserved, det in monitor.slot14:
        if not reserved or det or not first <= cycle <= last or index >= len(probe.handovers):
            continue
        handover = probe.handovers[index]
        placed = bisect_right(carried, index)
        if bisect_left(accepts, handover) > placed:
            waits.append(handover - accepts[placed])
    return waits


def part_filled(monitor, probe, first, last, cycles=3):
    """Sequenced flits of the window with idle run slots, and those handed over while a source waited.

    A source counts when it waited with credit in each of the ``cycles`` cycles up
    to the hand-over. The flit was planned before that, so this only points at
    flits the packer might have filled.
    """
    flits = slots = waited = 0
    sources = Counter()
    for index, cycle in monitor.fresh_cycles.items():
        idle = monitor.idle_slots.get(index, 0)
        if not idle or not first <= cycle <= last or index >= len(probe.handovers):
            continue
        flits += 1
        slots += idle
        handover = probe.handovers[index]
        waiting = ~0
        for c in range(handover - cycles + 1, handover + 1):
            waiting &= probe.waiting.get(c, 0)
        if waiting:
            waited += 1
            sources.update(name for bit, name in enumerate(SOURCES) if waiting >> bit & 1)
    return flits, slots, waited, sources
