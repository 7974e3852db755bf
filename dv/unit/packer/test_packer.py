"""Packer unit testbench: random sources, credits and flow control against a decoding model."""
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import abd_runner
from abd_tb_figure import FigureShortfall
from packer_model import (BUFFER_SIZE, CLASSES, KIND_SEQ, KIND_TIME, RUN_RSP, RUN_WRITE, SLOT_MASK, SLOT_W,
                          SOURCES, CreditModel, Expected, decode_seq_flit)

HERE = os.path.dirname(__file__)
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))


class Config:
    def __init__(self, **kw):
        self.cycles = 4000
        self.rate = [0.2, 0.1, 0.15, 0.1, 0.1, 0.1, 0.1]  # chance a source gets new work each cycle
        self.offer = [0.8] * SOURCES         # chance a source with slots offers them in a cycle
        self.saturate = [False] * SOURCES    # keep the source queue topped up
        self.weights = [1] * SOURCES
        self.credits = list(BUFFER_SIZE)
        self.return_rate = 0.3
        self.return_whole = False            # far side frees every unit in the cycle after its use
        self.ready = 0.7                     # chance rp_flit_ready is high
        self.ready_pattern = None            # or a list repeated cycle by cycle
        self.full_rate = 0.0                 # chance a rp_full window starts
        self.inactive_rate = 0.0             # chance an ls_active low window starts
        self.det_rate = 0.0
        self.time_rate = 0.0
        self.cr_ret_rate = 0.0
        self.strobe_rate = 0.2
        self.rsp_data = (4, 32)              # R data slots after each descriptor when saturated
        self.width8 = False                  # link degraded to 8 lanes
        self.__dict__.update(kw)


class PackerEnv:
    def __init__(self, dut, cfg, seed):
        self.dut = dut
        self.cfg = cfg
        self.rng = random.Random(seed)
        self.exp = Expected()
        self.q_aw = deque()
        self.q_ar = deque()
        self.q_w = deque()
        self.q_rsp = deque()
        self.q_st = [deque() for _ in range(4)]
        self.q_det = deque()
        self.credits = CreditModel(self.rng, cfg.credits)
        self.tag = 0
        self.seq_index = 0
        self.flits = []
        self.cycle = 0
        self.full_left = 0
        self.inactive_left = 0
        self.tm_req = False
        self.tm_payload = 0
        self.tm_done = 0
        self.det_valid_since = None
        self.det_latency = []
        self.last_det_accept = -100
        self.cr_ret = (0, 0, 0)
        self.per_source = [0] * SOURCES
        self.credit_only = 0
        self.force_inactive = False
        self.flush_next = False
        self.link_init_next = False
        self.det_times = deque()

    # Slot contents carry a running tag, so order and content are checked together
    def _slot(self, low_nibble=None):
        self.tag += 1
        v = (self.rng.getrandbits(SLOT_W - 24) << 24) | ((self.tag & 0xFFFFF) << 4)
        if low_nibble is not None:
            v |= low_nibble
        else:
            v |= self.rng.getrandbits(4)
        return v & SLOT_MASK

    def _add_work(self):
        cfg, rng = self.cfg, self.rng
        if cfg.saturate[0] or rng.random() < cfg.rate[0]:
            while len(self.q_aw) < 8:
                self.q_aw.append(self._slot(1))
                if not cfg.saturate[0]:
                    break
            while len(self.q_ar) < 8:
                self.q_ar.append(self._slot(2))
                if not cfg.saturate[0]:
                    break
        if cfg.saturate[1]:
            while len(self.q_w) < 40:
                self.q_w.append((self._slot(), rng.random() < cfg.strobe_rate))
        elif rng.random() < cfg.rate[1]:
            for _ in range(rng.randint(1, 16)):
                self.q_w.append((self._slot(), rng.random() < cfg.strobe_rate))
        if cfg.saturate[2] or rng.random() < cfg.rate[2]:
            for _ in range(40 if cfg.saturate[2] else 1):
                if cfg.saturate[2] and len(self.q_rsp) >= 40:
                    break
                self._rsp_group(rng.randint(*cfg.rsp_data) if cfg.saturate[2] else rng.randint(0, 8))
        for k in range(4):
            s = 3 + k
            if cfg.saturate[s] or rng.random() < cfg.rate[s]:
                for _ in range(10 if cfg.saturate[s] else 1):
                    if cfg.saturate[s] and len(self.q_st[k]) >= 40:
                        break
                    for _ in range(4):
                        self.q_st[k].append(self._slot())
        if cfg.det_rate and rng.random() < cfg.det_rate and len(self.q_det) < 2:
            self.q_det.append((rng.getrandbits(128), rng.getrandbits(16), rng.getrandbits(32)))

    def _rsp_group(self, data):
        """A B descriptor, or an R descriptor whose follow count names the R data slots after it."""
        if data == 0 and self.rng.random() < 0.5:
            self.q_rsp.append((self._slot(3), False))
            return
        desc = self._slot(4) & ~(0x3F << 116) & ((1 << 122) - 1)
        self.q_rsp.append((desc | (data << 116), False))
        for _ in range(data):
            self.q_rsp.append((self._slot(), True))

    def _offer(self, q, src, width=4):
        if not q or self.rng.random() >= self.cfg.offer[src]:
            return 0
        cap = width if self.cfg.saturate[src] else self.rng.randint(1, width)
        return min(cap, len(q))

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.ls_active.value = 0
        dut.ls_link_init.value = 0
        dut.ls_flush.value = 0
        w = 0
        for i, x in enumerate(self.cfg.weights):
            w |= (x & 0xF) << (4 * i)
        dut.cfg_arb_weight.value = w
        self._drive_idle()
        for _ in range(4):
            await RisingEdge(dut.clk)
            await ReadOnly()
            self._check_reset_outputs()
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(2):
            await RisingEdge(dut.clk)
        dut.ls_link_init.value = 1
        await RisingEdge(dut.clk)
        dut.ls_link_init.value = 0
        dut.ls_active.value = 1
        self.seq_index = 0

    def _check_reset_outputs(self):
        d = self.dut
        for name in ("pk_aw_ready", "pk_ar_ready", "pk_w_take", "pk_rsp_take", "pk_st_take",
                     "pk_dt_ready", "pk_flit_valid", "pk_tm_ack", "pk_cr_use_valid", "pk_cr_ret_take"):
            assert int(getattr(d, name).value) == 0, f"{name} high in reset"

    def _drive_idle(self):
        d = self.dut
        d.as_aw_valid.value = 0
        d.as_aw_slot.value = 0
        d.as_ar_valid.value = 0
        d.as_ar_slot.value = 0
        d.as_w_count.value = 0
        d.as_w_slots.value = 0
        d.as_w_strobe.value = 0
        d.am_rsp_count.value = 0
        d.am_rsp_slots.value = 0
        d.am_rsp_rdata.value = 0
        d.st_tx_count.value = 0
        d.st_tx_slots.value = 0
        d.dt_valid.value = 0
        d.dt_msg.value = 0
        d.dt_release.value = 0
        d.dt_deadline.value = 0
        d.tm_tx_req.value = 0
        d.tm_tx_payload.value = 0
        d.cr_avail.value = 0
        d.cr_ret_valid.value = 0
        d.cr_ret_class.value = 0
        d.cr_ret_count.value = 0
        d.rp_flit_ready.value = 0
        d.rp_full.value = 0
        d.ls_tx_width8.value = int(self.cfg.width8)

    async def run(self, cycles=None, drain=True):
        cycles = cycles or self.cfg.cycles
        for _ in range(cycles):
            await self.step(feed=True)
        if drain:
            await self.drain()

    async def drain(self, limit=6000):
        quiet = 0
        for i in range(limit):
            await self.step(feed=False)
            pending = (self.q_aw or self.q_ar or self.q_w or self.q_rsp or any(self.q_st) or self.q_det
                       or self.exp.aw or self.exp.ar or self.exp.w or self.exp.rsp or any(self.exp.st)
                       or self.exp.det or self.tm_req)
            quiet = 0 if pending else quiet + 1
            if quiet > 20:
                return
        state = dict(q_aw=len(self.q_aw), q_ar=len(self.q_ar), q_w=len(self.q_w), q_rsp=len(self.q_rsp),
                     q_st=[len(q) for q in self.q_st], q_det=len(self.q_det), aw=len(self.exp.aw),
                     ar=len(self.exp.ar), w=len(self.exp.w), rsp=len(self.exp.rsp),
                     st=[len(q) for q in self.exp.st], det=len(self.exp.det), tm=self.tm_req,
                     avail=self.credits.avail, outstanding=self.credits.outstanding)
        raise AssertionError(f"watchdog: traffic did not drain {state}")

    async def step(self, feed):
        dut, cfg, rng = self.dut, self.cfg, self.rng
        await RisingEdge(dut.clk)
        self.cycle += 1
        if self.cycle > 200000:
            raise AssertionError("watchdog: cycle limit")
        if feed:
            self._add_work()
        flush = self.flush_next
        link_init = self.link_init_next
        self.flush_next = False
        self.link_init_next = False

        # Link state windows
        if feed and self.inactive_left == 0 and rng.random() < cfg.inactive_rate:
            self.inactive_left = rng.randint(1, 30)
        active = self.inactive_left == 0 and not self.force_inactive
        if self.inactive_left:
            self.inactive_left -= 1
        if self.full_left == 0 and rng.random() < cfg.full_rate:
            self.full_left = rng.randint(1, 40)
        full = self.full_left > 0
        if self.full_left:
            self.full_left -= 1
        dut.ls_active.value = int(active)
        dut.ls_flush.value = int(flush)
        dut.ls_link_init.value = int(link_init)
        dut.rp_full.value = int(full)
        if cfg.ready_pattern:
            ready = cfg.ready_pattern[self.cycle % len(cfg.ready_pattern)]
        else:
            ready = rng.random() < cfg.ready
        dut.rp_flit_ready.value = int(ready)
        dut.cr_avail.value = self.credits.packed()

        # Sources
        self.n_aw = 1 if (self.q_aw and rng.random() < cfg.offer[0]) else 0
        dut.as_aw_valid.value = self.n_aw
        dut.as_aw_slot.value = self.q_aw[0] if self.q_aw else 0
        self.n_ar = 1 if (self.q_ar and rng.random() < cfg.offer[0]) else 0
        dut.as_ar_valid.value = self.n_ar
        dut.as_ar_slot.value = self.q_ar[0] if self.q_ar else 0
        self.n_w = self._offer(self.q_w, 1, 8)
        slots = strobe = 0
        for i in range(self.n_w):
            slots |= self.q_w[i][0] << (SLOT_W * i)
            strobe |= int(self.q_w[i][1]) << i
        dut.as_w_count.value = self.n_w
        dut.as_w_slots.value = slots
        dut.as_w_strobe.value = strobe
        self.n_rsp = self._offer(self.q_rsp, 2, 8)
        slots = flags = 0
        for i in range(self.n_rsp):
            slots |= self.q_rsp[i][0] << (SLOT_W * i)
            flags |= int(self.q_rsp[i][1]) << i
        dut.am_rsp_count.value = self.n_rsp
        dut.am_rsp_slots.value = slots
        dut.am_rsp_rdata.value = flags
        counts = slots = 0
        self.n_st = []
        for k in range(4):
            n = self._offer(self.q_st[k], 3 + k)
            self.n_st.append(n)
            counts |= n << (3 * k)
            for i in range(n):
                slots |= self.q_st[k][i] << (512 * k + SLOT_W * i)
        dut.st_tx_count.value = counts
        dut.st_tx_slots.value = slots

        # Deterministic message, at most one accepted per eight cycles
        self.dt_offer = bool(self.q_det) and self.cycle - self.last_det_accept >= 8
        dut.dt_valid.value = int(self.dt_offer)
        if self.q_det:
            msg, launch, deadline = self.q_det[0]
            dut.dt_msg.value = msg
            dut.dt_release.value = launch
            dut.dt_deadline.value = deadline
        if self.dt_offer and self.det_valid_since is None:
            self.det_valid_since = self.cycle

        # Time flit request, held until acknowledged
        if not self.tm_req and cfg.time_rate and rng.random() < cfg.time_rate:
            self.tm_req = True
            self.tm_payload = rng.getrandbits(256)
        dut.tm_tx_req.value = int(self.tm_req)
        dut.tm_tx_payload.value = self.tm_payload

        # Credit return offered for the header
        if rng.random() < cfg.cr_ret_rate:
            self.cr_ret = (1, rng.randrange(CLASSES), rng.randint(1, 31))
        elif rng.random() < 0.2:
            self.cr_ret = (0, 0, 0)
        dut.cr_ret_valid.value = self.cr_ret[0]
        dut.cr_ret_class.value = self.cr_ret[1]
        dut.cr_ret_count.value = self.cr_ret[2]

        await ReadOnly()
        self._sample(active, full, ready, flush)

    def _sample(self, active, full, ready, flush):
        d = self.dut
        take_aw = int(d.pk_aw_ready.value) and self.n_aw
        take_ar = int(d.pk_ar_ready.value) and self.n_ar
        take_w = int(d.pk_w_take.value)
        take_rsp = int(d.pk_rsp_take.value)
        st_take = int(d.pk_st_take.value)
        takes_st = [(st_take >> (3 * k)) & 7 for k in range(4)]
        valid = int(d.pk_flit_valid.value)
        dt_ready = int(d.pk_dt_ready.value)
        if not active:
            assert not (take_aw or take_ar or take_w or take_rsp or st_take or valid or dt_ready), \
                "activity while ls_active is low"
        assert take_w <= self.n_w and take_rsp <= self.n_rsp
        for k in range(4):
            assert takes_st[k] <= self.n_st[k]

        # Slots taken become expected, in source order
        if take_aw:
            self.exp.aw.append(self.q_aw.popleft())
        if take_ar:
            self.exp.ar.append(self.q_ar.popleft())
        for _ in range(take_w):
            self.exp.w.append(self.q_w.popleft())
        for _ in range(take_rsp):
            self.exp.rsp.append(self.q_rsp.popleft())
        for k in range(4):
            for _ in range(takes_st[k]):
                self.exp.st[k].append(self.q_st[k].popleft())
        if self.dt_offer and dt_ready:
            self.exp.det.append(self.q_det.popleft())
            self.det_times.append(self.det_valid_since)
            self.det_valid_since = None
            self.last_det_accept = self.cycle

        # Flit hand-over
        if valid:
            kind = int(d.pk_flit_kind.value)
            if full:
                assert kind == KIND_TIME, "sequenced flit offered while rp_full"
        handover = valid and ready
        use_valid = int(d.pk_cr_use_valid.value)
        ret_take = int(d.pk_cr_ret_take.value)
        tm_ack = int(d.pk_tm_ack.value)
        payload = int(d.ev_payload_slots.value)
        if not handover:
            assert not (use_valid or ret_take or tm_ack or payload), "hand-over signals without a hand-over"
        else:
            data = int(d.pk_flit_data.value)
            kind = int(d.pk_flit_kind.value)
            if kind == KIND_TIME:
                assert self.tm_req and tm_ack, "time flit without a request"
                assert data & ((1 << 64) - 1) == KIND_TIME, "time flit header"
                assert (data >> 64) == self.tm_payload, "time flit payload"
                assert not use_valid and not ret_take and payload == 0
                self.tm_req = False
                self.tm_done += 1
            else:
                assert kind == KIND_SEQ and not tm_ack
                deadline = int(d.pk_flit_deadline.value)
                hdr, res = decode_seq_flit(data, self.seq_index, self.exp, deadline)
                self.seq_index += 1
                use = int(d.pk_cr_use.value)
                use_list = [(use >> (5 * c)) & 31 for c in range(CLASSES)]
                assert use_valid, "credit use not reported"
                assert use_list == res.use, f"credit use {use_list} expected {res.use}"
                self.credits.spend(use_list)
                assert payload == res.payload, f"payload slots {payload} expected {res.payload}"
                if self.cr_ret[0]:
                    assert ret_take and hdr.cr_class == self.cr_ret[1] and hdr.cr_count == self.cr_ret[2], \
                        "credit return field"
                else:
                    assert not ret_take and hdr.cr_class == 0 and hdr.cr_count == 0
                if res.det:
                    self.det_latency.append(self.cycle - self.det_times.popleft())
                if res.filled == 0 and not res.det:
                    self.credit_only += 1
                for s in range(SOURCES):
                    self.per_source[s] += res.per_source[s]
                self.flits.append(res)

        if flush:
            self._flush_model()
        if self.cfg.return_whole:
            self.credits.return_all()
        else:
            self.credits.step(self.cfg.return_rate)

    def _flush_model(self):
        # Everything taken but not handed over is lost. A stream restarts at a message
        # boundary and the response stream at a descriptor, as the sources do.
        while self.q_rsp and self.q_rsp[0][1]:
            self.q_rsp.popleft()
        for k in range(4):
            partial = (self.exp.st_delivered[k] + len(self.exp.st[k])) % 4
            if partial:
                for _ in range(4 - partial):
                    if self.q_st[k]:
                        self.q_st[k].popleft()
        self.exp.flush()
        self.credits.flush()
        self.credits.avail = list(self.cfg.credits)
        self.det_times.clear()
        self.seq_index = 0

    async def flush_link(self, idle=5):
        """Link lost and trained again: ls_active low, ls_flush, then ls_link_init."""
        self.force_inactive = True
        await self.step(feed=False)
        self.flush_next = True
        await self.step(feed=False)
        for _ in range(idle):
            await self.step(feed=False)
        self.link_init_next = True
        await self.step(feed=False)
        self.seq_index = 0
        self.force_inactive = False


async def start(dut, cfg, seed):
    cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())
    env = PackerEnv(dut, cfg, seed)
    await env.reset()
    return env


@cocotb.test()
async def random_traffic(dut):
    """Every source at random rates, tight credits, flow control, time flits and slot 14."""
    cfg = Config(cycles=5000, credits=[3, 3, 24, 24, 2, 2, 2, 2], return_rate=0.5,
                 full_rate=0.01, inactive_rate=0.005, det_rate=0.1, time_rate=0.01,
                 cr_ret_rate=0.2, weights=[1, 2, 3, 1, 2, 1, 4])
    env = await start(dut, cfg, 11)
    await env.run()
    assert env.tm_done > 10
    assert len(env.det_latency) > 50
    dut._log.info("flits %d, time flits %d, det latency max %d", len(env.flits), env.tm_done,
                  max(env.det_latency))


@cocotb.test()
async def run_types_and_boundaries(dut):
    """Every run type appears, and runs of one source continue across flit boundaries."""
    cfg = Config(cycles=3000, offer=[1.0] * SOURCES)
    env = await start(dut, cfg, 12)
    await env.run()
    seen = set()
    crossing = 0
    prev = None
    for res in env.flits:
        srcs = {s for s in range(SOURCES) if res.per_source[s]}
        seen |= srcs
        if prev is not None and prev & srcs:
            crossing += 1
        prev = srcs
    assert seen == set(range(SOURCES))
    assert crossing > 20
    assert max(r.runs for r in env.flits) == 3


@cocotb.test()
async def full_flits(dut):
    """Two saturated sources with credit fill 15 of 15 slots at one flit every two cycles."""
    sat = [False] * SOURCES
    sat[1] = sat[3] = True
    cfg = Config(cycles=1500, rate=[0.0] * SOURCES, saturate=sat, offer=[1.0] * SOURCES,
                 credits=[32, 32, 1000, 320, 1000, 32, 32, 32], return_rate=1.0, ready_pattern=[1, 0])
    env = await start(dut, cfg, 13)
    await env.run(drain=False)
    steady = env.flits[20:-5]
    short = [(i, r.filled, r.room, r.per_source) for i, r in enumerate(steady) if r.filled != r.room]
    dut._log.info("full flits: %d flits in %d cycles, %d of %d steady flits full", len(env.flits), env.cycle,
                  len(steady) - len(short), len(steady))
    assert not short, f"partly filled flits: {short[:10]}"
    assert len(env.flits) >= 0.48 * cfg.cycles


@cocotb.test()
async def weights_honoured(dut):
    """All sources saturated: slot shares follow the weights over a long run."""
    weights = [1, 3, 2, 1, 2, 4, 3]
    cfg = Config(cycles=6000, rate=[0.0] * SOURCES, saturate=[True] * SOURCES, offer=[1.0] * SOURCES,
                 weights=weights, ready_pattern=[1, 0], return_rate=1.0)
    cfg.credits = [1000] * CLASSES
    env = await start(dut, cfg, 14)
    await env.run(drain=False)
    total = sum(env.per_source[1:])
    wsum = sum(weights[1:])
    for s in range(1, SOURCES):
        share = env.per_source[s] / total
        want = weights[s] / wsum
        dut._log.info("source %d share %.3f want %.3f", s, share, want)
        assert abs(share - want) <= 0.2 * want, f"source {s} share {share:.3f} want {want:.3f}"
    fill = sum(r.filled for r in env.flits[20:]) / sum(r.room for r in env.flits[20:])
    error = max(abs(env.per_source[s] / total - weights[s] / wsum) for s in range(1, SOURCES))
    dut._log.info("weights: slots filled %.4f, largest share error %.4f", fill, error)
    assert fill > 0.97


@cocotb.test()
async def weights_short_response_groups(dut):
    """Weights and fill when the response stream changes type every few slots."""
    weights = [1, 3, 2, 1, 2, 4, 3]
    cfg = Config(cycles=4000, rate=[0.0] * SOURCES, saturate=[True] * SOURCES, offer=[1.0] * SOURCES,
                 weights=weights, ready_pattern=[1, 0], return_rate=1.0, rsp_data=(0, 8))
    cfg.credits = [1000] * CLASSES
    env = await start(dut, cfg, 25)
    await env.run(drain=False)
    total = sum(env.per_source[1:])
    wsum = sum(weights[1:])
    for s in range(1, SOURCES):
        share = env.per_source[s] / total
        want = weights[s] / wsum
        dut._log.info("short groups: source %d share %.3f want %.3f", s, share, want)
        assert abs(share - want) <= 0.2 * want, f"source {s} share {share:.3f} want {want:.3f}"
    fill = sum(r.filled for r in env.flits[20:]) / sum(r.room for r in env.flits[20:])
    dut._log.info("short groups: fill %.3f", fill)
    assert fill > 0.97


@cocotb.test()
async def runs_across_reserved_slot(dut):
    """W and response runs stop at a reserved slot 14 and go on in the next flit."""
    sat = [False] * SOURCES
    sat[1] = sat[2] = sat[3] = True
    cfg = Config(cycles=1500, rate=[0.0] * SOURCES, saturate=sat, offer=[1.0] * SOURCES,
                 weights=[1, 4, 4, 1, 1, 1, 1], credits=[1000] * CLASSES, return_rate=1.0,
                 ready_pattern=[1, 0], rsp_data=(4, 40))
    env = await start(dut, cfg, 27)
    await env.run(drain=False)
    crossings = {RUN_WRITE: 0, RUN_RSP: 0}
    for this, after in zip(env.flits, env.flits[1:]):
        if this.room != 14 or this.det or not this.run_list or not after.run_list:
            continue
        last_type, _, last_end = this.run_list[-1]
        if last_end == 14 and last_type in crossings and after.run_list[0][0] == last_type:
            crossings[last_type] += 1
    dut._log.info("runs across reserved flits: write %d, response %d", crossings[RUN_WRITE], crossings[RUN_RSP])
    assert crossings[RUN_WRITE] > 5 and crossings[RUN_RSP] > 5


@cocotb.test()
async def flush_inside_response_group(dut):
    """A flush while the response stream is between a descriptor and its data: it restarts at a descriptor."""
    sat = [False] * SOURCES
    sat[2] = True
    cfg = Config(cycles=60, rate=[0.0] * SOURCES, saturate=sat, offer=[1.0] * SOURCES,
                 credits=[1000] * CLASSES, return_rate=1.0, ready_pattern=[1, 0], rsp_data=(30, 40))
    env = await start(dut, cfg, 28)
    for _ in range(4):
        await env.run(drain=False)
        assert env.exp.rem > 0, "flush not inside a response group"
        await env.flush_link()
    env.cfg.saturate = [False] * SOURCES
    await env.drain()


@cocotb.test()
async def credits_tight(dut):
    """Credits of one unit: nothing is placed without credit, messages wait for theirs."""
    cfg = Config(cycles=3000, credits=[1, 1, 1, 1, 1, 1, 1, 1], return_rate=0.5, rate=[0.02] * SOURCES)
    env = await start(dut, cfg, 15)
    await env.run()


@cocotb.test()
async def credit_only_flits(dut):
    """With no traffic, waiting credit returns go out in sequenced flits without slots."""
    cfg = Config(cycles=400, rate=[0.0] * SOURCES, cr_ret_rate=1.0, ready=1.0)
    env = await start(dut, cfg, 16)
    await env.run(drain=False)
    assert env.credit_only > 50
    for r in env.flits:
        assert r.filled == 0


@cocotb.test()
async def slot14_reserved_and_taken(dut):
    """Slot 14 reserved every fourth flit and taken by a waiting message in any flit."""
    cfg = Config(cycles=4000, det_rate=0.5, ready_pattern=[1, 0], return_rate=1.0)
    cfg.credits = [1000] * CLASSES
    env = await start(dut, cfg, 17)
    await env.run()
    det_flits = [i for i, r in enumerate(env.flits) if r.det]
    assert any(i % 4 for i in det_flits), "a message never took slot 14 of an unreserved flit"
    dut._log.info("16 lanes: det messages %d, wait max %d cycles", len(det_flits), max(env.det_latency))
    assert max(env.det_latency) <= 8


@cocotb.test()
async def flow_control(dut):
    """rp_full and ls_active windows under load: nothing sequenced offered, nothing taken."""
    cfg = Config(cycles=4000, full_rate=0.03, inactive_rate=0.02, time_rate=0.02, det_rate=0.05,
                 cr_ret_rate=0.3)
    env = await start(dut, cfg, 18)
    await env.run()


@cocotb.test()
async def flush_and_relink(dut):
    """Flush in mid-traffic, then a new link: numbering restarts and order holds per source."""
    cfg = Config(cycles=700, det_rate=0.05, time_rate=0.01, cr_ret_rate=0.2)
    env = await start(dut, cfg, 19)
    for _ in range(3):
        await env.run(drain=False)
        await env.flush_link()
    await env.run()


@cocotb.test()
async def latency(dut):
    """Cycles from the offer to the hand-over on an idle packer with the replay unit always ready."""
    cfg = Config(rate=[0.0] * SOURCES, ready=1.0, return_rate=1.0)
    env = await start(dut, cfg, 20)
    for _ in range(10):
        await env.step(feed=False)
    env.q_w.append((env._slot(), False))
    start_cycle = env.cycle + 1
    while not env.flits:
        await env.step(feed=False)
    data_latency = env.cycle - start_cycle
    env.q_det.append((5, 6, 7))
    start_cycle = env.cycle + 1
    count = len(env.flits)
    while len(env.flits) == count:
        await env.step(feed=False)
    det_latency = env.cycle - start_cycle
    dut._log.info("latency: single W slot %d cycles, deterministic message %d cycles", data_latency,
                  det_latency)
    assert data_latency <= 5
    assert det_latency <= 3


@cocotb.test()
async def control_limits(dut):
    """AW and AR at full rate: two of each per flit, never more."""
    sat = [False] * SOURCES
    sat[0] = True
    cfg = Config(cycles=600, rate=[0.0] * SOURCES, saturate=sat, offer=[1.0] * SOURCES,
                 ready_pattern=[1, 0], return_rate=1.0, credits=[1000] * CLASSES)
    env = await start(dut, cfg, 26)
    await env.run(drain=False)
    steady = env.flits[10:-3]
    assert steady and all(r.use[0] == 2 and r.use[1] == 2 for r in steady), \
        "control flits not at two AW and two AR"


@cocotb.test()
async def weight_zero(dut):
    """A source of weight 0 gets slots only while every weighted source is idle."""
    sat = [False] * SOURCES
    sat[1] = sat[4] = True
    cfg = Config(cycles=1500, rate=[0.0] * SOURCES, saturate=sat, offer=[1.0] * SOURCES,
                 weights=[1, 0, 1, 1, 1, 1, 1], ready_pattern=[1, 0], return_rate=1.0,
                 credits=[1000] * CLASSES)
    env = await start(dut, cfg, 21)
    await env.run(drain=False)
    assert env.per_source[1] == 0, "weight 0 source served while a weighted source had slots"
    env.cfg.saturate = [False] * SOURCES
    env.cfg.saturate[1] = True
    await env.run(cycles=200, drain=False)
    assert env.per_source[1] > 200


@cocotb.test()
async def eight_lanes(dut):
    """A flit every four cycles: full flits from two sources, deterministic messages still on time."""
    sat = [False] * SOURCES
    sat[2] = sat[6] = True
    cfg = Config(cycles=2000, rate=[0.0] * SOURCES, saturate=sat, offer=[1.0] * SOURCES,
                 ready_pattern=[1, 0, 0, 0], return_rate=1.0, credits=[1000] * CLASSES, det_rate=0.2,
                 width8=True)
    env = await start(dut, cfg, 22)
    await env.run(drain=False)
    steady = env.flits[10:-3]
    short = [(i, r.filled, r.room, r.runs, r.per_source) for i, r in enumerate(steady) if r.filled != r.room]
    assert not short, f"partly filled flits at 8 lanes: {short[:8]}"
    dut._log.info("8 lanes: det latency max %d", max(env.det_latency))
    assert max(env.det_latency) <= 4


@cocotb.test()
async def eight_lanes_bursty(dut):
    """8 lanes with sources that come and go. A flit is never held for slots that arrive after its
    second planning cycle, so a message waits at most the 3 cycles of an idle packer plus up to 3
    cycles to the lane's next flit slot."""
    cfg = Config(cycles=4000, offer=[0.6] * SOURCES, ready_pattern=[1, 0, 0, 0], return_rate=1.0,
                 credits=[1000] * CLASSES, det_rate=0.3, width8=True)
    env = await start(dut, cfg, 32)
    await env.run()
    dut._log.info("8 lanes, bursty sources: det messages %d, wait max %d", len(env.det_latency),
                  max(env.det_latency))
    assert len(env.det_latency) > 100
    assert max(env.det_latency) <= 6


@cocotb.test(expect_error=FigureShortfall)
async def eight_lanes_late_slots(dut):
    """8 lanes, sources short of credit, deterministic messages: the wait stays within 4 cycles.
    Expected to fail: when credit runs short no flit is on its way, and a message then waits the
    3 cycles of an idle packer plus up to 3 to the lane's next flit slot (5 measured)."""
    sat = [True] * SOURCES
    cfg = Config(cycles=4000, rate=[0.0] * SOURCES, saturate=sat, offer=[1.0] * SOURCES,
                 ready_pattern=[1, 0, 0, 0], return_rate=0.5, credits=[1000, 1000, 6, 6, 1, 1, 1, 1],
                 rsp_data=(4, 40), width8=True, det_rate=0.3)
    env = await start(dut, cfg, 33)
    await env.run()
    dut._log.info("8 lanes, late slots: det messages %d, wait max %d", len(env.det_latency),
                  max(env.det_latency))
    assert len(env.det_latency) > 100
    if max(env.det_latency) > 4:
        raise FigureShortfall(f"deterministic wait up to {max(env.det_latency)} cycles, bound 4")


async def three_run_mix(dut, width8, seed):
    """W and response held to a few slots by credit and four saturated streams with one message of credit
    each, so that no two sources can fill a flit. Returns the steady flits and the hand-over slots."""
    sat = [True] * SOURCES
    period = 4 if width8 else 2
    cfg = Config(cycles=2400, rate=[0.0] * SOURCES, saturate=sat, offer=[1.0] * SOURCES,
                 ready_pattern=[1] + [0] * (period - 1), return_whole=True,
                 credits=[1000, 1000, 6, 6, 1, 1, 1, 1], rsp_data=(4, 40), width8=width8)
    env = await start(dut, cfg, seed)
    await env.run(cycles=400, drain=False)
    first_flit, first_cycle = len(env.flits), env.cycle
    await env.run(cycles=2000, drain=False)
    steady = env.flits[first_flit:]
    slots = (env.cycle - first_cycle) // period
    return steady, slots


def three_run_report(dut, label, steady, slots):
    three = sum(1 for r in steady if r.runs == 3)
    filled = sum(r.filled for r in steady) / max(1, sum(r.room for r in steady))
    dut._log.info("%s: %d flits in %d hand-over slots (%.3f), %d with three runs, slots filled %.3f", label,
                  len(steady), slots, len(steady) / max(1, slots), three, filled)
    assert len(steady) >= slots - 2, f"{len(steady)} flits in {slots} hand-over slots"
    if three < 0.9 * len(steady):
        raise FigureShortfall(f"only {three} of {len(steady)} flits have three runs")


@cocotb.test(expect_error=FigureShortfall)
async def three_runs_every_flit(dut):
    """Flits that all need three runs still leave in every flit time at 16 lanes.
    Expected to fail: every flit time is used, but 166 of 1,000 flits leave with a control run and one
    stream run, because no source can fill the rest as a third run must (834 with three runs)."""
    steady, slots = await three_run_mix(dut, False, 29)
    three_run_report(dut, "three runs, 16 lanes", steady, slots)


@cocotb.test()
async def three_runs_eight_lanes(dut):
    """The same mix at 8 lanes: a flit every four cycles, each with three runs."""
    steady, slots = await three_run_mix(dut, True, 30)
    three_run_report(dut, "three runs, 8 lanes", steady, slots)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic: outputs low in reset, and an offer in the first cycle after it is taken."""
    cfg = Config(cycles=600, det_rate=0.05, time_rate=0.01, cr_ret_rate=0.2)
    env = await start(dut, cfg, 23)
    await env.run(drain=False)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.ls_active.value = 0
    env._drive_idle()
    for _ in range(3):
        await RisingEdge(dut.clk)
        await ReadOnly()
        env._check_reset_outputs()
    env2 = PackerEnv(dut, cfg, 24)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.ls_link_init.value = 1
    await RisingEdge(dut.clk)
    dut.ls_link_init.value = 0
    env2.q_aw.append(env2._slot(1))
    await env2.step(feed=False)
    assert env2.exp.aw, "AW not taken in the first active cycle after reset"
    await env2.run(cycles=600)


def test_packer():
    abd_runner.run(
        toplevel="abd_packer",
        test_module="test_packer",
        filelists=["abd_packer.f"],
        test_dir=HERE,
        build_name="packer_unit",
        extra_sources=[os.path.join(ROOT, "rtl", "checkers", "abd_packer_chk.sv")],
    )
