"""AXI corner cases against the second reference model, with its own far slave and host checks."""
import random

import cocotb

from abd_tb_axi import FIXED, INCR, SLVERR, WRAP
from abd_tb_axi_ref import RefEnv, backpressure_all, make_burst, refused
from abd_tb_det import (CTRL_RETRAIN, LS_ACTIVE, R_CTRL, R_STATUS, STATUS_RX_WIDTH8, STATUS_TX_WIDTH8,
                         write_reg)
from abd_tb_env import seed_offset, watchdog
from abd_tb_model import SIDES, other

SIZES = (1, 2, 4, 8, 16, 32, 64)


def seeded(seed):
    return random.Random(seed + 1000 * seed_offset())


async def start(dut, seed, cycles, **kwargs):
    env = RefEnv(dut, seed=seed, **kwargs)
    cocotb.start_soon(watchdog(env, cycles))
    await env.start()
    await env.wait_link_up()
    return env


async def paced(env, side, items, depth=48):
    """Queue requests on one host, keeping at most ``depth`` of them pending."""
    host = env.hosts[side]
    for item in items:
        while host.pending() >= depth:
            await env.wait_cycles(8, side)
        env.queue(side, item)


async def send(env, plan, limit, depth=48):
    tasks = [cocotb.start_soon(paced(env, side, items, depth)) for side, items in plan.items()]
    for task in tasks:
        await task
    await env.drain(limit)


def read_back(rng, item, ident=None):
    """A read of the same bytes as a write."""
    return make_burst(rng, False, item.ident if ident is None else ident, item.addr, item.beats,
                      item.size, item.burst)


def expect_counts(env, **least):
    counts = env.model.counts
    for key, value in least.items():
        assert counts[key] >= value, f"only {counts[key]} {key}, expected at least {value}"


# WRAP of every legal length and size
@cocotb.test()
async def wrap_every_length(dut):
    env = await start(dut, 801, 120000)
    rng = seeded(801)
    backpressure_all(env)
    writes = {side: [] for side in SIDES}
    slot = 0
    for size in SIZES:
        for beats in (2, 4, 8, 16):
            if beats * size > 256:
                continue
            for start_beat in sorted({0, beats - 1, rng.randrange(beats)}):
                for side in SIDES:
                    address = 0x10000 + 0x100 * slot + start_beat * size
                    writes[side].append(make_burst(rng, True, rng.randrange(16), address, beats,
                                                   size, WRAP, sparse=0.3))
                slot += 1
    await send(env, writes, 60000)

    # Read back on other IDs, also as INCR of the whole window
    reads = {side: [] for side in SIDES}
    for side in SIDES:
        for item in writes[side]:
            reads[side].append(read_back(rng, item, rng.randrange(16)))
            window = item.addr - item.addr % 256
            reads[side].append(make_burst(rng, False, rng.randrange(16), window, 4, 64, INCR))
    await send(env, reads, 60000)
    expect_counts(env, exact_bytes=10000)
    env.log.info("%d WRAP writes and %d reads each way", len(writes["a"]), len(reads["a"]))


# FIXED bursts of every size and length from unaligned addresses
@cocotb.test()
async def fixed_bursts(dut):
    env = await start(dut, 811, 120000)
    rng = seeded(811)
    backpressure_all(env)
    writes = {side: [] for side in SIDES}
    slot = 0
    for size in SIZES:
        for beats in range(1, 17):
            if beats * size > 256:
                continue
            if beats not in (1, 2, 3, 7, 16) and size not in (1, 8):
                continue
            for side in SIDES:
                address = 0x30000 + 0x40 * slot + rng.randrange(64)
                writes[side].append(make_burst(rng, True, rng.randrange(8), address, beats, size,
                                               FIXED, sparse=0.5))
            slot += 1
    await send(env, writes, 60000)
    reads = {side: [] for side in SIDES}
    for side in SIDES:
        for item in writes[side]:
            reads[side].append(read_back(rng, item, rng.randrange(8)))
            reads[side].append(make_burst(rng, False, 9, item.addr - item.addr % 64, 1, 64, INCR))
    await send(env, reads, 60000)
    expect_counts(env, exact_bytes=5000)


# INCR of 256 beats and bursts that end exactly on a 4 KB boundary
@cocotb.test()
async def incr_long_and_page_end(dut):
    env = await start(dut, 821, 150000)
    rng = seeded(821)
    backpressure_all(env)
    high = 0x0000_5A00_0000_0000
    writes = {side: [] for side in SIDES}
    for side in SIDES:
        page = 0x40000
        for offset in (0, 1, 0x3F, 0xC0, rng.randrange(0x100, 0xE00)):
            writes[side].append(make_burst(rng, True, 1, page + offset, 256, 1, INCR, sparse=0.3))
            page += 0x1000
        for size in SIZES[1:]:
            writes[side].append(make_burst(rng, True, 2, page + rng.randrange(0x100, 0xE00),
                                           256 // size, size, INCR, sparse=0.3))
            page += 0x1000
        # Last byte exactly at the end of the page, aligned and unaligned starts
        for size in SIZES:
            for beats in sorted({1, 2, 256 // size, rng.randint(1, 256 // size)}):
                for misalign in sorted({0, rng.randrange(size)}):
                    address = page + 0x1000 - beats * size + misalign
                    item = make_burst(rng, True, 3, address | (high if beats % 2 else 0), beats,
                                      size, INCR, sparse=0.2)
                    assert not refused(item)
                    writes[side].append(item)
                    page += 0x1000
    await send(env, writes, 80000)

    reads = {side: [read_back(rng, item, 4) for item in writes[side]] for side in SIDES}
    await send(env, reads, 60000)
    expect_counts(env, exact_bytes=15000)


# Every row of the refused-burst table, between legal requests of the same IDs
def refusals(rng, ident, base):
    rows = [
        (base + 0x000, 5, 64, INCR),         # 320 bytes
        (base + 0xFC0, 2, 64, INCR),         # across 4 KB
        (base + 0xFFF, 2, 1, INCR),          # one byte past the page
        (base + 0x100, 2, 128, INCR),        # AxSIZE 7
        (base + 0x200, 4, 8, 3),             # AxBURST reserved
        (base + 0x300, 3, 8, WRAP),          # 3-beat WRAP
        (base + 0x104, 8, 8, WRAP),          # WRAP from an unaligned address
        (base + 0x400, 17, 1, FIXED),        # 17-beat FIXED
        (base + 0x500, 8, 64, FIXED),        # FIXED of 512 bytes
        (base + 0x600, 16, 32, WRAP),        # WRAP of 512 bytes
        (base + 0x700, 256, 64, INCR),       # 16 KB
        (base + 0x800, 256, 128, 3),         # every row at once
    ]
    out = []
    for address, beats, size, burst in rows:
        for write in (True, False):
            out.append(make_burst(rng, write, ident, address, beats, size, burst))
    return out


@cocotb.test()
async def refused_rules(dut):
    env = await start(dut, 831, 150000)
    rng = seeded(831)
    backpressure_all(env)
    for i, side in enumerate(SIDES):
        env.far[side].latency = (100, 600)
        cocotb.start_soon(stall_host(env, side, seeded(832 + i), env.cycles[side] + 10000))
    plan = {side: [] for side in SIDES}
    for side in SIDES:
        for round_number in range(4):
            base = 0x50000 + 0x2000 * round_number
            for ident in range(4):
                items = [make_burst(rng, True, ident, base + 0x1000 + 0x100 * ident, 4, 64, INCR),
                         make_burst(rng, False, ident, base + 0x1800 + 0x100 * ident, 4, 64, INCR)]
                items += refusals(rng, ident, base)
                items.append(make_burst(rng, False, ident, base + 0x1000 + 0x100 * ident, 4, 64, INCR))
                rng.shuffle(items)
                for item in items:
                    assert refused(item) == (item.addr % 0x2000 < 0x1000)
                plan[side] += items
    await send(env, plan, 80000)
    expect_counts(env, refused=2 * 4 * 4 * 24)


# Narrow transfers from unaligned addresses with sparse strobes
def narrow_plan(rng, base, count, outside=False):
    out = []
    for n in range(count):
        size = rng.choice(SIZES[:6])
        burst = rng.choice((INCR, INCR, WRAP, FIXED))
        if burst == WRAP:
            beats = rng.choice([b for b in (2, 4, 8, 16) if b * size <= 256])
            address = base + rng.randrange(0, 0x4000 - 256, size)
        elif burst == FIXED:
            beats = rng.randint(1, min(16, 256 // size))
            address = base + rng.randrange(0x4000)
        else:
            beats = rng.randint(1, 256 // size)
            address = base + rng.randrange(0x4000 - 512)
            address -= max(0, (address % 4096) + beats * size - 4096)
        write = rng.random() < 0.6
        out.append(make_burst(rng, write, rng.randrange(12), address, beats, size, burst,
                              sparse=0.7, outside=outside and write))
    return out


@cocotb.test()
async def narrow_sparse(dut):
    env = await start(dut, 841, 150000)
    rng = seeded(841)
    backpressure_all(env)
    plan = {side: narrow_plan(rng, 0x60000, 260) for side in SIDES}
    await send(env, plan, 80000)
    expect_counts(env, loose_bytes=1, exact_bytes=1000)


@cocotb.test()
async def strobes_outside_lanes(dut):
    env = await start(dut, 845, 100000)
    rng = seeded(845)
    backpressure_all(env)
    plan = {side: narrow_plan(rng, 0x64000, 120, outside=True) for side in SIDES}
    await send(env, plan, 60000)


# Many IDs outstanding with a far memory that reorders them
def mixed_plan(rng, base, span, count, ids, sparse=0.3):
    out = []
    for n in range(count):
        size = rng.choice(SIZES)
        burst = rng.choice((INCR, INCR, WRAP, FIXED))
        if burst == WRAP:
            beats = rng.choice([b for b in (2, 4, 8, 16) if b * size <= 256])
            address = base + rng.randrange(0, span - 256, size)
        elif burst == FIXED:
            beats = rng.randint(1, min(16, 256 // size))
            address = base + rng.randrange(span)
        else:
            beats = rng.randint(1, 256 // size)
            address = base + rng.randrange(span - 512)
            address -= max(0, (address % 4096) + beats * size - 4096)
        out.append(make_burst(rng, rng.random() < 0.5, rng.choice(ids), address, beats, size,
                              burst, sparse=sparse))
    return out


@cocotb.test()
async def many_ids_reordered(dut):
    env = await start(dut, 851, 200000)
    rng = seeded(851)
    backpressure_all(env, host_valid=0.8, host_ready=0.5, far_ready=0.6, far_valid=0.7)
    ids = rng.sample(range(256), 40)
    for side in SIDES:
        env.far[side].latency = (0, 400)
        # More than the tags, so that requests wait at the port for a free one
        env.hosts[side].max_reads = 96
        env.hosts[side].max_writes = 96
    plan = {side: mixed_plan(rng, 0x70000, 0x3000, 1000, ids) for side in SIDES}
    await send(env, plan, 100000, depth=160)
    env.log.info("open at the far ports at most: %s", {side: env.far[side].open_peak for side in SIDES})
    for side in SIDES:
        for kind in ("read", "write"):
            assert env.model.peak[(side, kind)] >= 48, env.model.peak


# A write, then reads of its bytes on the same and on other IDs
async def wait_done(env, side, items):
    while any(item.done_cycle is None for item in items):
        await env.wait_cycles(4, side)


async def write_read_pairs(env, side, rng, base, count):
    for n in range(count):
        size = rng.choice(SIZES)
        beats = rng.randint(1, 256 // size)
        address = base + 0x200 * n + rng.randrange(64)
        ident = rng.randrange(4)
        write = make_burst(rng, True, ident, address, beats, size, INCR, sparse=0.2)
        # Issued together with the write, the reads may see either value of every byte
        together = [write, read_back(rng, write), read_back(rng, write, ident + 4)]
        for item in together:
            env.queue(side, item)
        await wait_done(env, side, together[:1])
        # Issued after the B, they must see the write
        after = [read_back(rng, write), read_back(rng, write, ident + 8)]
        for item in after:
            env.queue(side, item)
        await wait_done(env, side, together + after)
        # Two more writes of the same ID to the same bytes, and the second must win
        for _ in range(2):
            env.queue(side, make_burst(rng, True, ident, address, beats, size, INCR, sparse=0.2))


@cocotb.test()
async def write_then_read(dut):
    env = await start(dut, 861, 150000)
    rng = seeded(861)
    backpressure_all(env)
    tasks = [cocotb.start_soon(write_read_pairs(env, side, seeded(862 + i), 0x80000, 50))
             for i, side in enumerate(SIDES)]
    for task in tasks:
        await task
    await env.drain(40000)
    final = {side: [make_burst(rng, False, rng.randrange(16), 0x80000 + 0x200 * n, 8, 64, INCR)
                    for n in range(50)] for side in SIDES}
    await send(env, final, 40000)
    expect_counts(env, exact_bytes=10000, loose_bytes=500)


# Error responses in the middle of bursts
@cocotb.test()
async def errors_mid_burst(dut):
    env = await start(dut, 871, 150000)
    rng = seeded(871)
    backpressure_all(env)
    for side in SIDES:
        env.far[side].read_error = 0.3
        env.far[side].write_error = 0.2
    plan = {side: mixed_plan(rng, 0x90000, 0x4000, 300, range(8)) for side in SIDES}
    # Exclusive accesses, which the far memory answers EXOKAY
    for side in SIDES:
        for n in range(0, 300, 10):
            item = make_burst(rng, n % 20 == 0, 8 + n % 4, 0x98000 + 0x40 * n, 1, 64, INCR)
            item.lock = 1
            plan[side].insert(n, item)
    await send(env, plan, 80000)
    expect_counts(env, error_beats=100, exokay=20)


# R ready held high: the beats of each read back to back
@cocotb.test()
async def read_beats_together(dut):
    env = await start(dut, 881, 120000)
    rng = seeded(881)
    backpressure_all(env, host_ready=1.0)
    for side in SIDES:
        env.hosts[side].r_ready_always = True
        env.far[side].latency = (0, 100)
    plan = {side: [make_burst(rng, False, rng.randrange(16), 0xA0000 + rng.randrange(0x3000),
                              *shape) for _ in range(250)
                   for shape in [rng.choice([(4, 64, INCR), (16, 16, WRAP), (1, 4, INCR),
                                             (8, 8, FIXED), (256, 1, INCR)])]]
            for side in SIDES}
    for side in SIDES:
        for item in plan[side]:
            if refused(item):
                item.addr -= item.addr % 256
    await send(env, plan, 80000, depth=100)


# Reads whose data is all stored leave with no idle cycle
@cocotb.test()
async def stored_reads_back_to_back(dut):
    env = await start(dut, 971, 80000)
    rng = seeded(971)
    shapes = [(4, 64, INCR), (1, 64, INCR), (16, 16, WRAP), (8, 8, FIXED), (256, 1, INCR),
              (2, 32, WRAP), (1, 1, INCR)]
    for round_number in range(3):
        plan = {}
        for side in SIDES:
            env.hosts[side].r_ready_hold = True
            plan[side] = []
            for n in range(64):
                beats, size, burst = rng.choice(shapes)
                address = 0xA8000 + 0x100 * n + (rng.randrange(0, 256 - beats * size + 1, size)
                                                 if burst == INCR else 0)
                plan[side].append(make_burst(rng, False, rng.randrange(8), address, beats, size, burst))
                env.queue(side, plan[side][-1])
        limit = env.cycles["a"] + 20000
        while not all(getattr(item, "far_item", None) is not None
                      and len(item.far_item.r_sent) == item.beats
                      for side in SIDES for item in plan[side]):
            assert env.cycles["a"] < limit, "reads still open at the far ports"
            await env.wait_cycles(64)
        await env.wait_cycles(1000)
        for side in SIDES:
            env.model.beat_cycles[side] = []
            host = env.hosts[side]
            host.ready_chance = 1.0
            host.r_ready_always = True
            host.r_ready_hold = False
        await env.drain(20000)
        for side in SIDES:
            cycles = env.model.beat_cycles[side]
            idle = cycles[-1] - cycles[0] + 1 - len(cycles)
            env.log.info("%s: %d stored beats in %d cycles", side, len(cycles), cycles[-1] - cycles[0] + 1)
            assert idle == 0, f"{side}: {idle} idle cycles among {len(cycles)} stored R beats"
            env.hosts[side].r_ready_always = False


# Traffic kept up across software retrains from either die
async def retrain(env, side):
    ctrl = await env.read_reg(side, R_CTRL)
    await write_reg(env, side, R_CTRL, ctrl | CTRL_RETRAIN)
    start = env.cycles["a"]
    while await env.link_state(side) == LS_ACTIVE:
        if env.cycles["a"] - start > 5000:
            env._fail(f"no retrain on {side} within 5,000 cycles of the request")
        await env.wait_cycles(16)
    await env.wait_link_up(limit=40000, poll=64)


@cocotb.test()
async def traffic_across_retrain(dut):
    env = await start(dut, 891, 200000)
    rng = seeded(891)
    backpressure_all(env, host_valid=0.9, host_ready=0.8, far_ready=0.8, far_valid=0.8)
    plan = {side: mixed_plan(rng, 0xB0000, 0x4000, 500, range(16)) for side in SIDES}
    tasks = [cocotb.start_soon(paced(env, side, plan[side], 96)) for side in SIDES]
    for side in ("a", "b", "a"):
        await env.wait_cycles(3000)
        await retrain(env, side)
    for task in tasks:
        await task
    await env.drain(60000)


# Narrow reads of many IDs with the far memory interleaving single beats
@cocotb.test()
async def interleaved_narrow_reads(dut):
    env = await start(dut, 901, 150000)
    rng = seeded(901)
    backpressure_all(env, host_valid=0.9, host_ready=0.7, far_ready=0.9, far_valid=0.9)
    for side in SIDES:
        env.far[side].latency = (0, 30)
    plan = {side: [] for side in SIDES}
    for side in SIDES:
        for n in range(400):
            size = rng.choice((1, 2, 4, 8, 16))
            beats = rng.choice((1, 2, 3, 5, 16, 256 // size, rng.randint(1, 256 // size)))
            address = 0xD0000 + rng.randrange(0x3000)
            address -= max(0, address % 4096 + beats * size - 4096)
            plan[side].append(make_burst(rng, False, rng.randrange(32), address, beats, size, INCR))
    await send(env, plan, 80000, depth=128)
    expect_counts(env, exact_bytes=50000)


# Long stalls at both ends: far memory silent, host W valid and B and R ready low
async def stall_far(env, side, rng, until):
    far = env.far[side]
    while env.cycles[side] < until:
        await env.wait_cycles(rng.randint(200, 1500), side)
        far.stall = True
        await env.wait_cycles(rng.randint(200, 1500), side)
        far.stall = False


async def stall_host(env, side, rng, until):
    host = env.hosts[side]
    while env.cycles[side] < until:
        await env.wait_cycles(rng.randint(300, 1500), side)
        host.b_ready_hold = rng.random() < 0.7
        host.r_ready_hold = rng.random() < 0.7
        host.w_hold = rng.random() < 0.5
        await env.wait_cycles(rng.randint(300, 2000), side)
        host.b_ready_hold = host.r_ready_hold = host.w_hold = False


@cocotb.test()
async def stalls_both_ends(dut):
    env = await start(dut, 911, 200000)
    rng = seeded(911)
    backpressure_all(env, host_valid=0.9, host_ready=0.8, far_ready=0.8, far_valid=0.8)
    until = env.cycles["a"] + 30000
    for i, side in enumerate(SIDES):
        cocotb.start_soon(stall_far(env, side, seeded(912 + i), until))
        cocotb.start_soon(stall_host(env, side, seeded(914 + i), until))
    plan = {side: mixed_plan(rng, 0xE0000, 0x4000, 700, range(24), sparse=0.2) for side in SIDES}
    await send(env, plan, 80000, depth=160)


# Retrains while both ends stall
@cocotb.test()
async def retrain_under_stalls(dut):
    env = await start(dut, 941, 200000)
    rng = seeded(941)
    backpressure_all(env, host_valid=0.9, host_ready=0.8, far_ready=0.8, far_valid=0.8)
    until = env.cycles["a"] + 20000
    for i, side in enumerate(SIDES):
        cocotb.start_soon(stall_far(env, side, seeded(942 + i), until))
        cocotb.start_soon(stall_host(env, side, seeded(944 + i), until))
    plan = {side: mixed_plan(rng, 0xE0000, 0x4000, 500, range(24), sparse=0.3) for side in SIDES}
    tasks = [cocotb.start_soon(paced(env, side, plan[side], 160)) for side in SIDES]
    for side in ("b", "a", "b", "a"):
        await env.wait_cycles(rng.randint(1500, 4000))
        await retrain(env, side)
    for task in tasks:
        await task
    await env.drain(80000)


# Bit errors on both directions, so flits are replayed under load
@cocotb.test()
async def replays_under_load(dut):
    env = RefEnv(dut, seed=951)
    for side in SIDES:
        env.channel[side].error_rate = 1 / 400
    cocotb.start_soon(watchdog(env, 200000))
    await env.start()
    await env.wait_link_up()
    rng = seeded(951)
    backpressure_all(env, host_valid=0.9, host_ready=0.8, far_ready=0.8, far_valid=0.8)
    plan = {side: mixed_plan(rng, 0xE0000, 0x4000, 600, range(16), sparse=0.3) for side in SIDES}
    await send(env, plan, 80000, depth=128)


# Three dead lanes from each die, so both directions run on 8 lanes
@cocotb.test()
async def eight_lanes(dut):
    env = RefEnv(dut, seed=961)
    rng = seeded(961)
    for side in SIDES:
        for lane in rng.sample(range(18), 3):
            env.channel[side].fail_lane(lane, rng.choice(("stuck0", "stuck1", "random")))
    cocotb.start_soon(watchdog(env, 200000))
    await env.start()
    await env.wait_link_up(limit=80000)
    for side in SIDES:
        status = await env.read_reg(side, R_STATUS)
        assert status & (STATUS_TX_WIDTH8 | STATUS_RX_WIDTH8) == STATUS_TX_WIDTH8 | STATUS_RX_WIDTH8, \
            f"{side}: STATUS {status:#x} does not show 8 lanes both ways"
    backpressure_all(env, host_valid=0.9, host_ready=0.8, far_ready=0.8, far_valid=0.8)
    plan = {side: mixed_plan(rng, 0xE0000, 0x4000, 300, range(16), sparse=0.3) for side in SIDES}
    await send(env, plan, 80000, depth=128)


# One die reset alone with requests open both ways
async def die_reset(dut, seed, side):
    env = await start(dut, seed, 200000)
    rng = seeded(seed)
    backpressure_all(env)
    plan = {name: mixed_plan(rng, 0xE0000, 0x4000, 200, range(16), sparse=0.3) for name in SIDES}
    tasks = [cocotb.start_soon(paced(env, name, plan[name], 96)) for name in SIDES]
    for task in tasks:
        await task
    await env.wait_cycles(rng.randint(50, 400))
    open_before = {name: env.hosts[name].pending() for name in SIDES}
    await env.reset_die(side, cycles=24)
    await env.wait_link_up(limit=80000)
    await env.drain(60000)
    ended = sum(1 for item in plan[other(side)] if item.resp == SLVERR and not refused(item))
    env.log.info("reset of %s with %s requests open, %d of the survivor's ended SLVERR",
                 side, open_before, ended)
    plan = {name: mixed_plan(rng, 0xE0000, 0x4000, 150, range(16), sparse=0.3) for name in SIDES}
    await send(env, plan, 60000)


@cocotb.test()
async def die_reset_a(dut):
    await die_reset(dut, 981, "a")


@cocotb.test()
async def die_reset_b(dut):
    await die_reset(dut, 983, "b")


# Training failed: every request is refused at once
@cocotb.test()
async def refused_while_failed(dut):
    env = RefEnv(dut, seed=921)
    cocotb.start_soon(watchdog(env, 150000))
    await env.start()
    dut.sb_cut_ab.value = 1
    dut.sb_cut_ba.value = 1
    env.model.no_link = True
    rng = seeded(921)
    backpressure_all(env)
    plan = {side: mixed_plan(rng, 0xF0000, 0x4000, 60, range(4)) for side in SIDES}
    await send(env, plan, 100000)
    for side in SIDES:
        assert env.far[side].open_peak == {"read": 0, "write": 0}
    latency = [item.done_cycle - item.issue_cycle for items in plan.values() for item in items]
    env.log.info("refused in FAILED: %d requests, latency up to %d cycles", len(latency), max(latency))

    # Sideband back, and the new link serves requests normally
    dut.sb_cut_ab.value = 0
    dut.sb_cut_ba.value = 0
    env.model.no_link = False
    await env.wait_link_up(limit=80000)
    plan = {side: mixed_plan(rng, 0xF0000, 0x4000, 60, range(4)) for side in SIDES}
    await send(env, plan, 40000)


# W ready from the second cycle after the AW handshake, the AW having gone through the job queue
@cocotb.test()
async def w_ready_after_aw(dut):
    env = await start(dut, 931, 60000)
    rng = seeded(931)
    for side in SIDES:
        env.hosts[side].w_ready_grace = 1
    for n in range(40):
        for side in SIDES:
            env.queue(side, make_burst(rng, True, n % 4, 0xC8000 + 0x100 * n, rng.choice((1, 4)),
                                       64, INCR))
        await env.drain(5000)


# AWs taken without their W data
async def aw_without_data(dut, seed, beats):
    env = await start(dut, seed, 80000)
    rng = seeded(seed)
    for side in SIDES:
        env.hosts[side].w_hold = True
        for n in range(12):
            env.queue(side, make_burst(rng, True, n % 3, 0xC0000 + 0x200 * n, beats, 64, INCR))
    # Reads pass the stuck writes
    reads = {side: [make_burst(rng, False, n % 5, 0xC4000 + 0x100 * n, 4, 64, INCR)
                    for n in range(20)] for side in SIDES}
    for side in SIDES:
        for item in reads[side]:
            env.queue(side, item)
    await env.wait_cycles(2000)
    taken = [env.hosts[side].writes_out for side in SIDES]
    env.log.info("AWs of %d beats taken with no W data: %s", beats, taken)
    for side in SIDES:
        waiting = [item for item in reads[side] if item.done_cycle is None]
        assert not waiting, f"{side}: {len(waiting)} reads still open behind writes without data"
    for side in SIDES:
        env.hosts[side].w_hold = False
    await env.drain(20000)
    return taken


@cocotb.test()
async def aw_without_data_sent(dut):
    # Each burst that will be sent also needs a burst buffer, and there are four
    taken = await aw_without_data(dut, 895, 4)
    assert all(4 <= count <= 9 for count in taken), f"{taken} AWs taken with no W data"


@cocotb.test()
async def aw_without_data_refused(dut):
    # Refused bursts need no buffer, so only the limit of one AW taking W and eight queued applies
    taken = await aw_without_data(dut, 897, 5)
    assert taken == [9, 9], f"{taken} refused AWs taken with no W data, the limit is nine"
