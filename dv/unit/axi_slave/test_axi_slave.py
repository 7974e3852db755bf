"""Slave-side bridge against a far-side model and a reference memory."""
import os
import random

import cocotb
from cocotb.triggers import RisingEdge

import abd_runner
import slave_model as sm
from slave_tb import SlaveTb, Op, random_beats, random_op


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
    tb.data_lag = 120
    await run_ops(tb, mixed, 80000)
    tb.check_memory()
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
    dut.s_axi_arvalid.value = 0
    await tb.issue(op)
    await RisingEdge(dut.clk)
    if not int(dut.s_axi_awready.value):
        tb.fail("AW not ready in the first cycle after reset")
    await tb.wait_idle(5000)
    await run_ops(tb, [read], 5000)
    tb.check_memory()
    tb.report()


@cocotb.test()
async def read_bandwidth(dut):
    """256-byte reads back to back: one every 8 cycles or better."""
    tb = SlaveTb(dut, seed=91, flit_rate=1.0, take_rate=1.0, bp=0.0, exec_rate=1.0)
    await tb.reset()
    tb.start()
    reads = [Op("r", k % 8, 0x100 * k, 3, 6, sm.INCR) for k in range(200)]
    await run_ops(tb, reads, 20000)
    done = tb.read_done_cycles[50:150]
    per_read = (done[-1] - done[0]) / (len(done) - 1)
    dut._log.info("cycles per 256-byte read: %.2f", per_read)
    if per_read > 8.0:
        tb.fail(f"read bandwidth {per_read:.2f} cycles per 256-byte read, limit 8")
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
