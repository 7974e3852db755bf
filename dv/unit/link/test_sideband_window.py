"""Register window under lost frames, against the message-level model of the window."""
import os
import random

import cocotb
from cocotb.triggers import FallingEdge

import abd_runner
import sb_model as sb
import sb_window_model as wm
from sb_bench import BAD_ADDR, COUNT_ADDR, Bench

HERE = os.path.dirname(__file__)
CHECKERS = [os.path.join(HERE, "..", "..", "..", "rtl", "checkers", name)
            for name in ("abd_sideband_chk.sv", "abd_sideband_prop_chk.sv")]

# Longest wait for one response (a give-up takes about 3,300 cycles at bit time 2)
RESPONSE_LIMIT_CYCLES = 60000
FLUSH_BIT = 49


def rw_fields(msg):
    return (msg >> 56) & 0xF, (msg >> FLUSH_BIT) & 1


class Window:
    """Die A requests, die B responds, and the model follows every frame on both lines."""

    def __init__(self, dut, bit_time=2, seed=1):
        self.bench = Bench(dut, bit_time=bit_time, seed=seed)
        self.far = wm.FarRegisters(COUNT_ADDR, BAD_ADDR)
        self.model = wm.WindowModel(self.far)

    async def start(self, limit):
        await self.bench.start(limit)

    def lose_requests(self, count, skip=0):
        """The ``count`` request frames from A after the next ``skip`` never arrive."""
        first = self.model.request_frames + skip
        for frame in range(first, first + count):
            self.bench.ab.actions[frame] = "drop"
            self.model.lost_requests.add(frame)

    def lose_replies(self, count, skip=0):
        """The ``count`` reply frames from B after the next ``skip`` never arrive."""
        first = self.model.reply_frames + skip
        for frame in range(first, first + count):
            self.bench.ba.actions[frame] = "drop"
            self.model.lost_replies.add(frame)

    async def access(self, write, addr, wdata=0):
        expected = self.model.request(write, addr, wdata)
        seen = await self.bench.remote(self.bench.a, write, addr, wdata, limit=RESPONSE_LIMIT_CYCLES)
        assert seen == expected, f"{'write' if write else 'read'} {addr:#x}: seen {seen}, expected {expected}"
        self.check_far()
        return seen

    def check_far(self):
        regs = self.bench.b.regs
        assert regs.accesses == self.far.accesses, "far die accesses differ from the model"
        assert regs.writes == self.far.writes

    def line_tags(self):
        """(tag, flush) of the register requests on A's line, and tags of the replies on B's line."""
        requests = [sb.decode(f) for _, f in self.bench.ab.frames]
        replies = [sb.decode(f) for _, f in self.bench.ba.frames]
        request_tags = [rw_fields(m) for m in requests if m is not None and sb.msg_type(m) == sb.TYPE_RW_REQ]
        reply_tags = [rw_fields(m)[0] for m in replies if m is not None and sb.msg_type(m) == sb.TYPE_RW_RSP]
        return request_tags, reply_tags

    def check_tags(self):
        request_tags, _ = self.line_tags()
        assert request_tags == self.model.line_tags(), "register requests on the line differ from the model"

    async def flush_access(self, write, addr, wdata=0):
        """An access after seven give-ups: a flush goes out in its place, and it ends in error."""
        assert self.model.flush_next()
        frames = len(self.bench.ab.frames)
        rdata, err = await self.access(write, addr, wdata)
        sent = [sb.decode(f) for _, f in self.bench.ab.frames[frames:]]
        assert sent and all(m is not None and rw_fields(m)[1] == 1 for m in sent), "only flushes are sent"
        assert all(m & ((1 << FLUSH_BIT) - 1) == 0 for m in sent), "a flush carries no access"
        return rdata, err

    async def sbinit_from(self, side):
        """One die enters SBINIT and its SBINIT request reaches the other die."""
        bench = self.bench
        wire = bench.ab if side is bench.a else bench.ba
        back = bench.ba if side is bench.a else bench.ab
        other = bench.b if side is bench.a else bench.a
        wire.actions.pop(wire.frame_count, None)
        back.actions.pop(back.frame_count, None)
        side.lt_open.value = 0
        side.lt_restart.value = 1
        await FallingEdge(bench.dut.clk)
        side.lt_restart.value = 0
        seen = len(other.messages)
        await bench.send_training(side, sb.TYPE_SBINIT_REQ << 60)
        await bench.until(lambda: len(other.messages) > seen, 4000)

        # The other die answers, so this one has heard it before its session opens
        seen = len(side.messages)
        await bench.send_training(other, sb.TYPE_SBINIT_RSP << 60, response=True)
        await bench.until(lambda: len(side.messages) > seen, 4000)
        side.lt_open.value = 1
        await bench.cycles(4)

        # B's store is emptied either way, and only A's own SBINIT restarts A's tag and count
        self.model.responder_restart()
        if side is bench.a:
            self.model.requester_restart()
        self.model.request_frames += 1
        self.model.reply_frames += 1


def last_tag(window):
    request_tags, _ = window.line_tags()
    return request_tags[-1][0]


@cocotb.test()
async def given_up_request_not_answered_from_store(dut):
    """After a request whose every send is lost, the next ones run on the far die with their own data."""
    window = Window(dut, seed=51)
    await window.start(limit=200000)

    await window.access(1, 0x100, 0xA)
    await window.access(1, COUNT_ADDR, 0)

    # Every copy of a write is lost, and the next write to the same register must take effect
    window.lose_requests(5)
    assert (await window.access(1, 0x100, 0xB))[1] == 1
    await window.access(1, 0x100, 0xC)
    assert window.bench.b.regs.values[0x100] == 0xC
    assert (await window.access(0, 0x100)) == (0xC, 0)

    # A lost read, then reads of another register and of the same one
    window.lose_requests(5)
    assert (await window.access(0, COUNT_ADDR))[1] == 1
    writes = window.bench.b.regs.writes
    assert (await window.access(0, 0x100)) == (0xC, 0)
    assert (await window.access(1, COUNT_ADDR, 0)) == (0, 0)
    assert window.bench.b.regs.writes == writes + 1
    assert (await window.access(0, COUNT_ADDR)) == (writes + 1, 0)

    # Every reply lost: the write ran once, and the next request still runs
    window.lose_replies(5)
    assert (await window.access(1, COUNT_ADDR, 0))[1] == 1
    assert window.bench.b.regs.writes == writes + 2
    assert (await window.access(0, COUNT_ADDR)) == (writes + 2, 0)

    # Two lost requests in a row, then one to the same register
    window.lose_requests(10)
    assert (await window.access(1, 0x100, 0xD))[1] == 1
    assert (await window.access(1, 0x100, 0xE))[1] == 1
    await window.access(1, 0x100, 0xF)
    assert window.bench.b.regs.values[0x100] == 0xF
    window.check_tags()


@cocotb.test()
async def tag_wraps_past_15(dut):
    """Tags count up by one per new request and wrap to 0 after 15, and resends keep the tag."""
    window = Window(dut, seed=52)
    await window.start(limit=400000)
    rng = random.Random(52)
    for n in range(40):
        if n % 7 == 3:
            window.lose_replies(rng.randint(1, 4))
        elif n % 5 == 1:
            window.lose_requests(rng.randint(1, 4))
        addr = rng.choice([0x100, 0x104, COUNT_ADDR])
        rdata, err = await window.access(rng.randint(0, 1), addr, rng.getrandbits(32))
        assert err == 0

    window.check_tags()
    tags, reply_tags = window.line_tags()
    tags = [t for t, _ in tags]
    firsts = [t for i, t in enumerate(tags) if i == 0 or t != tags[i - 1]]
    assert firsts == [(i + 1) % 16 for i in range(40)]
    assert set(reply_tags) == set(range(16))


@cocotb.test()
async def resends_answered_from_store(dut):
    """Every copy of a request after the first that ran is answered from the store."""
    window = Window(dut, seed=53)
    await window.start(limit=200000)

    window.lose_replies(4)
    assert (await window.access(1, COUNT_ADDR, 0)) == (0, 0)
    assert window.bench.b.regs.writes == 1
    assert len(window.bench.b.regs.accesses) == 1
    tags, reply_tags = window.line_tags()
    assert tags == [(1, 0)] * 5 and reply_tags == [1] * 5

    window.lose_requests(2)
    window.lose_replies(2)
    assert (await window.access(0, COUNT_ADDR)) == (1, 0)
    assert len(window.bench.b.regs.accesses) == 2
    assert (await window.access(0, BAD_ADDR)) == (0, 1)


async def give_ups(window, count, rng):
    """``count`` requests that are given up, each with its requests or its replies lost."""
    for _ in range(count):
        if rng.random() < 0.5:
            window.lose_requests(5)
        else:
            window.lose_replies(5)
        rdata, err = await window.access(rng.randint(0, 1), rng.choice([0x108, COUNT_ADDR]), rng.getrandbits(32))
        assert err == 1


@cocotb.test()
async def seven_give_ups_send_flush(dut):
    """Seven give-ups in a row turn the next request into a flush, whose reply reopens the window."""
    window = Window(dut, seed=54)
    await window.start(limit=800000)
    rng = random.Random(54)
    bench = window.bench

    # Six give-ups and a success leave the window open
    await give_ups(window, 6, rng)
    assert (await window.access(1, 0x100, 0x55)) == (0, 0)
    assert not window.model.flush_next()

    # Seven in a row: the next access is replaced by a flush and ends in error, and the one
    # after it runs on the emptied store
    await give_ups(window, 7, rng)
    accesses = len(bench.b.regs.accesses)
    assert (await window.flush_access(1, 0x100, 0x66)) == (0, 1)
    assert len(bench.b.regs.accesses) == accesses
    assert (await window.access(1, 0x100, 0x77)) == (0, 0)
    assert bench.b.regs.values[0x100] == 0x77

    # A flush whose sends are all lost leaves the count at seven, and so does the far die's
    # SBINIT. A flush whose replies are lost empties the store at every copy.
    await give_ups(window, 7, rng)
    window.lose_requests(5)
    assert (await window.flush_access(0, 0x100)) == (0, 1)
    await window.sbinit_from(bench.b)
    window.lose_replies(5)
    assert (await window.flush_access(0, 0x100)) == (0, 1)
    assert (await window.flush_access(0, 0x100)) == (0, 1)
    assert (await window.access(0, 0x100)) == (0x77, 0)

    # Our own SBINIT clears the count, and the first request runs with tag 1
    await give_ups(window, 7, rng)
    await window.sbinit_from(bench.a)
    assert (await window.access(1, 0x100, 0x88)) == (0, 0)
    assert bench.b.regs.values[0x100] == 0x88
    assert last_tag(window) == 1
    window.check_tags()


async def reset_die(window, side):
    """Reset of one die, its SBINIT and the session opening again."""
    bench = window.bench
    side.rst_n.value = 0
    side.lt_open.value = 0
    await bench.cycles(5)
    side.rst_n.value = 1
    await bench.cycles(16)
    if side is bench.a:
        window.model.requester_restart()
    else:
        window.model.responder_restart()
    await window.sbinit_from(side)


@cocotb.test()
async def reset_of_one_die(dut):
    """A reset of the requester restarts its tag and count, a reset of the responder empties
    its store, and the next request runs either way."""
    window = Window(dut, seed=55)
    await window.start(limit=600000)
    rng = random.Random(55)
    bench = window.bench

    # Seventeen requests leave the far store on tag 1, which the first request after reset reuses
    for _ in range(17):
        await window.access(1, COUNT_ADDR, 0)
    await reset_die(window, bench.a)
    writes = bench.b.regs.writes
    assert (await window.access(1, COUNT_ADDR, 0)) == (0, 0)
    assert bench.b.regs.writes == writes + 1
    assert last_tag(window) == 1

    # Reset of the requester after seven give-ups: no flush is needed afterwards
    await give_ups(window, 7, rng)
    await reset_die(window, bench.a)
    assert (await window.access(0, COUNT_ADDR))[1] == 0
    assert last_tag(window) == 1

    # Reset of the responder in the middle of a run of give-ups: the tag goes on, the empty
    # store runs the next request, and the count goes on as well
    await give_ups(window, 3, rng)
    tag = last_tag(window)
    await reset_die(window, bench.b)
    writes = bench.b.regs.writes
    assert (await window.access(1, COUNT_ADDR, 0)) == (0, 0)
    assert bench.b.regs.writes == writes + 1
    assert last_tag(window) == (tag + 1) % 16

    # Reset of the responder after seven give-ups: its SBINIT request does not clear our count
    await give_ups(window, 7, rng)
    await reset_die(window, bench.b)
    assert (await window.flush_access(0, COUNT_ADDR)) == (0, 1)
    assert (await window.access(0, COUNT_ADDR))[1] == 0
    window.check_tags()


@cocotb.test()
async def random_losses_against_model(dut):
    """Random reads and writes with random frame losses and restarts, against the model."""
    window = Window(dut, seed=56)
    await window.start(limit=3000000)
    rng = random.Random(56)
    for n in range(60):
        loss = 0.9 if (n // 15) % 2 else 0.3
        for offset in range(wm.SENDS):
            if rng.random() < loss:
                window.lose_requests(1, offset)
            if rng.random() < loss:
                window.lose_replies(1, offset)
        if rng.random() < 0.04:
            await window.sbinit_from(rng.choice([window.bench.a, window.bench.b]))
        addr = rng.choice([0x100, 0x104, COUNT_ADDR, BAD_ADDR])
        await window.access(rng.randint(0, 1), addr, rng.getrandbits(32))
    window.check_tags()
    flushes = len({tag for _, tag, flush in window.model.sent if flush})
    errors = sum(err for _, _, err in window.bench.a.responses)
    dut._log.info("%d requests, %d error responses, %d flush tags, %d far accesses", window.model.requests,
                  errors, flushes, len(window.far.accesses))
    assert flushes > 0 and errors > 0


async def take(bench, side, write, addr, wdata=0):
    """Offer one request on A or B and return once it is taken."""
    side.rg_rw_req_write.value = write
    side.rg_rw_req_addr.value = addr
    side.rg_rw_req_wdata.value = wdata
    side.rg_rw_req_valid.value = 1
    await bench.until(lambda: int(side.sb_rw_req_ready.value), 4000)
    await FallingEdge(bench.dut.clk)
    side.rg_rw_req_valid.value = 0


@cocotb.test()
async def far_sbinit_after_far_session_opened(dut):
    """An SBINIT request that the far die sent before it ran our request fails that request,
    keeps our tag and counts as a give-up, so the next request is not taken for a resend."""
    window = Window(dut, seed=57)
    await window.start(limit=400000)
    rng = random.Random(57)
    bench = window.bench
    a, b = bench.a, bench.b

    # B has left SBINIT, so its store is empty and our restarted tag would be 1 again
    await window.sbinit_from(b)

    # B runs our write, then sends one more SBINIT request ahead of the reply
    async def late_sbinit():
        await bench.until(lambda: int(b.sb_ra_req_valid.value), 4000)
        await bench.send_training(b, sb.TYPE_SBINIT_REQ << 60)

    cocotb.start_soon(late_sbinit())
    expected = window.model.request_failed_by_far_sbinit(1, 0x100, 5)
    window.model.reply_frames += 1
    assert (await bench.remote(a, 1, 0x100, 5)) == expected
    window.check_far()
    assert b.regs.values[0x100] == 5

    # The failed write counts: six more give-ups bring a flush
    await give_ups(window, 6, rng)
    assert (await window.flush_access(0, 0x100)) == (0, 1)

    # The next read runs on B and returns the data of the write
    assert (await window.access(0, 0x100)) == (5, 0)
    window.check_tags()


@cocotb.test()
async def queued_reply_dropped_with_store(dut):
    """A reply waiting behind training frames is dropped when an SBINIT request empties the store."""
    window = Window(dut, seed=58)
    await window.start(limit=400000)
    bench = window.bench
    a, b = bench.a, bench.b
    await window.access(1, 0x104, 0x1234)

    # B runs our read, and its reply waits behind four training requests of B
    async def busy_line():
        await bench.until(lambda: int(b.sb_ra_req_valid.value), 4000)
        for n in range(4):
            await bench.send_training(b, (sb.TYPE_LT_REQ << 60) | (n & 1) << 59)

    cocotb.start_soon(busy_line())
    await take(bench, a, 0, 0x104)
    await bench.until(lambda: len(b.regs.accesses) == 2, 4000)
    expected = window.model.request_failed_by_own_sbinit(0, 0x104, 0)
    window.model.reply_frames += 4

    # A enters SBINIT, fails the read and sends its SBINIT request at once
    responses = len(a.responses)
    a.lt_open.value = 0
    a.lt_restart.value = 1
    await FallingEdge(dut.clk)
    a.lt_restart.value = 0
    sbinit = cocotb.start_soon(bench.send_training(a, sb.TYPE_SBINIT_REQ << 60))
    window.model.request_frames += 1
    await bench.until(lambda: len(a.responses) > responses, 10)
    assert a.responses[-1][1:] == expected

    # A write taken while the session is closed goes out once it opens, and gets its own reply
    await take(bench, a, 1, 0x104, 0x5678)
    await sbinit
    a.lt_open.value = 1
    expected = window.model.request(1, 0x104, 0x5678)
    await bench.until(lambda: len(a.responses) > responses + 1, 20000)
    await bench.cycles(2000)
    assert len(a.responses) == responses + 2
    assert a.responses[-1][1:] == expected == (0, 0)
    assert b.regs.values[0x104] == 0x5678
    window.check_far()
    _, reply_tags = window.line_tags()
    assert reply_tags[-2:] == [1, 1], "only the replies of the first write and of the new one"
    window.check_tags()


@cocotb.test()
async def flush_drops_queued_reply(dut):
    """A flush that arrives while the stored reply waits behind training frames replaces that reply."""
    window = Window(dut, seed=60)
    await window.start(limit=400000)
    rng = random.Random(60)
    bench = window.bench
    a, b = bench.a, bench.b
    await give_ups(window, 6, rng)

    # B's line is kept busy with training requests, so no reply to the seventh request gets out
    flooding = True

    async def flood():
        n = 0
        while flooding:
            await bench.send_training(b, (sb.TYPE_LT_REQ << 60) | (n & 1) << 59)
            n += 1

    cocotb.start_soon(flood())
    first_reply = window.model.reply_frames
    window.model.lost_replies.update(range(first_reply, first_reply + wm.SENDS))
    assert (await window.access(1, 0x108, 0x99)) == (0, 1)
    seventh = last_tag(window)

    # The flush reaches B while the stored reply is still queued
    expected = window.model.request(0, 0x108, 0)
    take_task = cocotb.start_soon(take(bench, a, 0, 0x108))
    await bench.until(lambda: any(rw_fields(m)[1] for m in map(sb.decode, (f for _, f in bench.ab.frames))
                                  if m is not None), 20000)
    flush_at = bench.ab.frames[-1][0] + sb.FRAME_BITS * bench.bit_time
    await bench.cycles(10)
    flooding = False
    await take_task
    await bench.until(lambda: len(a.responses) == 8, 20000)
    assert a.responses[-1][1:] == expected == (0, 1)

    # Only the flush reply follows the flush on B's line
    after = [sb.decode(f) for start, f in bench.ba.frames if start > flush_at]
    replies = [rw_fields(m)[0] for m in after if m is not None and sb.msg_type(m) == sb.TYPE_RW_RSP]
    assert replies == [(seventh + 1) % 16], replies
    assert (await window.access(0, 0x108)) == (0x99, 0)
    window.check_far()


@cocotb.test()
async def unsent_request_waits_for_session(dut):
    """A request taken while the session is closed is never given up and goes out when it opens."""
    window = Window(dut, seed=59)
    await window.start(limit=400000)
    bench = window.bench
    a, b = bench.a, bench.b
    await window.access(1, COUNT_ADDR, 0)

    # A enters SBINIT and takes a write, which waits for eight resend periods and a far SBINIT
    a.lt_open.value = 0
    a.lt_restart.value = 1
    await FallingEdge(dut.clk)
    a.lt_restart.value = 0
    window.model.requester_restart()
    await take(bench, a, 1, COUNT_ADDR, 0)
    requests = len(window.line_tags()[0])
    await bench.cycles(8 * (256 + sb.FRAME_BITS + 1) * bench.bit_time)
    await window.sbinit_from(b)
    await bench.cycles(2 * (256 + sb.FRAME_BITS + 1) * bench.bit_time)
    assert not a.responses[1:], "an unsent request is not given up"
    assert len(window.line_tags()[0]) == requests, "nothing is sent while the session is closed"

    # A's own SBINIT request reaches B, A's session opens, and the write runs with tag 1
    await bench.send_training(a, sb.TYPE_SBINIT_REQ << 60)
    window.model.request_frames += 1
    window.model.responder_restart()
    a.lt_open.value = 1
    expected = window.model.request(1, COUNT_ADDR, 0)
    await bench.until(lambda: len(a.responses) == 2, 20000)
    assert a.responses[-1][1:] == expected == (0, 0)
    assert b.regs.writes == 2
    assert last_tag(window) == 1
    window.check_far()
    window.check_tags()


async def far_sbinit(bench, lose=False):
    """B enters SBINIT, sends its SBINIT request (lost on the line if ``lose``) and opens its
    session again at once, ahead of anything A still has on the line."""
    b = bench.b
    if lose:
        bench.ba.actions[bench.ba.frame_count] = "drop"
    b.lt_open.value = 0
    b.lt_restart.value = 1
    await FallingEdge(bench.dut.clk)
    b.lt_restart.value = 0
    await bench.send_training(b, sb.TYPE_SBINIT_REQ << 60)
    b.lt_open.value = 1


async def resend_on_line(bench, write, addr, wdata=0):
    """Start a request on A whose first reply is lost, and return once B has run it and the
    resend has started on A's line."""
    a, b = bench.a, bench.b
    bench.ba.actions[bench.ba.frame_count] = "drop"
    accesses = len(b.regs.accesses)
    await take(bench, a, write, addr, wdata)
    await bench.until(lambda: len(b.regs.accesses) == accesses + 1, 4000)
    first = bench.ab.frame_count
    await bench.until(lambda: bench.ab.frame_count == first + 1, 4000)


@cocotb.test()
async def resend_across_far_sbinit_refused(dut):
    """A resend that is on the line while the far die goes through SBINIT arrives after the far
    session has opened again. It carries the old session number and is refused, so the write
    runs once, and A answers it once with an error when the far SBINIT request arrives."""
    bench = Bench(dut, bit_time=2, seed=61)
    await bench.start(limit=200000)
    a, b = bench.a, bench.b
    assert await bench.remote(a, 1, 0x100, 1) == (0, 0)

    responses = len(a.responses)
    await resend_on_line(bench, 1, COUNT_ADDR)
    await far_sbinit(bench)
    await bench.until(lambda: len(a.responses) > responses, 4000)
    assert a.responses[-1][1:] == (0, 1), "outcome unknown"
    await bench.cycles(8 * (256 + sb.FRAME_BITS) * bench.bit_time)
    assert len(a.responses) == responses + 1, "one response"
    assert b.regs.writes == 1, "the resend ran again on the far die's new session"

    # The next request carries the new session number and runs
    assert await bench.remote(a, 1, COUNT_ADDR) == (0, 0)
    assert b.regs.writes == 2
    assert await bench.remote(a, 0, COUNT_ADDR) == (2, 0)


@cocotb.test()
async def stale_session_refused_and_learned(dut):
    """When every SBINIT request of the far die is lost, a resend from before its SBINIT and a
    new request with the old session number are refused with an error, and the refusal gives
    A the new number, so the request after it runs."""
    bench = Bench(dut, bit_time=2, seed=62)
    await bench.start(limit=200000)
    a, b = bench.a, bench.b
    assert await bench.remote(a, 1, 0x100, 1) == (0, 0)

    # The resend is refused and ends the request with an error
    responses = len(a.responses)
    await resend_on_line(bench, 1, COUNT_ADDR)
    await far_sbinit(bench, lose=True)
    await bench.until(lambda: len(a.responses) > responses, 8000)
    assert a.responses[-1][1:] == (0, 1)
    await bench.cycles(8 * (256 + sb.FRAME_BITS) * bench.bit_time)
    assert len(a.responses) == responses + 1
    assert b.regs.writes == 1, "the resend ran again on the far die's new session"
    assert await bench.remote(a, 0, COUNT_ADDR) == (1, 0)

    # A new request first sent with the old number is refused as well
    await far_sbinit(bench, lose=True)
    accesses = len(b.regs.accesses)
    assert await bench.remote(a, 1, 0x100, 2) == (0, 1)
    assert len(b.regs.accesses) == accesses, "a request with an old session number ran"
    assert await bench.remote(a, 1, 0x100, 3) == (0, 0)
    assert b.regs.values[0x100] == 3


@cocotb.test()
async def resend_across_far_reset_dropped(dut):
    """A resend on the line while the far die is reset, enters SBINIT and opens its session
    again arrives with the far die's session number back on its stamp. The far die has not
    heard us since its reset, so it drops the copy, and it serves again once it has."""
    bench = Bench(dut, bit_time=2, seed=63)
    await bench.start(limit=200000)
    a, b = bench.a, bench.b

    # One SBINIT of B takes it to session 1, and A learns the number
    seen = len(a.messages)
    await far_sbinit(bench)
    await bench.until(lambda: len(a.messages) > seen, 4000)
    assert await bench.remote(a, 1, 0x100, 1) == (0, 0)

    # B is reset and enters SBINIT, back in session 1, while the resend is on the line
    responses = len(a.responses)
    await resend_on_line(bench, 1, COUNT_ADDR)
    b.rst_n.value = 0
    b.lt_open.value = 0
    await bench.cycles(3)
    b.rst_n.value = 1
    await far_sbinit(bench)
    await bench.until(lambda: len(a.responses) > responses, 4000)
    assert a.responses[-1][1:] == (0, 1)
    await bench.cycles(8 * (256 + sb.FRAME_BITS) * bench.bit_time)
    assert len(a.responses) == responses + 1
    assert b.regs.writes == 1, "the resend ran again after the far die's reset"

    # A answers B's SBINIT request, and the window works again
    seen = len(b.messages)
    await bench.send_training(a, sb.TYPE_SBINIT_RSP << 60, response=True)
    await bench.until(lambda: len(b.messages) > seen, 4000)
    assert await bench.remote(a, 1, COUNT_ADDR) == (0, 0)
    assert b.regs.writes == 2


DIRECTED = ["given_up_request_not_answered_from_store", "tag_wraps_past_15", "resends_answered_from_store",
            "seven_give_ups_send_flush", "reset_of_one_die", "far_sbinit_after_far_session_opened",
            "queued_reply_dropped_with_store", "flush_drops_queued_reply", "unsent_request_waits_for_session"]


def run_window(build_name, testcase):
    abd_runner.run(
        toplevel="tb_sideband_pair",
        test_module="test_sideband_window",
        filelists=["abd_link.f"],
        test_dir=HERE,
        build_name=build_name,
        testcase=testcase,
        extra_sources=CHECKERS + [os.path.join(HERE, "tb_sideband_pair.v")],
    )


def test_sideband_window():
    run_window("link_sideband_window", ",".join(DIRECTED))


# Built on its own so that the two halves can run in parallel
def test_sideband_window_random():
    run_window("link_sideband_window_random", "random_losses_against_model")


SESSION = ["resend_across_far_sbinit_refused", "stale_session_refused_and_learned",
           "resend_across_far_reset_dropped"]


def test_sideband_window_session():
    run_window("link_sideband_window_session", ",".join(SESSION))
