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


async def check_frames(dut, bit_time):
    bench = Bench(dut, bit_time=bit_time, seed=bit_time)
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


@cocotb.test()
async def frames_at_bit_time_3(dut):
    """Frames at bit time 3 decode on the line and arrive intact."""
    await check_frames(dut, 3)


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


def test_sideband():
    abd_runner.run(
        toplevel="tb_sideband_pair",
        test_module="test_sideband",
        filelists=["abd_link.f"],
        test_dir=HERE,
        build_name="link_sideband",
        extra_sources=CHECKERS + [os.path.join(HERE, "tb_sideband_pair.v")],
    )
