"""Two sideband channels back to back through a Python wire."""
import os

import cocotb
from cocotb.triggers import FallingEdge

import abd_runner
import sb_model as sb
from sb_bench import BAD_ADDR, COUNT_ADDR, Bench

HERE = os.path.dirname(__file__)
CHECKERS = [os.path.join(HERE, "..", "..", "..", "rtl", "checkers", name)
            for name in ("abd_sideband_chk.sv", "abd_sideband_prop_chk.sv", "abd_ltsm_chk.sv")]
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))


def random_training_msg(rng):
    kind = rng.choice([sb.TYPE_LT_REQ, sb.TYPE_MAP_REQ, sb.TYPE_ALN_REQ, sb.TYPE_LT_RSP])
    return (kind << 60) | rng.getrandbits(60)


async def check_frames(dut, bit_time, slip=None):
    bench = Bench(dut, bit_time=bit_time, seed=bit_time)
    if slip:
        bench.slip_ab = sb.Slip(slip, bit_time)
        bench.slip_ba = sb.Slip(slip, bit_time)
    bit_time = sb.bit_time_in_use(bit_time)
    await bench.start(limit=40 * sb.FRAME_BITS * bit_time)
    sent_ab = [random_training_msg(bench.rng) for _ in range(6)]
    sent_ba = [random_training_msg(bench.rng) for _ in range(4)]

    async def feed(side, msgs, response):
        for m in msgs:
            await bench.send_training(side, m, response)

    cocotb.start_soon(feed(bench.b, sent_ba, True))
    await feed(bench.a, sent_ab, False)
    await bench.until(lambda: len(bench.b.messages) == 6 and len(bench.a.messages) == 4,
                      20 * sb.FRAME_BITS * bit_time)
    await bench.cycles(sb.FRAME_BITS * bit_time)

    assert [m for _, m in bench.b.messages] == sent_ab
    assert [m for _, m in bench.a.messages] == sent_ba
    assert [sb.decode(f) for _, f in bench.ab.frames] == sent_ab
    assert [sb.decode(f) for _, f in bench.ba.frames] == sent_ba
    starts = [c for c, _ in bench.ab.frames]
    gaps = [y - x for x, y in zip(starts, starts[1:])]
    assert min(gaps) >= sb.FRAME_BITS * bit_time, gaps
    assert bench.a.req_done == 6 and bench.b.rsp_done == 4
    assert bench.a.sb_errors == 0 and bench.b.sb_errors == 0
    assert not bench.a.breaks and not bench.b.breaks


@cocotb.test()
async def frames_at_bit_time_2(dut):
    """Bit time 2 acts as 3, and frames survive a cycle lost in each one."""
    await check_frames(dut, 2, slip=250)


@cocotb.test()
async def frames_at_bit_time_3(dut):
    """Frames at bit time 3 decode on the line and arrive intact."""
    await check_frames(dut, 3, slip=250)


@cocotb.test()
async def frames_at_bit_time_4(dut):
    """Frames at the reset bit time decode on the line and arrive intact."""
    await check_frames(dut, 4, slip=300)


@cocotb.test()
async def frames_at_bit_time_255(dut):
    """Frames at the longest bit time decode on the line and arrive intact."""
    await check_frames(dut, 255)


@cocotb.test()
async def frames_at_bit_time_7(dut):
    """Frames at bit time 7 decode on the line and arrive intact."""
    await check_frames(dut, 7)


@cocotb.test()
async def crc_errors_dropped_and_counted(dut):
    """Corrupted frames and an unknown type are dropped, each with one ev_sb_err."""
    bench = Bench(dut, bit_time=4, seed=11)
    await bench.start(limit=40000)
    sent = [random_training_msg(bench.rng) for _ in range(10)]
    # a good frame of an unknown type is dropped too
    sent[8] = (0xE << 60) | bench.rng.getrandbits(60)
    bench.ab.actions = {
        2: ("flip", 1 + bench.rng.randrange(64)),
        5: ("flip", 65 + bench.rng.randrange(8)),
        7: ("flip", 73),
    }
    for m in sent:
        await bench.send_training(bench.a, m)
    await bench.until(lambda: bench.a.req_done == 10, 20000)
    await bench.cycles(50)
    expected = [m for i, m in enumerate(sent) if i not in (2, 5, 7, 8)]
    assert [m for _, m in bench.b.messages] == expected
    assert bench.b.sb_errors == 4
    assert bench.a.sb_errors == 0


@cocotb.test()
async def lost_reply_runs_once(dut):
    """A lost reply to a counted write is answered from the store."""
    bench = Bench(dut, bit_time=4, seed=21)
    await bench.start(limit=60000)

    # reply to the first write lost on the way back
    bench.ba.actions = {0: "drop"}
    rdata, err = await bench.remote(bench.a, 1, COUNT_ADDR, 0x1234)
    assert err == 0
    assert bench.b.regs.writes == 1
    assert len(bench.b.regs.accesses) == 1
    assert bench.ab.frame_count == 2, "request sent again after the timeout"

    rdata, err = await bench.remote(bench.a, 0, COUNT_ADDR)
    assert (rdata, err) == (1, 0)
    rdata, err = await bench.remote(bench.a, 1, 0x100, 0xCAFEF00D)
    assert err == 0
    rdata, err = await bench.remote(bench.a, 0, 0x100)
    assert (rdata, err) == (0xCAFEF00D, 0)
    rdata, err = await bench.remote(bench.a, 0, BAD_ADDR)
    assert err == 1

    # every reply lost: error after five sends, and the write ran once
    frames_before = bench.ab.frame_count
    bench.ba.drop_all = True
    rdata, err = await bench.remote(bench.a, 1, COUNT_ADDR, 7, limit=40000)
    assert err == 1
    assert bench.ab.frame_count - frames_before == 5
    assert bench.b.regs.writes == 2
    bench.ba.drop_all = False
    rdata, err = await bench.remote(bench.b, 0, 0x100)
    assert (rdata, err) == (0, 0)


@cocotb.test()
async def reset_one_side_restarts_tags(dut):
    """After a reset of one die its first request is run, not taken for a resend."""
    bench = Bench(dut, bit_time=4, seed=31)
    await bench.start(limit=60000)
    await bench.remote(bench.a, 1, COUNT_ADDR, 1)
    assert bench.b.regs.writes == 1

    # B has a request in flight when A goes down
    bench.b.rg_rw_req_write.value = 0
    bench.b.rg_rw_req_addr.value = 0x100
    bench.b.rg_rw_req_valid.value = 1
    await bench.until(lambda: int(bench.b.sb_rw_req_ready.value), 100)
    await FallingEdge(dut.clk)
    bench.b.rg_rw_req_valid.value = 0
    await bench.until(lambda: len(bench.ba.frames) >= 2, 2000)

    bench.a.rst_n.value = 0
    bench.a.lt_open.value = 0
    await bench.cycles(5)

    # request in the first cycle after reset, held until the session opens
    bench.a.rst_n.value = 1
    bench.a.rg_rw_req_write.value = 1
    bench.a.rg_rw_req_addr.value = COUNT_ADDR
    bench.a.rg_rw_req_wdata.value = 2
    bench.a.rg_rw_req_valid.value = 1
    await FallingEdge(dut.clk)
    assert int(bench.a.sb_rw_req_ready.value) == 0, "taken in the first cycle"
    bench.a.rg_rw_req_valid.value = 0
    a_responses = len(bench.a.responses)

    # A opens with SBINIT, which B receives and answers
    bench.a.lt_restart.value = 1
    await FallingEdge(dut.clk)
    bench.a.lt_restart.value = 0
    await bench.send_training(bench.a, sb.TYPE_SBINIT_REQ << 60)
    await bench.until(lambda: any(sb.msg_type(m) == sb.TYPE_SBINIT_REQ for _, m in bench.b.messages), 2000)
    await bench.send_training(bench.b, sb.TYPE_SBINIT_RSP << 60, response=True)
    await bench.until(lambda: any(sb.msg_type(m) == sb.TYPE_SBINIT_RSP for _, m in bench.a.messages), 2000)
    bench.a.lt_open.value = 1

    await bench.until(lambda: len(bench.a.responses) > a_responses, 20000)
    assert bench.a.responses[-1][2] == 0
    assert bench.b.regs.writes == 2, "first request after the reset must run"
    # B's request was in flight when the SBINIT arrived, so it ends in error
    assert len(bench.b.responses) == 1 and bench.b.responses[0][2] == 1
    rdata, err = await bench.remote(bench.a, 0, COUNT_ADDR)
    assert (rdata, err) == (2, 0)
    rdata, err = await bench.remote(bench.b, 1, COUNT_ADDR, 3)
    assert err == 0 and bench.a.regs.writes == 1


@cocotb.test()
async def resend_after_restart_not_run_again(dut):
    """A resend that reaches a die after its own restart is dropped, not run on the empty store."""
    bench = Bench(dut, bit_time=4, seed=41)
    await bench.start(limit=40000)
    bench.ba.actions = {0: "drop"}
    task = cocotb.start_soon(bench.remote(bench.a, 1, COUNT_ADDR, 9, limit=20000))
    await bench.until(lambda: bench.b.regs.writes == 1 and len(bench.ba.frames) == 1, 4000)

    # B restarts training while A's reply is lost
    bench.b.lt_open.value = 0
    bench.b.lt_restart.value = 1
    await FallingEdge(dut.clk)
    bench.b.lt_restart.value = 0
    await bench.until(lambda: len(bench.ab.frames) == 2, 4000)
    await bench.cycles(20)
    assert bench.b.regs.writes == 1, "the resend must not run again"

    await bench.send_training(bench.b, sb.TYPE_SBINIT_REQ << 60)
    rdata, err = await task
    assert err == 1
    bench.b.lt_open.value = 1
    rdata, err = await bench.remote(bench.a, 1, COUNT_ADDR, 10)
    assert err == 0 and bench.b.regs.writes == 2


async def reset_side(bench, side, cycles):
    side.rst_n.value = 0
    await bench.cycles(cycles)
    side.rst_n.value = 1


async def cut_frame(bench, bit, offset, length):
    """A sends a frame and is reset ``offset`` cycles into bit ``bit`` of it; after the
    reset it sends another. B must drop the cut frame without ev_sb_err unless it had
    already sampled the stop bit, see one break and receive the next frame."""
    n = bench.bit_time
    first = random_training_msg(bench.rng)
    second = random_training_msg(bench.rng)
    b_messages = len(bench.b.messages)
    b_errors = bench.b.sb_errors
    b_breaks = len(bench.b.breaks)
    frames = len(bench.ab.frames)
    await bench.send_training(bench.a, first)
    await bench.until(lambda: bench.ab.start is not None, 4 * n)
    start = bench.ab.start
    await bench.until(lambda: bench.cycle >= start + bit * n + offset, sb.FRAME_BITS * n)
    await reset_side(bench, bench.a, length)
    await bench.send_training(bench.a, second)
    await bench.until(lambda: bench.b.messages and bench.b.messages[-1][1] == second,
                      4 * sb.FRAME_BITS * n)
    await bench.cycles(4 * n)
    whole = [sb.decode(f) for _, f in bench.ab.frames[frames:]][:-1] == [first]
    got = [m for _, m in bench.b.messages[b_messages:]]
    assert got == ([first, second] if whole else [second]), (bit, offset, length, got)
    assert bench.b.sb_errors == b_errors, (bit, offset, length)
    assert len(bench.b.breaks) == b_breaks + 1, (bit, offset, length)
    return whole


@cocotb.test()
async def frame_cut_by_reset(dut):
    """A frame cut at every bit by a reset of its transmitter, of 1 and of 300 cycles."""
    bench = Bench(dut, bit_time=4, seed=51)
    await bench.start(limit=2_000_000)
    bench.a.lt_open.value = 0
    whole = 0
    for length in (1, 300):
        for bit in range(sb.FRAME_BITS):
            whole += await cut_frame(bench, bit, bench.rng.randrange(bench.bit_time), length)
    assert whole <= 2, "only a cut after the stop sample delivers the frame"
    assert bench.a.sb_errors == 0


@cocotb.test()
async def receiver_reset_in_far_frames(dut):
    """B is reset in the middle of A's frames, back to back, and takes no cut frame."""
    bench = Bench(dut, bit_time=3, seed=61)
    await bench.start(limit=400_000)
    n = bench.bit_time
    sent = []
    for _ in range(8):
        msgs = [random_training_msg(bench.rng) for _ in range(6)]
        sent += msgs

        async def feed(msgs=msgs):
            for m in msgs:
                await bench.send_training(bench.a, m)

        task = cocotb.start_soon(feed())
        await bench.cycles(bench.rng.randrange(6 * sb.FRAME_BITS * n))
        await reset_side(bench, bench.b, bench.rng.choice([1, 2, 17, 100]))
        await task
        await bench.cycles((sb.FRAME_BITS + sb.ARM_BITS + 2) * n)
    last = random_training_msg(bench.rng)
    sent.append(last)
    await bench.send_training(bench.a, last)
    await bench.until(lambda: bench.b.messages and bench.b.messages[-1][1] == last,
                      2 * sb.FRAME_BITS * n)
    got = [m for _, m in bench.b.messages]
    assert all(m in sent for m in got), "a message that was never sent arrived"
    order = [sent.index(m) for m in got]
    assert order == sorted(order)
    assert bench.b.sb_errors == 0
    assert not bench.b.breaks
    assert len(bench.a.breaks) == 8, "A sees each break of B"


async def both_reset(bench, skew, length):
    """Resets of A and B that start ``skew`` cycles apart, then one message each way,
    sent again after a resend period until it arrives."""
    await bench.cycles(bench.rng.randrange(50))
    a_reset = cocotb.start_soon(reset_side(bench, bench.a, length))
    await bench.cycles(skew)
    await reset_side(bench, bench.b, length)
    await a_reset
    n = bench.bit_time
    for side, far in ((bench.a, bench.b), (bench.b, bench.a)):
        msg = random_training_msg(bench.rng)
        before = len(far.messages)
        for _ in range(3):
            await bench.send_training(side, msg)
            for _ in range((sb.FRAME_BITS + 256) * n):
                if len(far.messages) > before:
                    break
                await bench.cycles(1)
            if len(far.messages) > before:
                break
        assert [m for _, m in far.messages[before:]] == [msg]


@cocotb.test()
async def both_dies_reset(dut):
    """Both dies reset together train with no error and no break, and overlapping
    resets take no frame that was not sent."""
    bench = Bench(dut, bit_time=4, seed=71)
    await bench.start(limit=400_000)
    n = bench.bit_time
    await both_reset(bench, 0, 5)
    assert bench.a.sb_errors == 0 and bench.b.sb_errors == 0
    assert not bench.a.breaks and not bench.b.breaks
    for skew in (1, 10 * n, 40 * n, 74 * n, 76 * n, 100 * n):
        await both_reset(bench, skew, 3)
    assert bench.a.sb_errors == 0 and bench.b.sb_errors == 0


@cocotb.test()
async def stop_error_then_frame(dut):
    """A low stop bit followed 2 idle cycles later by a frame: one ev_sb_err, no break,
    and the next frame arrives, at bit times 3, 4 and 255."""
    for bit_time in (3, 4, 255):
        bench = Bench(dut, bit_time=bit_time, seed=81)
        await bench.start(limit=200_000)
        first = random_training_msg(bench.rng)
        second = random_training_msg(bench.rng)
        bench.ab.actions = {0: ("flip", sb.FRAME_BITS - 1)}
        await bench.send_training(bench.a, first)
        await bench.send_training(bench.a, second)
        await bench.until(lambda: len(bench.ab.frames) == 2, 3 * sb.FRAME_BITS * bit_time)
        await bench.cycles(4 * bit_time)
        starts = [c for c, _ in bench.ab.frames]
        assert starts[1] - starts[0] == sb.FRAME_BITS * bit_time + 2
        assert [m for _, m in bench.b.messages] == [second]
        assert bench.b.sb_errors == 1
        assert not bench.b.breaks and not bench.ab.breaks
        for side in (bench.a, bench.b):
            side.rst_n.value = 0
        await bench.cycles(4)


def test_sideband():
    abd_runner.run(
        toplevel="tb_sideband_pair",
        test_module="test_sideband",
        filelists=["abd_link.f"],
        test_dir=HERE,
        build_name="link_sideband",
        extra_sources=CHECKERS + [os.path.join(HERE, "tb_sideband_pair.v")],
    )
