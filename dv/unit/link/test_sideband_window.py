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

# The window still runs on the one-bit tag, so every test here fails until the 4-bit tag and
# the give-up limit are built
WINDOW_RULES_BUILT = False

# Longest wait for one response (a give-up takes about 3,300 cycles at bit time 2)
RESPONSE_LIMIT_CYCLES = 60000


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
        """Tags of the register requests on A's line and of the replies on B's line."""
        requests = [sb.decode(f) for _, f in self.bench.ab.frames]
        replies = [sb.decode(f) for _, f in self.bench.ba.frames]
        request_tags = [(m >> 56) & 0xF for m in requests if m is not None and sb.msg_type(m) == sb.TYPE_RW_REQ]
        reply_tags = [(m >> 56) & 0xF for m in replies if m is not None and sb.msg_type(m) == sb.TYPE_RW_RSP]
        return request_tags, reply_tags

    def check_tags(self):
        request_tags, _ = self.line_tags()
        assert request_tags == self.model.line_tags(), "request tags on the line differ from the model"

    async def closed_access(self, write, addr, wdata=0):
        """An access while the window is closed: error at once, nothing on the line."""
        assert self.model.window_closed()
        frames = self.bench.ab.frame_count
        rdata, err = await self.access(write, addr, wdata)
        a = self.bench.a
        assert a.responses[-1][0] - a.accepted <= 2, "closed window answers in the cycle after acceptance"
        assert self.bench.ab.frame_count == frames, "nothing is sent while the window is closed"
        return rdata, err

    async def sbinit_from(self, side):
        """One die enters SBINIT and its SBINIT request reaches the other die."""
        bench = self.bench
        wire = bench.ab if side is bench.a else bench.ba
        other = bench.b if side is bench.a else bench.a
        wire.actions.pop(wire.frame_count, None)
        side.lt_open.value = 0
        side.lt_restart.value = 1
        await FallingEdge(bench.dut.clk)
        side.lt_restart.value = 0
        seen = len(other.messages)
        await bench.send_training(side, sb.TYPE_SBINIT_REQ << 60)
        await bench.until(lambda: len(other.messages) > seen, 4000)
        side.lt_open.value = 1
        await bench.cycles(4)

        # Both dies restart the window in both directions
        self.model.requester_restart()
        self.model.responder_restart()
        if side is bench.a:
            self.model.request_frames += 1
        else:
            self.model.reply_frames += 1


def last_tag(window):
    request_tags, _ = window.line_tags()
    return request_tags[-1]


@cocotb.test(expect_fail=not WINDOW_RULES_BUILT)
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


@cocotb.test(expect_fail=not WINDOW_RULES_BUILT)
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
    firsts = [t for i, t in enumerate(tags) if i == 0 or t != tags[i - 1]]
    assert firsts == [(i + 1) % 16 for i in range(40)]
    assert set(reply_tags) == set(range(16))


@cocotb.test(expect_fail=not WINDOW_RULES_BUILT)
async def resends_answered_from_store(dut):
    """Every copy of a request after the first that ran is answered from the store."""
    window = Window(dut, seed=53)
    await window.start(limit=200000)

    window.lose_replies(4)
    assert (await window.access(1, COUNT_ADDR, 0)) == (0, 0)
    assert window.bench.b.regs.writes == 1
    assert len(window.bench.b.regs.accesses) == 1
    tags, reply_tags = window.line_tags()
    assert tags == [1] * 5 and reply_tags == [1] * 5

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
        rdata, err = await window.access(rng.randint(0, 1), rng.choice([0x100, COUNT_ADDR]), rng.getrandbits(32))
        assert err == 1


@cocotb.test(expect_fail=not WINDOW_RULES_BUILT)
async def seven_give_ups_close_window(dut):
    """Seven give-ups in a row close the window until SBINIT; a matching reply clears the count."""
    window = Window(dut, seed=54)
    await window.start(limit=600000)
    rng = random.Random(54)

    # Six give-ups and a success leave the window open
    await give_ups(window, 6, rng)
    assert (await window.access(1, 0x100, 0x55)) == (0, 0)
    await give_ups(window, 6, rng)
    assert not window.model.window_closed()
    await window.access(0, 0x100)

    # Seven in a row close it
    await give_ups(window, 7, rng)
    assert window.model.window_closed()
    assert (await window.closed_access(1, 0x100, 0x66)) == (0, 1)
    assert (await window.closed_access(0, 0x100)) == (0, 1)
    assert window.bench.b.regs.values[0x100] != 0x66

    # Our own SBINIT opens it, and the first request runs with tag 1
    await window.sbinit_from(window.bench.a)
    assert (await window.access(1, 0x100, 0x77)) == (0, 0)
    assert window.bench.b.regs.values[0x100] == 0x77
    assert last_tag(window) == 1

    # Closed again, and the far die's SBINIT opens it
    await give_ups(window, 7, rng)
    assert (await window.closed_access(0, 0x100)) == (0, 1)
    await window.sbinit_from(window.bench.b)
    assert (await window.access(0, 0x100)) == (0x77, 0)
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


@cocotb.test(expect_fail=not WINDOW_RULES_BUILT)
async def reset_of_one_die(dut):
    """A reset of either die restarts the tag and the count, and the next request runs."""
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

    # Reset of the requester with the window closed
    await give_ups(window, 7, rng)
    assert (await window.closed_access(0, COUNT_ADDR)) == (0, 1)
    await reset_die(window, bench.a)
    assert (await window.access(0, COUNT_ADDR))[1] == 0

    # Reset of the responder with the window closed: its SBINIT request opens our window
    await give_ups(window, 7, rng)
    assert (await window.closed_access(0, COUNT_ADDR)) == (0, 1)
    await reset_die(window, bench.b)
    writes = bench.b.regs.writes
    assert (await window.access(1, COUNT_ADDR, 0)) == (0, 0)
    assert (await window.access(0, COUNT_ADDR)) == (writes + 1, 0)
    window.check_tags()


@cocotb.test(expect_fail=not WINDOW_RULES_BUILT)
async def random_losses_against_model(dut):
    """Random reads and writes with random frame losses and restarts, against the model."""
    window = Window(dut, seed=56)
    await window.start(limit=3000000)
    rng = random.Random(56)
    for n in range(120):
        loss = 0.9 if (n // 20) % 2 else 0.35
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


def test_sideband_window():
    abd_runner.run(
        toplevel="tb_sideband_pair",
        test_module="test_sideband_window",
        filelists=["abd_link.f"],
        test_dir=HERE,
        build_name="link_sideband_window",
        extra_sources=CHECKERS + [os.path.join(HERE, "tb_sideband_pair.v")],
    )
