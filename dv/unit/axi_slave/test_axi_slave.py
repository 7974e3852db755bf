"""Slave-side bridge against a far-side model and a reference memory."""
import os
import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import abd_runner
import slave_model as sm
from slave_tb import SlaveTb, Op, random_beats, random_op

# Far-side read latency that, with the bridge and flit transit, makes the
# 540 ns (180-cycle) round trip of the requirement
LATENCY = 156


async def run_ops(tb, ops, limit, gap=0.0):
    for op in ops:
        await tb.issue(op)
        while tb.rng.random() < gap:
            await RisingEdge(tb.dut.clk)
    return await tb.wait_idle(limit)


def make_writes(rng, count, ids, regions, strobe_mode="random"):
    ops = []
    for k in range(count):
        op = random_op(rng, "w", rng.choice(ids), regions[k % len(regions)])
        op.beats = random_beats(rng, op, strobe_mode)
        ops.append(op)
    return ops


@cocotb.test()
async def smoke(dut):
    tb = SlaveTb(dut, seed=11)
    await tb.reset()
    tb.start()
    rng = tb.rng
    ops = []
    for k in range(8):
        op = Op("w", k % 3, 0x1000 * k + 0x40, 3, 6, sm.INCR)
        op.beats = random_beats(rng, op, "full")
        ops.append(op)
    await run_ops(tb, ops, 3000)
    reads = [Op("r", k % 3, 0x1000 * k + 0x40, 3, 6, sm.INCR) for k in range(8)]
    await run_ops(tb, reads, 3000)
    tb.check_memory()
    tb.report()



@cocotb.test()
async def random_traffic(dut):
    """Reads and writes of every size and burst type, far side out of order."""
    tb = SlaveTb(dut, seed=21, flit_rate=0.6, take_rate=0.7, bp=0.3, inject=0.05)
    await tb.reset()
    tb.start()
    rng = tb.rng
    ids = list(range(6))
    count = 160
    writes = []
    for k in range(count):
        op = random_op(rng, "w", rng.choice(ids), 0x1000 * k)
        op.beats = random_beats(rng, op)
        writes.append(op)
    await run_ops(tb, writes, 60000)
    tb.check_memory()
    mixed = []
    for k in range(count):
        op = random_op(rng, "r", rng.choice(ids), 0x1000 * k)
        mixed.append(op)
        op = random_op(rng, "w", rng.choice(ids), 0x1000 * (count + k))
        op.beats = random_beats(rng, op)
        mixed.append(op)
    rng.shuffle(mixed)
    await run_ops(tb, mixed, 80000)
    tb.check_memory()
    tb.report()


def mixed_ops(rng, count, ids, base, reads_only=False):
    ops = []
    for k in range(count):
        kind = "r" if reads_only else rng.choice("wr")
        op = random_op(rng, kind, rng.choice(ids), 0x1000 * (base + k))
        if kind == "w":
            op.beats = random_beats(rng, op, "full")
        ops.append(op)
    return ops


async def corrupted_round(tb, mode, at, base, reads_only=False):
    """Traffic in which R descriptor number at gets a wrong follow count.

    The far side goes on answering in a well-formed stream. Requests whose
    response came ahead of the bad descriptor must complete normally, and all
    others, also those issued after it, with SLVERR. Then the link is lost.
    """
    rng = tb.rng
    ids = list(range(6))
    tb.corrupt = {"mode": mode, "at": tb.r_descs + at}
    flagged = tb.flagged
    ops = mixed_ops(rng, 64, ids, base, reads_only)
    for op in ops:
        await tb.issue(op)
    for _ in range(20000):
        if tb.broken:
            break
        await RisingEdge(tb.dut.clk)
    if not tb.broken:
        tb.fail(f"{mode}: R descriptor {tb.corrupt['at']} never sent")
        return ops
    later = mixed_ops(rng, 24, ids, base + 64)
    await run_ops(tb, later, 40000, gap=0.9)
    for _ in range(50):
        await RisingEdge(tb.dut.clk)
    ops += later
    normal = sum(not op.killed and not op.local_err for op in ops)
    killed = sum(op.killed for op in ops)
    tb.dut._log.info("%s: %d requests completed normally, %d ended by the response error",
                     mode, normal, killed)
    if not all(op.killed for op in later):
        tb.fail(f"{mode}: a request issued after the malformed descriptor was not ended")
    if tb.flagged - flagged != 1:
        tb.fail(f"{mode}: as_rsp_err pulsed {tb.flagged - flagged} times, want once")
    await tb.flush()
    await tb.wait_idle(5000)
    return ops


async def after_error(tb, base):
    """Normal service after the flush that ends the response error state."""
    rng = tb.rng
    tb.ref = {}
    ops = mixed_ops(rng, 48, list(range(6)), base)
    await run_ops(tb, ops, 40000)
    if any(op.killed for op in ops):
        tb.fail("a request after the flush ended with SLVERR")
    tb.check_memory()


@cocotb.test()
async def malformed_follow(dut):
    """Follow counts too small, too large and on an R descriptor with no entry."""
    tb = SlaveTb(dut, seed=31, flit_rate=0.6, take_rate=0.7, bp=0.3)
    tb.parse = True
    await tb.reset()
    tb.start()
    for round_, mode in enumerate(("short", "long", "empty")):
        await corrupted_round(tb, mode, 6, 200 * round_)
    await after_error(tb, 800)
    tb.report()


@cocotb.test()
async def malformed_first(dut):
    """The first slot of the response stream is an R descriptor with a wrong count."""
    tb = SlaveTb(dut, seed=33, flit_rate=0.6, take_rate=0.7, bp=0.3)
    tb.parse = True
    await tb.reset()
    tb.start()
    await corrupted_round(tb, "short", 0, 0, reads_only=True)
    await corrupted_round(tb, "long", 0, 200, reads_only=True)
    await after_error(tb, 400)
    tb.report()


@cocotb.test()
async def malformed_mid_stream(dut):
    """A wrong follow count deep in mixed traffic, with B descriptors right behind it."""
    tb = SlaveTb(dut, seed=35, flit_rate=0.7, take_rate=0.8, bp=0.2, exec_rate=0.8)
    tb.parse = True
    await tb.reset()
    tb.start()
    await corrupted_round(tb, "short", 25, 0)
    await corrupted_round(tb, "long", 25, 200)
    await after_error(tb, 400)
    tb.report()


@cocotb.test()
async def malformed_flit_boundary(dut):
    """The bad descriptor ends its flit, or its R data runs into the next flit."""
    tb = SlaveTb(dut, seed=37, flit_rate=0.6, take_rate=0.7, bp=0.3)
    tb.parse = True
    await tb.reset()
    tb.start()
    for round_, (mode, extra) in enumerate((("short", 0), ("long", 0), ("short", 2),
                                            ("long", 3))):
        tb.cut_extra = extra
        await corrupted_round(tb, mode, 10, 200 * round_)
    tb.cut_extra = None
    await after_error(tb, 1000)
    tb.report()


@cocotb.test()
async def malformed_held(dut):
    """Reads named early in a bad descriptor have all their data before it is checked."""
    tb = SlaveTb(dut, seed=39, flit_rate=1.0, take_rate=1.0, bp=0.0, exec_rate=1.0)
    tb.parse = True
    tb.full_flits = True
    await tb.reset()
    tb.start()
    for round_, mode in enumerate(("short", "long", "short")):
        tb.desc_entries = sm.R_MAX
        tb.corrupt = {"mode": mode, "at": tb.r_descs}
        ops = [Op("r", k, 0x1000 * (16 * round_ + k) + 0x10, 0, 4, sm.INCR)
               for k in range(sm.R_MAX)]
        await run_ops(tb, ops, 5000)
        if not all(op.killed for op in ops):
            tb.fail(f"{mode}: a read of the malformed descriptor was not ended")
        if tb.flagged != round_ + 1:
            tb.fail(f"{mode}: as_rsp_err pulsed {tb.flagged} times in {round_ + 1} rounds")
        tb.desc_entries = None
        await tb.flush()
    await after_error(tb, 1000)
    tb.report()


@cocotb.test()
async def malformed_at_flush(dut):
    """A malformed descriptor checked in the cycle of a flush: the flush wins."""
    tb = SlaveTb(dut, seed=41, flit_rate=0.6, take_rate=0.7, bp=0.3)
    tb.parse = True
    await tb.reset()
    tb.start()
    reorder = dut.u_reorder

    async def flush_at_verdict():
        for _ in range(20000):
            await FallingEdge(dut.clk)
            if int(reorder.desc_done.value) and int(reorder.desc_bad.value):
                await tb.flush(drain=False, at_once=True)
                return
        tb.fail("malformed descriptor never checked")

    for round_, mode in enumerate(("short", "long", "empty")):
        tb.corrupt = {"mode": mode, "at": tb.r_descs + 4}
        watch = cocotb.start_soon(flush_at_verdict())
        for op in mixed_ops(tb.rng, 48, list(range(6)), 200 * round_):
            await tb.issue(op)
        await watch
        await tb.wait_idle(20000)
    if tb.flagged:
        tb.fail(f"as_rsp_err pulsed {tb.flagged} times for descriptors checked in a flush")
    await after_error(tb, 1000)
    tb.report()


@cocotb.test()
async def same_id_same_address(dut):
    """Same-ID writes to one address land in issue order and read back."""
    tb = SlaveTb(dut, seed=31, flit_rate=0.7, exec_rate=0.8)
    await tb.reset()
    tb.start()
    rng = tb.rng
    for round_ in range(6):
        ops = []
        for ident in range(4):
            base = 0x1000 * ident + 0x100 + rng.randrange(0, 0x40)
            for _ in range(4):
                size = rng.randint(0, 6)
                length = rng.randint(0, 256 // (1 << size) - 1)
                op = Op("w", ident, base, length, size, sm.INCR)
                if op.bad:
                    op = Op("w", ident, base, 0, 0, sm.INCR)
                op.beats = random_beats(rng, op, "full")
                ops.append(op)
        await run_ops(tb, ops, 20000)
        reads = [Op("r", ident, 0x1000 * ident + 0x100, 3, 6, sm.INCR) for ident in range(4)]
        await run_ops(tb, reads, 20000)
        tb.check_memory()
        for op in reads:
            for n, lanes in enumerate(op.expect):
                for lane, value in lanes.items():
                    addr = sm.byte_address(op.addr + 64 * n, lane)
                    if tb.ref.get(addr, 0) != value:
                        tb.fail(f"read {addr:#x} = {value} want {tb.ref.get(addr, 0)}")
    tb.report()


@cocotb.test()
async def narrow_bursts(dut):
    """256-byte bursts of every size, INCR, WRAP and FIXED, unaligned starts."""
    tb = SlaveTb(dut, seed=41, flit_rate=0.7, bp=0.2)
    await tb.reset()
    tb.start()
    rng = tb.rng
    writes, reads = [], []
    region = 0
    for size in range(7):
        nbytes = 1 << size
        for burst in (sm.INCR, sm.WRAP, sm.FIXED):
            if burst == sm.INCR:
                length = 256 // nbytes - 1
                addr = 0x1000 * region + rng.randrange(0, 0x800)
            elif burst == sm.WRAP:
                length = min(15, 256 // nbytes - 1)
                if length not in (1, 3, 7, 15):
                    continue
                addr = 0x1000 * region + 0x400 + nbytes * rng.randrange(0, 64)
            else:
                length = min(15, 256 // nbytes - 1)
                addr = 0x1000 * region + 0x200 + rng.randrange(0, 64)
            for mode in ("full", "random"):
                op = Op("w", region % 5, addr, length, size, burst)
                op.beats = random_beats(rng, op, mode)
                writes.append(op)
                reads.append(Op("r", region % 5, addr, length, size, burst))
            region += 1
    await run_ops(tb, writes, 40000)
    tb.check_memory()
    await run_ops(tb, reads, 40000)
    tb.report()


@cocotb.test()
async def local_errors(dut):
    """Refused bursts get SLVERR in order behind earlier same-ID responses."""
    tb = SlaveTb(dut, seed=51, flit_rate=0.5, exec_rate=0.3)
    await tb.reset()
    tb.start()
    rng = tb.rng
    bad = [
        (0x0, 4, 6, sm.INCR),      # 320 bytes
        (0xFC0, 1, 6, sm.INCR),    # crosses 4 KB
        (0xFFF, 1, 0, sm.INCR),    # crosses 4 KB by one byte
        (0x100, 2, 3, sm.WRAP),    # three-beat WRAP
        (0x104, 3, 3, sm.WRAP),    # unaligned WRAP
        (0x100, 16, 0, sm.FIXED),  # 17-beat FIXED
        (0x100, 0, 7, sm.INCR),    # 128-byte beats on a 64-byte bus
        (0x100, 0, 2, 3),          # reserved burst type
        (0x0, 255, 1, sm.INCR),    # 512 bytes
    ]
    ops = []
    for k in range(60):
        ident = rng.randrange(4)
        kind = rng.choice("wr")
        if k % 3 == 0:
            addr, length, size, burst = rng.choice(bad)
            op = Op(kind, ident, 0x1000 * (k + 1) + addr, length, size, burst)
            assert op.bad
        else:
            op = random_op(rng, kind, ident, 0x1000 * (k + 100))
        if kind == "w":
            op.beats = random_beats(rng, op)
        ops.append(op)
    await run_ops(tb, ops, 60000)
    tb.check_memory()
    tb.report()


@cocotb.test()
async def link_states(dut):
    """Requests wait while training or retraining and fail after a failed training."""
    tb = SlaveTb(dut, seed=61)
    tb.link(up=0, failed=0, retrain=0)
    await tb.reset()
    tb.start()
    rng = tb.rng
    ops = []
    for k in range(12):
        op = random_op(rng, rng.choice("wr"), k % 3, 0x1000 * k)
        if op.kind == "w":
            op.beats = random_beats(rng, op)
        ops.append(op)
    for op in ops:
        await tb.issue(op)
    for _ in range(100):
        await RisingEdge(dut.clk)
        if int(dut.s_axi_awready.value) or int(dut.s_axi_arready.value):
            tb.fail("request accepted while the link trains")
    tb.link(up=1, failed=0, retrain=0)
    for _ in range(30):
        await RisingEdge(dut.clk)
    tb.link(up=1, failed=0, retrain=1)
    more = []
    for k in range(12):
        op = random_op(rng, rng.choice("wr"), k % 3, 0x1000 * (k + 20))
        if op.kind == "w":
            op.beats = random_beats(rng, op)
        more.append(op)
    for op in more:
        await tb.issue(op)
    for _ in range(100):
        await RisingEdge(dut.clk)
        if int(dut.s_axi_awready.value) or int(dut.s_axi_arready.value):
            tb.fail("request accepted during a retrain")
    tb.link(up=1, failed=0, retrain=0)
    await tb.wait_idle(20000)
    tb.check_memory()
    tb.link(up=0, failed=1, retrain=0)
    tb.failed_mode = True
    failed = []
    for k in range(20):
        op = random_op(rng, rng.choice("wr"), k % 3, 0x1000 * (k + 40))
        if op.kind == "w":
            op.beats = random_beats(rng, op)
        failed.append(op)
    await run_ops(tb, failed, 20000)
    tb.report()


@cocotb.test()
async def flush_outstanding(dut):
    """A link flush completes every unanswered request with SLVERR."""
    tb = SlaveTb(dut, seed=71, flit_rate=0.5, exec_rate=0.2)
    await tb.reset()
    tb.start()
    rng = tb.rng
    for round_ in range(3):
        ops = []
        for k in range(48):
            op = random_op(rng, rng.choice("wr"), rng.randrange(5), 0x1000 * (100 * round_ + k))
            if op.kind == "w":
                op.beats = random_beats(rng, op)
            ops.append(op)
        for op in ops:
            await tb.issue(op)
        for _ in range(rng.randint(50, 400)):
            await RisingEdge(dut.clk)
        await tb.flush()
        await tb.wait_idle(20000)
        killed = sum(op.killed for op in ops)
        dut._log.info("round %d: %d of %d requests killed", round_, killed, len(ops))
    after = []
    for k in range(24):
        op = random_op(rng, rng.choice("wr"), rng.randrange(5), 0x1000 * (400 + k))
        if op.kind == "w":
            op.beats = random_beats(rng, op)
        after.append(op)
    tb.ref = {}
    await run_ops(tb, after, 20000)
    tb.check_memory()
    tb.report()


@cocotb.test()
async def flush_mid_response(dut):
    """Link loss right after a flit that carries a descriptor and part of its data."""
    tb = SlaveTb(dut, seed=75, flit_rate=1.0, take_rate=1.0, bp=0.2, exec_rate=1.0)
    tb.flit_gap = 2
    tb.beat_rate = 1
    await tb.reset()
    tb.start()
    rng = tb.rng
    cut = 0
    for round_ in range(4):
        early = [Op("r", 7, 0x8000 + 0x100 * round_, 3, 6, sm.INCR)]
        await run_ops(tb, early, 3000)
        for _ in range(200):
            await RisingEdge(dut.clk)
        tb.hold_flits = True
        ops = [Op("r", k % 3, 0x100 * k + 0x1000 * round_, 3, 6, sm.INCR) for k in range(3)]
        for k in range(2):
            op = Op("w", k, 0x40 * k + 0x1000 * round_ + 0x800, rng.randint(0, 3), 6, sm.INCR)
            op.beats = random_beats(rng, op)
            ops.append(op)
        for op in ops:
            await tb.issue(op)
        for _ in range(400):
            await RisingEdge(dut.clk)
            if len(tb.stream) >= 30 and not tb.far_reads and not tb.active_reads:
                break
        # descriptor first, then part of its data, cut after a few slots
        tb.one_flit = [15, 9, 3, 1][round_]
        await FallingEdge(dut.clk)
        await RisingEdge(dut.clk)
        await tb.flush(drain=False)
        kinds = tb.forced_kinds
        if sm.SC_RDESC in kinds and kinds[-1] == sm.SC_RDATA:
            cut += 1
        killed = sum(op.killed for op in ops)
        dut._log.info("round %d: flit of %d slots, %d of %d requests lost with the link",
                      round_, [15, 9, 3, 1][round_], killed, len(ops))
        if not all(op.killed for op in ops if op.kind == "r"):
            tb.fail(f"round {round_}: a read completed without all its data")
        await tb.wait_idle(5000)
    if cut < 2:
        tb.fail(f"only {cut} flushes fell between a descriptor and the rest of its data")
    after = []
    for k in range(24):
        op = random_op(rng, rng.choice("wr"), rng.randrange(5), 0x1000 * (40 + k))
        if op.kind == "w":
            op.beats = random_beats(rng, op)
        after.append(op)
    tb.ref = {}
    await run_ops(tb, after, 20000)
    tb.check_memory()
    tb.report()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic, quiet ports in reset, and a request right after."""
    tb = SlaveTb(dut, seed=81, flit_rate=0.5)
    await tb.reset()
    tb.start()
    rng = tb.rng
    for k in range(30):
        op = random_op(rng, rng.choice("wr"), rng.randrange(5), 0x1000 * k)
        if op.kind == "w":
            op.beats = random_beats(rng, op)
        await tb.issue(op)
    for _ in range(150):
        await RisingEdge(dut.clk)
    tb.aw.clear()
    tb.w.clear()
    tb.ar.clear()
    await tb.reset(cycles=6)
    tb.host_w.clear()
    tb.host_r.clear()
    tb.to_far_w.clear()
    tb.to_far_r.clear()
    tb.r_progress.clear()
    tb.sent_aw.clear()
    tb.sent_ar.clear()
    tb.far_reset()
    tb.ref = {}
    tb.mem = {}
    tb.issued = tb.completed = 0
    op = Op("w", 1, 0x9000, 3, 6, sm.INCR)
    op.beats = random_beats(rng, op, "full")
    read = Op("r", 1, 0x9000, 3, 6, sm.INCR)
    first_read = Op("r", 2, 0xA000, 0, 6, sm.INCR)
    # The AR is driven by hand so that it is valid in the first cycle
    tb.host_r.setdefault(first_read.id, deque()).append(first_read)
    tb.to_far_r.setdefault(first_read.id, deque()).append(first_read)
    tb.issued += 1
    tb.sent_ar.append(first_read)
    for name, value in (("arid", first_read.id), ("araddr", first_read.addr),
                        ("arlen", first_read.len), ("arsize", first_read.size),
                        ("arburst", first_read.burst), ("arlock", 0), ("arcache", 0),
                        ("arprot", 0), ("arqos", 0), ("arregion", 0), ("arvalid", 1)):
        getattr(dut, "s_axi_" + name).value = value
    await tb.issue(op)
    await RisingEdge(dut.clk)
    if not int(dut.s_axi_awready.value):
        tb.fail("AW not ready in the first cycle after reset")
    if not int(dut.s_axi_arready.value):
        tb.fail("AR not taken in the first cycle after reset")
    await FallingEdge(dut.clk)
    dut.s_axi_arvalid.value = 0
    await tb.wait_idle(5000)
    await run_ops(tb, [read], 5000)
    tb.check_memory()
    tb.report()


async def wait_complete(tb, limit):
    """Wait until every outstanding read tag holds all its data."""
    reorder = tb.dut.u_reorder
    for _ in range(limit):
        await RisingEdge(tb.dut.clk)
        busy = int(reorder.busy.value)
        if busy and (int(reorder.complete_reg.value) & busy) == busy:
            return True
    tb.fail("read data never complete")
    return False


def check_gapless(tb, beats, what):
    """R beats leave on consecutive cycles once the host is ready."""
    trace = tb.trace
    first = next(k for k, (valid, _) in enumerate(trace) if valid)
    span = trace[first:first + beats]
    gaps = sum(1 for valid, _ in span if not valid)
    tb.dut._log.info("%s: %d beats, %d idle cycles", what, beats, gaps)
    if gaps:
        tb.fail(f"{what}: {gaps} cycles without RVALID in {beats} beats")


@cocotb.test()
async def read_port_rate(dut):
    """Stored reads leave at one beat a cycle: one ID, eight IDs, narrow and single beats."""
    tb = SlaveTb(dut, seed=93, flit_rate=1.0, take_rate=1.0, bp=0.0, exec_rate=1.0)
    await tb.reset()
    tb.start()
    cases = [
        ("64 reads of 256 bytes, one ID", [Op("r", 5, 0x100 * k, 3, 6, sm.INCR) for k in range(64)]),
        ("64 reads of 256 bytes, eight IDs", [Op("r", k % 8, 0x100 * k + 0x40, 3, 6, sm.INCR)
                                               for k in range(64)]),
        ("16 narrow reads of 64 beats, two IDs", [Op("r", k % 2, 0x100 * k + 4, 63, 2, sm.INCR)
                                                  for k in range(16)]),
        ("64 single-beat reads, one ID", [Op("r", 3, 0x40 * k + 8, 0, 3, sm.INCR) for k in range(64)]),
        ("32 WRAP and FIXED reads, four IDs", [Op("r", k % 4, 0x100 * k + 0x20, 7, 4,
                                                  sm.WRAP if k % 2 else sm.FIXED) for k in range(32)]),
    ]
    for what, reads in cases:
        tb.r_hold[0] = True
        for op in reads:
            await tb.issue(op)
        await wait_complete(tb, 20000)
        beats = sum(op.len + 1 for op in reads)
        tb.trace = []
        tb.r_hold[0] = False
        await tb.wait_idle(20000)
        check_gapless(tb, beats, what)
        tb.trace = None
    tb.report()


@cocotb.test()
async def read_bandwidth(dut):
    """256-byte reads through a 540 ns round trip with 64 outstanding: one every 4 cycles."""
    tb = SlaveTb(dut, seed=91, flit_rate=1.0, take_rate=1.0, bp=0.0, exec_rate=1.0)
    tb.flit_gap = 2
    tb.full_flits = True
    tb.beat_rate = 1
    tb.latency = LATENCY
    await tb.reset()
    tb.start()
    probe = Op("r", 0, 0x0, 3, 6, sm.INCR)
    await tb.issue(probe)
    await tb.wait_idle(2000)
    start = tb.cycle
    await run_ops(tb, [Op("r", 0, 0x0, 3, 6, sm.INCR)], 2000)
    dut._log.info("unloaded round trip, AR to last R beat: %d cycles", tb.cycle - start)
    reads = [Op("r", k % 8, 0x100 * (k % 64), 3, 6, sm.INCR) for k in range(400)]
    await run_ops(tb, reads, 40000)
    done = tb.read_done_cycles[-300:-50]
    per_read = (done[-1] - done[0]) / (len(done) - 1)
    dut._log.info("cycles per 256-byte read: %.3f (%.1f GB/s at 333 MHz)", per_read,
                  256 / per_read / 3.0)
    if per_read > 4.0 + 0.02:
        tb.fail(f"read bandwidth {per_read:.3f} cycles per 256-byte read, limit 4")
    tb.report()


@cocotb.test()
async def write_bandwidth(dut):
    """256-byte writes at one W beat a cycle, up to eight W slots a cycle to the packer."""
    tb = SlaveTb(dut, seed=95, flit_rate=0.5, take_rate=1.0, bp=0.0, exec_rate=1.0)
    tb.full_take = True
    await tb.reset()
    tb.start()
    rng = tb.rng
    ops = []
    for k in range(300):
        op = Op("w", k % 8, 0x100 * k, 3, 6, sm.INCR)
        op.beats = random_beats(rng, op, "full")
        ops.append(op)
    tb.w_trace = []
    await run_ops(tb, ops, 40000)
    beats = [k for k, fired in enumerate(tb.w_trace) if fired]
    window = beats[200:1000]
    per_write = 4 * (window[-1] - window[0]) / (len(window) - 1)
    dut._log.info("cycles per 256-byte write: %.3f, widest W offer %d slots",
                  per_write, tb.w_slots_max)
    if per_write > 4.0 + 0.02:
        tb.fail(f"write bandwidth {per_write:.3f} cycles per 256-byte write, limit 4")
    if tb.w_slots_max != 8:
        tb.fail(f"W offer never reached eight slots ({tb.w_slots_max})")
    tb.check_memory()
    tb.report()


def run(testcase=None):
    here = os.path.dirname(__file__)
    checkers = os.path.join(here, "..", "..", "..", "rtl", "checkers")
    abd_runner.run(
        toplevel="abd_axi_slave",
        test_module="test_axi_slave",
        filelists=["abd_axi_slave.f"],
        test_dir=here,
        build_name="axi_slave_unit",
        extra_sources=[os.path.join(checkers, "abd_axi_slave_chk.sv"),
                       os.path.join(checkers, "abd_axi_slave_reorder_chk.sv"),
                       os.path.join(checkers, "abd_axi_slave_tags_prop_chk.sv")],
        testcase=testcase,
    )


def test_axi_slave():
    run()
