"""Testbench of the slave-side bridge: host driver, far-side model and checks."""
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, ReadOnly

from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import (AxiAWSource, AxiWSource, AxiBSink,
                                        AxiARSource, AxiRSink)

import slave_model as sm

CLOCK_NS = 3
# A response is received once its last slot is this many cycles behind a flush
RECEIVE_WINDOW = 130
SLOTS = 15


class Op:
    """One host request and everything expected of it."""

    def __init__(self, kind, ident, addr, length, size, burst, beats=None):
        self.kind = kind
        self.id = ident
        self.addr = addr
        self.len = length
        self.size = size
        self.burst = burst
        self.beats = beats
        self.lock = 0
        self.cache = 0
        self.prot = 0
        self.qos = 0
        self.region = 0
        self.bad = sm.bad_burst(addr, length, size, burst)
        self.local_err = self.bad
        self.tag = None
        self.resp = None
        self.resps = None
        self.expect = None
        self.sent = False
        self.sent_cycle = None
        self.maybe = False
        self.done = False
        self.killed = False
        self.accepted = False
        self.rsp_queued = False


def pause_gen(rng, busy, hold=None):
    while True:
        yield (hold is not None and hold[0]) or rng.random() < busy


class SlaveTb:
    def __init__(self, dut, seed, flit_rate=0.5, take_rate=0.7, bp=0.3,
                 inject=0.0, exec_rate=0.5):
        self.dut = dut
        self.rng = random.Random(seed)
        self.flit_rate = flit_rate
        self.take_rate = take_rate
        self.inject = inject
        self.exec_rate = exec_rate
        self.cycle = 0
        self.errors = []
        self.mem = {}
        self.ref = {}
        self.far_reset()
        self.host_w = {}
        self.host_r = {}
        self.to_far_w = {}
        self.to_far_r = {}
        self.r_progress = {}
        self.completed = 0
        self.issued = 0
        self.far_seen_after_flush = []
        self.flushing = False
        self.hold_flits = False
        self.read_done_cycles = []
        self.failed_mode = False
        self.max_used = 0
        self.max_tags = 0
        self.sent_aw = deque()
        self.sent_ar = deque()
        # Rate knobs: full W take, one flit every flit_gap cycles with every
        # slot used, far reads that start latency cycles after the AR and
        # return beat_rate beats a cycle in descriptors of up to 12 entries.
        # The receive check accepts a flit every other cycle at most.
        self.full_take = False
        self.flit_gap = 2
        self.full_flits = False
        self.last_flit = -100
        self.latency = 0
        self.beat_rate = None
        self.group = []
        self.r_hold = [False]
        self.trace = None
        self.w_trace = None
        self.w_slots_max = 0
        self.one_flit = None
        self.forced_kinds = []
        # Malformed R descriptors. With parse set the slot classes come from
        # the response stream parse of the receive check, as on the link.
        # corrupt asks for the follow count of R descriptor number "at" to be
        # made wrong ("short", "long" or "empty"), and cut_extra ends the flit
        # that carries it that many slots after it.
        self.parse = False
        self.corrupt = None
        self.cut_extra = None
        self.cut_item = None
        self.broken = False
        self.r_descs = 0
        self.desc_entries = None
        self.malformed = 0
        self.flagged = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        bus = AxiBus.from_prefix(dut, "s_axi")
        self.aw = AxiAWSource(bus.write.aw, dut.clk, dut.rst_n, False)
        self.w = AxiWSource(bus.write.w, dut.clk, dut.rst_n, False)
        self.b = AxiBSink(bus.write.b, dut.clk, dut.rst_n, False)
        self.ar = AxiARSource(bus.read.ar, dut.clk, dut.rst_n, False)
        self.r = AxiRSink(bus.read.r, dut.clk, dut.rst_n, False)
        self.b.set_pause_generator(pause_gen(random.Random(seed + 1), bp))
        self.r.set_pause_generator(pause_gen(random.Random(seed + 2), bp, self.r_hold))
        self.link(up=1, failed=0, retrain=0)
        dut.ls_flush.value = 0
        dut.pk_aw_ready.value = 0
        dut.pk_ar_ready.value = 0
        dut.pk_w_take.value = 0
        dut.rx_flit_valid.value = 0
        dut.rx_flit_slots.value = 0
        dut.rx_flit_types.value = 0

    # Far side state, also cleared by a link flush
    def far_reset(self):
        self.aw_wait = deque()
        self.w_cur = []
        self.far_writes = []
        self.far_reads = []
        self.active_reads = []
        self.b_pending = []
        self.stream = deque()
        self.outstanding = 0
        self.owed = 0
        self.leaked = 0

    def link(self, up, failed, retrain):
        self.dut.ls_link_up.value = up
        self.dut.ls_failed.value = failed
        self.dut.ls_retrain.value = retrain

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            self.check_quiet()
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def check_quiet(self):
        dut = self.dut
        for name in ("s_axi_awready", "s_axi_wready", "s_axi_bvalid",
                     "s_axi_arready", "s_axi_rvalid", "as_aw_valid",
                     "as_ar_valid", "as_w_count", "as_rcv_free", "as_rsp_err"):
            if int(getattr(dut, name).value) != 0:
                self.fail(f"{name} high in reset")

    def start(self):
        cocotb.start_soon(self.accept_loop())
        cocotb.start_soon(self.far_loop())
        cocotb.start_soon(self.b_loop())
        cocotb.start_soon(self.r_loop())

    async def accept_loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.rst_n.value):
                if self.trace is not None:
                    self.trace.append((int(dut.s_axi_rvalid.value), int(dut.s_axi_rready.value)))
                if self.w_trace is not None:
                    self.w_trace.append(int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value))
                if int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value):
                    self.sent_aw.popleft().accepted = True
                if int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value):
                    self.sent_ar.popleft().accepted = True

    # Host side
    async def issue(self, op):
        if self.failed_mode:
            op.local_err = True
        if self.broken:
            op.killed = True
        queue = self.host_w if op.kind == "w" else self.host_r
        queue.setdefault(op.id, deque()).append(op)
        if not op.local_err:
            far = self.to_far_w if op.kind == "w" else self.to_far_r
            far.setdefault(op.id, deque()).append(op)
        self.issued += 1
        (self.sent_aw if op.kind == "w" else self.sent_ar).append(op)
        if op.kind == "w":
            aw = self.aw._transaction_obj()
            aw.awid, aw.awaddr, aw.awlen = op.id, op.addr, op.len
            aw.awsize, aw.awburst = op.size, op.burst
            aw.awlock, aw.awcache, aw.awprot = op.lock, op.cache, op.prot
            aw.awqos, aw.awregion = op.qos, op.region
            await self.aw.send(aw)
            for k, (data, strb) in enumerate(op.beats):
                w = self.w._transaction_obj()
                w.wdata, w.wstrb, w.wlast = data, strb, int(k == op.len)
                await self.w.send(w)
            if not op.local_err:
                packed, strb = sm.pack_write(op.addr, op.len, op.size,
                                             op.burst, op.beats)
                layout, _ = sm.beat_layout(op.addr, op.len, op.size, op.burst)
                for (a, lane, count, poff) in layout:
                    for k in range(count):
                        if strb[poff + k]:
                            self.ref[sm.byte_address(a, lane + k)] = packed[poff + k]
        else:
            ar = self.ar._transaction_obj()
            ar.arid, ar.araddr, ar.arlen = op.id, op.addr, op.len
            ar.arsize, ar.arburst = op.size, op.burst
            ar.arlock, ar.arcache, ar.arprot = op.lock, op.cache, op.prot
            ar.arqos, ar.arregion = op.qos, op.region
            await self.ar.send(ar)

    async def b_loop(self):
        while True:
            b = await self.b.recv()
            ident, resp = int(b.bid), int(b.bresp)
            queue = self.host_w.get(ident)
            if not queue:
                self.fail(f"B for id {ident} with nothing outstanding")
                continue
            op = queue.popleft()
            want = sm.SLVERR if (op.local_err or op.killed) else op.resp
            if op.maybe and resp == sm.SLVERR:
                want = sm.SLVERR
            if want is None:
                self.fail(f"B id {ident} before the far side answered")
            elif resp != want:
                self.fail(f"B id {ident} addr {op.addr:#x} resp {resp} want {want}")
            op.done = True
            self.completed += 1

    async def r_loop(self):
        while True:
            r = await self.r.recv()
            ident = int(r.rid)
            queue = self.host_r.get(ident)
            if not queue:
                self.fail(f"R for id {ident} with nothing outstanding")
                continue
            op = queue[0]
            n = self.r_progress.get(ident, 0)
            data, resp, last = int(r.rdata), int(r.rresp), int(r.rlast)
            err = op.local_err or op.killed
            if op.maybe and n == 0 and int(r.rresp) == sm.SLVERR and int(r.rdata) == 0:
                op.killed = err = True
            if not err and op.expect is None:
                self.fail(f"R id {ident} before the far side answered")
                err = True
            want_resp = sm.SLVERR if err else op.resps[n]
            want_data = 0 if err else sm.lanes_to_int(op.expect[n])
            if resp != want_resp:
                self.fail(f"R id {ident} addr {op.addr:#x} beat {n} resp {resp} want {want_resp}")
            if data != want_data:
                self.fail(f"R id {ident} addr {op.addr:#x} len {op.len} size {op.size} "
                          f"burst {op.burst} beat {n} data mismatch")
            if last != int(n == op.len):
                self.fail(f"R id {ident} beat {n} last {last}")
            if n == op.len:
                queue.popleft()
                self.r_progress[ident] = 0
                op.done = True
                self.completed += 1
                self.read_done_cycles.append(self.cycle)
            else:
                self.r_progress[ident] = n + 1

    def outstanding_ops(self):
        return sum(len(q) for q in self.host_w.values()) + \
            sum(len(q) for q in self.host_r.values())

    async def wait_idle(self, limit):
        start = self.cycle
        while self.outstanding_ops():
            await RisingEdge(self.dut.clk)
            if self.cycle - start > limit:
                self.fail(f"watchdog: {self.outstanding_ops()} requests outstanding")
                return False
        return True

    # Far side, once per cycle at the falling edge
    async def far_loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                dut.pk_aw_ready.value = 0
                dut.pk_ar_ready.value = 0
                dut.pk_w_take.value = 0
                dut.rx_flit_valid.value = 0
                continue
            if int(dut.ls_flush.value):
                continue
            self.flagged += int(dut.as_rsp_err.value)
            self.far_requests()
            self.far_execute()
            self.far_respond()
            self.far_flit()

    def far_requests(self):
        dut, rng = self.dut, self.rng
        ready = int(int(dut.as_aw_valid.value) and rng.random() < self.take_rate)
        dut.pk_aw_ready.value = ready
        if ready:
            self.take_aw(int(dut.as_aw_slot.value))
        ready = int(int(dut.as_ar_valid.value) and rng.random() < self.take_rate)
        dut.pk_ar_ready.value = ready
        if ready:
            self.take_ar(int(dut.as_ar_slot.value))
        count = int(dut.as_w_count.value)
        self.w_slots_max = max(self.w_slots_max, count)
        if self.full_take:
            take = count
        else:
            take = rng.randint(0, count) if rng.random() < self.take_rate else 0
        dut.pk_w_take.value = take
        if take:
            slots = int(dut.as_w_slots.value)
            strobes = int(dut.as_w_strobe.value)
            for k in range(take):
                self.take_w((slots >> (128 * k)) & ((1 << 128) - 1), (strobes >> k) & 1)

    def match(self, table, fields, kind):
        queue = table.get(fields["id"])
        # A request ended by a response error may have been refused and never sent
        while queue and queue[0].killed and len(queue) > 1 and any(
                fields[key] != getattr(queue[0], key) for key in ("addr", "len", "size", "burst")):
            queue.popleft()
        if not queue:
            self.fail(f"{kind} for id {fields['id']} that the host did not send")
            return None
        op = queue.popleft()
        for key in ("addr", "len", "size", "burst", "lock", "cache", "prot",
                    "qos", "region"):
            if fields[key] != getattr(op, key):
                self.fail(f"{kind} id {op.id} field {key} {fields[key]} want {getattr(op, key)}")
        op.tag = fields["tag"]
        return op

    def take_aw(self, slot):
        fields = sm.decode_req(slot)
        if fields["type"] != sm.CT_AW:
            self.fail(f"AW slot type {fields['type']}")
        op = self.match(self.to_far_w, fields, "AW")
        if op is None:
            return
        packed, strb = sm.pack_write(op.addr, op.len, op.size, op.burst, op.beats)
        first, last, flag = sm.strobe_summary(strb)
        if (flag, first, last) != (fields["strobe"], fields["first"], fields["last"]):
            self.fail(f"AW id {op.id} strobe info {fields['first']},{fields['last']},{fields['strobe']} "
                      f"want {first},{last},{flag}")
        nslots = (len(packed) + 15) // 16
        sslots = (len(packed) + 127) // 128 if flag else 0
        self.aw_wait.append((op, packed, strb, nslots, sslots, []))

    def take_ar(self, slot):
        fields = sm.decode_req(slot)
        if fields["type"] != sm.CT_AR:
            self.fail(f"AR slot type {fields['type']}")
        op = self.match(self.to_far_r, fields, "AR")
        if op is not None:
            op.start_at = self.cycle + self.latency
            self.far_reads.append(op)

    def take_w(self, slot, strobe):
        if not self.aw_wait:
            self.fail("W slot with no AW")
            return
        op, packed, strb, nslots, sslots, got = self.aw_wait[0]
        want_strobe = int(len(got) >= nslots)
        if strobe != want_strobe:
            self.fail(f"W id {op.id} slot {len(got)} strobe flag {strobe}")
        got.append(slot)
        if len(got) < nslots + sslots:
            return
        self.aw_wait.popleft()
        data = b"".join(s.to_bytes(16, "little") for s in got[:nslots])
        if sslots:
            bits = 0
            for k, s in enumerate(got[nslots:]):
                bits |= s << (128 * k)
            rx_strb = [(bits >> j) & 1 for j in range(len(packed))]
            if bits >> len(packed):
                self.fail(f"W id {op.id} strobe bits past the burst")
        else:
            first, last, _ = sm.strobe_summary(strb)
            rx_strb = [int(first <= j <= last) for j in range(len(packed))]
        if rx_strb != strb:
            self.fail(f"W id {op.id} strobes differ")
        for j in range(len(packed)):
            if rx_strb[j] and data[j] != packed[j]:
                self.fail(f"W id {op.id} addr {op.addr:#x} len {op.len} size {op.size} burst {op.burst} packed byte {j} of {len(packed)} differs {data[j]:#x} want {packed[j]:#x}")
                break
        if any(data[len(packed):]):
            self.fail(f"W id {op.id} padding not zero")
        self.far_writes.append((op, data, rx_strb))

    def pick_resp(self):
        if self.rng.random() < self.inject:
            return self.rng.choice([sm.EXOKAY, sm.SLVERR, sm.DECERR])
        return sm.OKAY

    def far_execute(self):
        rng = self.rng
        if self.far_writes and rng.random() < self.exec_rate:
            heads = {}
            for k, (op, _, _) in enumerate(self.far_writes):
                heads.setdefault(op.id, k)
            k = rng.choice(list(heads.values()))
            op, data, strb = self.far_writes.pop(k)
            layout, _ = sm.beat_layout(op.addr, op.len, op.size, op.burst)
            for (a, lane, count, poff) in layout:
                for j in range(count):
                    if strb[poff + j]:
                        self.mem[sm.byte_address(a, lane + j)] = data[poff + j]
            op.resp = self.pick_resp()
            self.b_pending.append(op)
        if self.far_reads and rng.random() < self.exec_rate:
            busy = {state["op"].id for state in self.active_reads}
            heads = {}
            for k, op in enumerate(self.far_reads):
                heads.setdefault(op.id, k)
            choices = [k for i, k in heads.items()
                       if i not in busy and self.far_reads[k].start_at <= self.cycle]
            if choices:
                op = self.far_reads.pop(rng.choice(choices))
                beats, packed, layout = sm.read_beats(self.mem, op.addr, op.len, op.size, op.burst)
                op.expect = beats
                op.resps = [self.pick_resp() for _ in beats]
                self.active_reads.append({"op": op, "n": 0, "packed": packed, "layout": layout})

    def far_respond_paced(self):
        """One beat a cycle, sent in descriptors of up to 12 beats with their data."""
        rng = self.rng
        beat = None
        if self.active_reads and len(self.stream) < 64:
            state = self.active_reads[0]
            op, n = state["op"], state["n"]
            last = int(n == op.len)
            data = [(sm.SC_RDATA, sm.slot_bytes(state["packed"], k), [])
                    for k in sm.slots_of_beat(state["layout"], n)]
            state["n"] = n + 1
            if last:
                self.active_reads.remove(state)
                data[-1][2].append(op)
            beat = ((op.tag, op.resps[n], last), data)
            self.group.append(beat)
        if self.group and (beat is None or len(self.group) == sm.R_MAX):
            entries = [e for e, _ in self.group]
            data = [d for _, ds in self.group for d in ds]
            self.push(sm.SC_RDESC, sm.r_desc(entries, len(data)), [])
            for item in data:
                self.push(*item)
            self.group = []
        if self.b_pending and rng.random() < 0.5:
            self.push_b(min(sm.B_MAX, len(self.b_pending)))

    def push(self, kind, value, ops):
        """Append a slot to the response stream, the requests it completes with it."""
        for op in ops:
            op.rsp_queued = True
            if self.broken:
                op.killed = True
        item = (kind, value, ops)
        self.stream.append(item)
        return item

    def push_b(self, count):
        ops = self.b_pending[:count]
        del self.b_pending[:count]
        self.push(sm.SC_BDESC, sm.b_desc([(op.tag, op.resp) for op in ops]), ops)

    def far_respond(self):
        rng = self.rng
        if self.beat_rate:
            self.far_respond_paced()
            return
        if len(self.stream) > 48:
            return
        if self.b_pending and rng.random() < 0.5:
            self.push_b(rng.randint(1, min(sm.B_MAX, len(self.b_pending))))
        batch = self.desc_entries
        if self.active_reads and rng.random() < 0.7 and len(self.active_reads) >= (batch or 1):
            entries, data, entry_ops, entry_slots = [], [], [], []
            want = batch or rng.randint(1, sm.R_MAX)
            while self.active_reads and len(entries) < want:
                state = rng.choice(self.active_reads)
                op, n = state["op"], state["n"]
                last = int(n == op.len)
                entries.append((op.tag, op.resps[n], last))
                entry_ops.append(op)
                entry_slots.append(len(sm.slots_of_beat(state["layout"], n)))
                for k in sm.slots_of_beat(state["layout"], n):
                    data.append((sm.SC_RDATA, sm.slot_bytes(state["packed"], k), []))
                state["n"] = n + 1
                if last:
                    self.active_reads.remove(state)
                    data[-1][2].append(op)
            if self.corrupt is not None and self.r_descs == self.corrupt["at"]:
                self.send_corrupted(entries, data, entry_ops)
                return
            self.r_descs += 1
            # The R data of a descriptor follows it at once in the stream
            self.push(sm.SC_RDESC, sm.r_desc(entries, len(data)), [])
            for item in data:
                self.push(*item)

    def send_corrupted(self, entries, data, entry_ops):
        """R descriptor with a wrong follow count, followed by its true R data.

        Every request whose response is not already in the stream ends with
        SLVERR, and so does every request issued from now until the flush.
        Behind the descriptor a B descriptor follows at once when one is
        waiting, to catch a B descriptor applied before the check.
        """
        rng = self.rng
        mode = self.corrupt["mode"]
        true = len(data)
        if mode == "short" and true == 0:
            mode = "long"
        if mode == "long" and true >= 60:
            mode = "short"
        self.broken = True
        for op in entry_ops:
            op.killed = True
        for queue in list(self.host_w.values()) + list(self.host_r.values()):
            for op in queue:
                if not op.rsp_queued:
                    op.killed = True
        if mode == "empty":
            desc = self.push(sm.SC_RDESC, sm.r_desc([], rng.randint(1, 8)), [])
            self.push(sm.SC_RDESC, sm.r_desc(entries, true), [])
        else:
            if mode == "short":
                follow = true - rng.randint(1, min(4, true))
            else:
                follow = min(60, true + rng.randint(1, 6))
            desc = self.push(sm.SC_RDESC, sm.r_desc(entries, follow), [])
        for item in data:
            self.push(*item)
        if self.b_pending:
            self.push_b(min(sm.B_MAX, len(self.b_pending)))
        if self.cut_extra is not None:
            self.cut_item = desc
        self.corrupt = None
        self.malformed += 1
        self.dut._log.info("cycle %d: R descriptor %d sent with a %s follow count", self.cycle,
                           self.r_descs, mode)

    def parse_kind(self, value):
        """Slot class of the next response slot as the receive check parses the stream."""
        if self.owed:
            self.owed -= 1
            return sm.SC_RDATA
        control = value & 0xF
        self.owed = sm.field(value, 116, 6) if control == sm.CT_RDESC else 0
        if control == sm.CT_BDESC:
            return sm.SC_BDESC
        if control == sm.CT_RDESC:
            return sm.SC_RDESC
        return sm.SC_IDLE

    def far_flit(self):
        dut, rng = self.dut, self.rng
        used = int(dut.as_rcv_used.value)
        self.max_used = max(self.max_used, used)
        self.max_tags = max(self.max_tags, bin(int(dut.u_reorder.busy.value)).count("1"),
                            bin(int(dut.w_busy.value)).count("1"))
        if used != self.outstanding:
            self.fail(f"as_rcv_used {used} want {self.outstanding}")
        self.outstanding -= int(dut.as_rcv_free.value)
        if self.outstanding < 0:
            self.fail("more credits returned than slots sent")
        send = (not self.hold_flits) and rng.random() < self.flit_rate and \
            self.cycle - self.last_flit >= self.flit_gap
        if self.one_flit is not None:
            send = True
        dut.rx_flit_valid.value = int(send)
        if not send:
            return
        self.last_flit = self.cycle
        room = sm.RSP_SLOTS - self.outstanding - self.leaked
        count = min(len(self.stream), room, SLOTS if self.full_flits else rng.randint(0, SLOTS))
        if self.cut_item is not None:
            where = next((k for k, item in enumerate(self.stream) if item is self.cut_item), None)
            if where is not None and where < count:
                count = min(count, where + 1 + self.cut_extra)
                self.cut_item = None
        if self.one_flit is not None:
            count = min(len(self.stream), room, self.one_flit)
            self.one_flit = None
            self.forced_kinds = [self.stream[k][0] for k in range(count)]
        places = sorted(rng.sample(range(SLOTS), count))
        slots, types = 0, 0
        for p in range(SLOTS):
            if places and p == places[0]:
                places.pop(0)
                kind, value, ops = self.stream.popleft()
                if self.parse:
                    kind = self.parse_kind(value)
                # A slot the parse leaves without a class never reaches the
                # bridge, and its credit is lost until the flush
                if kind == sm.SC_IDLE:
                    self.leaked += 1
                else:
                    self.outstanding += 1
                for op in ops:
                    op.sent = True
                    op.sent_cycle = self.cycle
            else:
                kind = rng.choice([sm.SC_IDLE, sm.SC_WDATA, sm.SC_ST0, 1, 2])
                value = rng.getrandbits(128)
            slots |= value << (128 * p)
            types |= kind << (4 * p)
        dut.rx_flit_slots.value = slots
        dut.rx_flit_types.value = types

    async def flush(self, down_cycles=20, drain=True, at_once=False):
        """Stop responses, let staging drain unless told not to, then lose the link.

        With at_once the flush is driven in the current cycle.
        """
        self.hold_flits = True
        if drain:
            for _ in range(20000):
                await RisingEdge(self.dut.clk)
                if int(self.dut.as_rcv_used.value) == 0:
                    break
            # A response is received at most 128 cycles after its last slot
            # has left the staging buffer.
            for _ in range(130):
                await RisingEdge(self.dut.clk)
        if not at_once:
            await FallingEdge(self.dut.clk)
        for queue in list(self.host_w.values()) + list(self.host_r.values()):
            for op in queue:
                if not op.accepted:
                    # Taken on the new link
                    op.killed = False
                elif op.accepted and not op.local_err and not op.sent:
                    op.killed = True
                elif op.sent and self.cycle - op.sent_cycle < RECEIVE_WINDOW:
                    # Received or ended by the flush, the bridge may do either
                    op.maybe = True
        self.dut.ls_flush.value = 1
        self.link(up=0, failed=0, retrain=0)
        self.dut.pk_aw_ready.value = 0
        self.dut.pk_ar_ready.value = 0
        self.dut.pk_w_take.value = 0
        self.dut.rx_flit_valid.value = 0
        await FallingEdge(self.dut.clk)
        self.dut.ls_flush.value = 0
        self.far_reset()
        self.broken = False
        for table in (self.to_far_w, self.to_far_r):
            for ident in table:
                table[ident] = deque(op for op in table[ident] if not op.killed)
        for _ in range(down_cycles):
            await FallingEdge(self.dut.clk)
            for name in ("s_axi_awready", "s_axi_arready"):
                if int(getattr(self.dut, name).value):
                    self.fail(f"{name} high while the link is down")
        self.link(up=1, failed=0, retrain=0)
        self.hold_flits = False

    def check_memory(self):
        for addr, value in self.ref.items():
            if self.mem.get(addr) != value:
                self.fail(f"memory {addr:#x} = {self.mem.get(addr)} want {value}")
                break

    def report(self):
        self.dut._log.info("requests issued %d completed %d cycles %d staging peak %d slots, "
                           "tags peak %d", self.issued, self.completed, self.cycle,
                           self.max_used, self.max_tags)
        if self.completed != self.issued:
            self.fail(f"{self.issued - self.completed} requests never completed")
        if self.errors:
            for e in self.errors[:20]:
                self.dut._log.error(e)
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")


STROBE_MODES = ("full", "random", "range", "none", "sparse")


def random_beats(rng, op, strobe_mode=None):
    """W beats with strobes over the active lanes as the mode says.

    Strobes on inactive lanes are random in every mode, since the bridge must
    ignore them.
    """
    mode = strobe_mode or rng.choice(STROBE_MODES)
    layout, total = sm.beat_layout(op.addr, op.len, op.size, op.burst)
    first = rng.randrange(total)
    last = rng.randrange(first, total)
    beats = []
    for (a, lane, count, poff) in layout:
        data = rng.getrandbits(512)
        strb = rng.getrandbits(64) & ~(((1 << count) - 1) << lane)
        count = min(count, 64 - lane)
        for k in range(count):
            if mode == "full":
                bit = 1
            elif mode == "random":
                bit = rng.getrandbits(1)
            elif mode == "range":
                bit = int(first <= poff + k <= last)
            elif mode == "sparse":
                bit = int(rng.random() < 0.05)
            else:
                bit = 0
            strb |= bit << (lane + k)
        beats.append((data, strb & ((1 << 64) - 1)))
    return beats


def random_op(rng, kind, ident, base, span=0x1000, legal=True, sizes=None):
    """A random burst inside [base, base + span)."""
    while True:
        size = rng.choice(sizes) if sizes else rng.randint(0, 6)
        burst = rng.choice([sm.INCR, sm.INCR, sm.WRAP, sm.FIXED])
        nbytes = 1 << size
        if burst == sm.WRAP:
            length = rng.choice([1, 3, 7, 15])
        elif burst == sm.FIXED:
            length = rng.randint(0, 15)
        else:
            length = rng.randint(0, 255)
        if (length + 1) * nbytes > sm.MAX_BURST:
            continue
        addr = base + rng.randrange(0, span - sm.MAX_BURST)
        if burst == sm.WRAP:
            addr -= addr % nbytes
        op = Op(kind, ident, addr, length, size, burst)
        if legal and op.bad:
            continue
        return op
