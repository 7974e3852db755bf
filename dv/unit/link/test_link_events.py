"""Link unit events around training: refused retrain requests and training replies
dropped with their store."""
import os
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import abd_runner
import lane_model as lm
import sb_model as sb
from test_link import (CHECKERS, REPAIR_LIMIT, STATE_ACTIVE, STATE_DESKEW, STATE_FAILED,
                       STATE_LANETEST, STATE_MAP, STATE_RESET, STATE_RETRAIN, STATE_SBINIT,
                       TRAIN_LIMIT, Pair, Registers, fail_lane, train)

HERE = os.path.dirname(__file__)

async def pulse(pair, die, port, cycles=1):
    """Hold a request input of one die high for ``cycles`` of its clock edges."""
    clock = pair.dut.clk if die is pair.a else pair.dut.clk_b
    die.write(port, 1)
    for _ in range(cycles):
        await RisingEdge(clock)
    await FallingEdge(clock)
    die.write(port, 0)


@cocotb.test()
async def retrain_request_refused_outside_active(dut):
    """A CTRL retrain request outside ACTIVE is refused with one ev_retrain_drop pulse per
    request cycle. One in ACTIVE starts a retrain and is not counted."""
    pair = Pair(dut, seed=15)
    await pair.start(limit=TRAIN_LIMIT + 4 * REPAIR_LIMIT)
    a, b = pair.a, pair.b

    # One request in SBINIT, one in LANETEST and a level held for three cycles
    for state in (STATE_SBINIT, STATE_LANETEST):
        await pair.until(lambda: a.status.get("state") == state, TRAIN_LIMIT, f"state {state}")
        await pulse(pair, a, "cfg_retrain_req")
    await pulse(pair, a, "cfg_retrain_req", cycles=3)
    await pair.cycles(3)
    assert a.status["state"] == STATE_LANETEST
    assert a.counts["ev_retrain_drop"] == 5
    assert a.counts["ev_retrain"] == 0

    await train(pair)
    assert a.counts["ev_retrain_drop"] == 5

    # In ACTIVE the request is taken, and a second one during the retrain is refused
    await pulse(pair, a, "cfg_retrain_req")
    await pair.until(lambda: a.status["retrain"] == 1, 20, "retrain start")
    await pulse(pair, a, "cfg_retrain_req")
    await pair.cycles(3)
    assert a.counts["ev_retrain"] == 1 and a.counts["ev_retrain_drop"] == 6
    await pair.until(pair.both_active, 2 * REPAIR_LIMIT, "ACTIVE after retrain")
    for d in (a, b):
        assert d.counts["ev_retrain"] == 1 and d.counts["flush"] == 0
    assert b.counts["ev_retrain_drop"] == 0


@cocotb.test()
async def waiting_reply_dropped_with_training_store(dut):
    """A training reply that waits for the line when the die enters SBINIT is dropped with
    the store. Die B fails training and, near the end of its back-off, answers a repeated test
    request from its store while its own register request holds the line."""
    rng = random.Random(16)
    ab = lm.Direction(rng, dead=set(range(11)))
    pair = Pair(dut, seed=16, ab=ab)
    await pair.start(limit=5 * TRAIN_LIMIT)
    a, b = pair.a, pair.b
    regs_a = Registers(a, pair)
    cocotb.start_soon(regs_a.run())

    await pair.until(lambda: b.status.get("failed") == 1, TRAIN_LIMIT, "training failure")
    failed_at = pair.cycle
    tests = [m for m in (sb.decode(f) for _, f in pair.wire_ab.frames)
             if m is not None and sb.msg_type(m) == sb.TYPE_LT_REQ]
    assert tests, "no test request seen from A"

    # SBINIT follows the back-off of 1,024 bit times and 16 cycles of RESET
    sbinit_at = failed_at + 1024 * pair.bit_time + 17
    await pair.cycles(sbinit_at - 420 - pair.cycle)
    pair.wire_ab.inject(tests[-1])
    await pair.cycles(sbinit_at - 200 - pair.cycle)
    b.write("rg_rw_req_write", 0)
    b.write("rg_rw_req_addr", 0x090)
    b.write("rg_rw_req_valid", 1)
    await RisingEdge(dut.clk_b)
    await FallingEdge(dut.clk_b)
    b.write("rg_rw_req_valid", 0)
    await pair.until(lambda: b.status["state"] == STATE_SBINIT, 1000, "SBINIT on B")
    entered = pair.cycle
    await pair.cycles(2 * sb.FRAME_BITS * pair.bit_time)

    # The test request arrived while the register request held B's line, before SBINIT
    injected_at = pair.wire_ab.injected[-1][0]
    arrived = injected_at + sb.FRAME_BITS * pair.bit_time
    held = [start for start, f in pair.wire_ba.frames
            if sb.decode(f) is not None and sb.msg_type(sb.decode(f)) == sb.TYPE_RW_REQ]
    assert held and held[-1] < arrived < entered < held[-1] + sb.FRAME_BITS * pair.bit_time, \
        (held, arrived, entered)

    late = [sb.msg_type(sb.decode(f)) for start, f in pair.wire_ba.frames
            if start >= entered and sb.decode(f) is not None]
    assert sb.TYPE_LT_RSP not in late, f"test reply sent after SBINIT: {late}"
    ab.dead.clear()
    await train(pair, limit=3 * TRAIN_LIMIT)



@cocotb.test()
async def sbinit_reply_dropped_behind_error_message(dut):
    """An SBINIT request that reaches a die in FAILED while its error message still waits for
    the line finds the reply slot taken, and its reply is dropped. Die B fails training on a
    test request that A never answers, with its own register request holding the line."""
    pair = Pair(dut, seed=17)
    await pair.start(limit=4 * TRAIN_LIMIT)
    a, b = pair.a, pair.b
    regs_a = Registers(a, pair)
    cocotb.start_soon(regs_a.run())
    bit = pair.bit_time

    await pair.until(lambda: b.status.get("state") == STATE_LANETEST, TRAIN_LIMIT, "LANETEST on B")
    pair.wire_ab.drop_all = True

    def tests_sent():
        return [start for start, f in pair.wire_ba.frames
                if sb.decode(f) is not None and sb.msg_type(sb.decode(f)) == sb.TYPE_LT_REQ]

    await pair.until(lambda: len(tests_sent()) == 8, 12 * (sb.FRAME_BITS + 256) * bit, "eighth test request")
    failed_at = tests_sent()[-1] + (sb.FRAME_BITS + 256) * bit + 1

    # The SBINIT request arrives about 100 cycles after the failure, the register request
    # starts 50 cycles before it
    await pair.cycles(failed_at - 196 - pair.cycle)
    errors = b.counts["ev_sb_err"]
    pair.wire_ab.inject(sb.TYPE_SBINIT_REQ << 60 | 1 << 48, at_once=True)
    await pair.cycles(failed_at - 50 - pair.cycle)
    b.write("rg_rw_req_write", 0)
    b.write("rg_rw_req_addr", 0x090)
    b.write("rg_rw_req_valid", 1)
    await RisingEdge(dut.clk_b)
    await FallingEdge(dut.clk_b)
    b.write("rg_rw_req_valid", 0)
    await pair.until(lambda: b.status["state"] == STATE_FAILED, 1000, "FAILED on B")
    entered = pair.cycle
    await pair.cycles(3 * sb.FRAME_BITS * bit)

    arrived = pair.wire_ab.injected[-1][0] + sb.FRAME_BITS * bit
    later = [(start, sb.msg_type(sb.decode(f))) for start, f in pair.wire_ba.frames
             if start >= entered - sb.FRAME_BITS * bit and sb.decode(f) is not None]
    held = [start for start, kind in later if kind == sb.TYPE_RW_REQ]
    assert held and held[0] < entered < arrived < held[0] + sb.FRAME_BITS * bit, (later, entered, arrived)
    kinds = [kind for _, kind in later]
    assert sb.TYPE_ERROR in kinds, kinds
    assert sb.TYPE_SBINIT_RSP not in kinds, f"SBINIT reply sent although the slot was taken: {kinds}"
    assert b.counts["ev_sb_err"] == errors, "the SBINIT request did not arrive intact"

    # With the slot free, the next SBINIT request in FAILED is answered
    pair.wire_ab.inject(sb.TYPE_SBINIT_REQ << 60 | 1 << 48, at_once=True)
    await pair.cycles(3 * sb.FRAME_BITS * bit)
    assert b.status["state"] == STATE_FAILED
    answered = [sb.msg_type(sb.decode(f)) for start, f in pair.wire_ba.frames
                if start > arrived and sb.decode(f) is not None]
    assert sb.TYPE_SBINIT_RSP in answered, answered


FULL_TRAINING = [STATE_RESET, STATE_SBINIT, STATE_LANETEST, STATE_MAP, STATE_DESKEW, STATE_ACTIVE]


async def pulse_together(pair, die, ports):
    """Raise several request inputs of one die for the same single cycle."""
    clock = pair.dut.clk if die is pair.a else pair.dut.clk_b
    for port in ports:
        die.write(port, 1)
    await RisingEdge(clock)
    await FallingEdge(clock)
    for port in ports:
        die.write(port, 0)


async def response_error_in_flight(pair, die, ports=("as_rsp_err",), drops=0, link_fail=0):
    """Pulse ``as_rsp_err`` (or the given inputs together) on a die whose flit layer is up and
    follow both dies through a full training. Returns the cycles from the pulse to both dies
    in ACTIVE."""
    other = pair.b if die is pair.a else pair.a
    marks = {d.name: (len(d.states), dict(d.counts)) for d in (pair.a, pair.b)}
    start = pair.cycle
    await pulse_together(pair, die, ports)
    await pair.until(lambda: die.counts["flush"] > marks[die.name][1]["flush"], 3, "flush")
    assert die.status["state"] == STATE_RESET and die.status["link_up"] == 0
    await pair.until(lambda: other.counts["flush"] > marks[other.name][1]["flush"], 2000,
                     "flush on the far die")
    assert other.status["state"] == STATE_RESET
    pair.dut._log.info("far die flushed %d cycles after the pulse", pair.cycle - start)
    await train(pair)
    taken = pair.cycle - start
    for d in (pair.a, pair.b):
        first, counts = marks[d.name]
        visited = [s for _, s in d.states[first:]]
        assert visited == FULL_TRAINING, (d.name, visited)
        for name, step in (("flush", 1), ("link_init", 1), ("ev_retrain", 0),
                           ("ev_train_fail", 0), ("ev_repair", 0),
                           ("ev_retrain_drop", drops if d is die else 0),
                           ("ev_link_fail", link_fail if d is die else 0)):
            assert d.counts[name] == counts[name] + step, (d.name, name)
    pair.check_active_maps(list(range(16)), list(range(16)))
    return taken


@cocotb.test()
async def response_error_takes_link_down(dut):
    """``as_rsp_err`` in ACTIVE or RETRAIN sends the die to RESET with ``ls_flush``, its SBINIT
    request takes the far die down as well, and both train again from SBINIT. A pulse in RESET
    or in training changes nothing."""
    pair = Pair(dut, seed=18)
    await pair.start(limit=4 * TRAIN_LIMIT)
    a, b = pair.a, pair.b

    # Ignored while the link is not up
    for state in (STATE_RESET, STATE_SBINIT, STATE_LANETEST, STATE_MAP, STATE_DESKEW):
        await pair.until(lambda: a.status.get("state") == state, TRAIN_LIMIT, f"state {state}")
        await pulse(pair, a, "as_rsp_err")
    await train(pair)
    for d in (a, b):
        assert [s for _, s in d.states] == FULL_TRAINING, (d.name, d.states)
        assert d.counts["flush"] == 0 and d.counts["link_init"] == 1

    # In ACTIVE
    taken = await response_error_in_flight(pair, a)
    pair.dut._log.info("ACTIVE: pulse to both dies in ACTIVE in %d cycles", taken)

    # In RETRAIN, on the die that follows a retrain of the far die
    await pulse(pair, b, "cfg_retrain_req")
    await pair.until(lambda: a.status["retrain"] == 1, 2 * REPAIR_LIMIT, "retrain on A")
    taken = await response_error_in_flight(pair, a)
    pair.dut._log.info("RETRAIN: pulse to both dies in ACTIVE in %d cycles", taken)
    for d in (a, b):
        assert d.counts["ev_retrain"] == 1 and d.counts["link_init"] == 3


@cocotb.test()
async def response_error_ignored_in_failed(dut):
    """``as_rsp_err`` in FAILED neither ends the back-off nor pulses ``ls_flush``."""
    rng = random.Random(19)
    ab = lm.Direction(rng, dead=set(range(11)))
    pair = Pair(dut, seed=19, ab=ab)
    await pair.start(limit=5 * TRAIN_LIMIT)
    b = pair.b
    await pair.until(lambda: b.status.get("failed") == 1, TRAIN_LIMIT, "training failure")
    entered = len(b.states)
    await pair.cycles(10)
    await pulse(pair, b, "as_rsp_err")
    await pair.cycles(10)
    assert b.status["state"] == STATE_FAILED and len(b.states) == entered
    assert b.counts["flush"] == 0 and b.counts["ev_train_fail"] == 1
    ab.dead.clear()
    await train(pair, limit=3 * TRAIN_LIMIT)
    assert b.counts["flush"] == 0 and b.counts["link_init"] == 1


@cocotb.test()
async def no_progress_takes_link_down(dut):
    """With ``rp_no_progress`` high, a retrain cause in ACTIVE other than a lane failure takes
    the link down as ``as_rsp_err`` does, with one ``ev_link_fail``. The level alone, and the
    level with requests in RESET and training, change nothing. A far die's map request is a
    cause too, and a lane failure still repairs the link."""
    pair = Pair(dut, seed=20)
    await pair.start(limit=8 * TRAIN_LIMIT)
    a, b = pair.a, pair.b
    a.write("rp_no_progress", 1)

    for state in (STATE_RESET, STATE_SBINIT, STATE_LANETEST, STATE_MAP, STATE_DESKEW):
        await pair.until(lambda: a.status.get("state") == state, TRAIN_LIMIT, f"state {state}")
        await pulse(pair, a, "rp_retrain_req")
    await train(pair)
    await pair.cycles(50)
    for d in (a, b):
        assert [s for _, s in d.states] == FULL_TRAINING, (d.name, d.states)
        assert d.counts["flush"] == 0 and d.counts["ev_link_fail"] == 0

    # Replay-limit request, software request, and both with as_rsp_err
    taken = await response_error_in_flight(pair, a, ("rp_retrain_req",), link_fail=1)
    dut._log.info("rp_retrain_req at no progress: both dies in ACTIVE in %d cycles", taken)
    await response_error_in_flight(pair, a, ("cfg_retrain_req",), drops=1, link_fail=1)
    await response_error_in_flight(pair, a, ("rp_retrain_req", "as_rsp_err"), link_fail=1)

    # A far die's map request
    marks = {d.name: (len(d.states), dict(d.counts)) for d in (a, b)}
    await pulse(pair, b, "cfg_retrain_req")
    await pair.until(lambda: a.counts["flush"] > marks["a"][1]["flush"], 2 * REPAIR_LIMIT,
                     "flush on A")
    assert a.status["state"] == STATE_RESET
    await pair.until(lambda: b.counts["flush"] > marks["b"][1]["flush"], 2000, "flush on B")
    await train(pair)
    assert [s for _, s in a.states[marks["a"][0]:]] == FULL_TRAINING, a.states
    assert [s for _, s in b.states[marks["b"][0]:]] == [STATE_RETRAIN] + FULL_TRAINING, b.states
    assert a.counts["ev_link_fail"] == marks["a"][1]["ev_link_fail"] + 1
    assert a.counts["ev_retrain"] == marks["a"][1]["ev_retrain"]
    assert b.counts["ev_retrain"] == marks["b"][1]["ev_retrain"] + 1
    assert b.counts["ev_link_fail"] == 0

    # A lane failure repairs as before
    marks = {d.name: dict(d.counts) for d in (a, b)}
    await fail_lane(pair, pair.ba, 5, a)
    for d in (a, b):
        assert d.counts["flush"] == marks[d.name]["flush"], d.name
        assert d.counts["ev_retrain"] == marks[d.name]["ev_retrain"] + 1, d.name
    assert a.counts["ev_link_fail"] == marks["a"]["ev_link_fail"]

    # Without the level the same request retrains
    a.write("rp_no_progress", 0)
    await pulse(pair, a, "rp_retrain_req")
    await pair.until(lambda: a.status["retrain"] == 1, 20, "retrain on A")
    await pair.until(pair.both_active, 2 * REPAIR_LIMIT, "ACTIVE after retrain")
    assert a.counts["flush"] == marks["a"]["flush"]


@cocotb.test()
async def no_progress_ignored_in_failed(dut):
    """In FAILED the level with a replay or software request neither ends the back-off nor
    pulses ``ls_flush`` or ``ev_link_fail``."""
    rng = random.Random(21)
    ab = lm.Direction(rng, dead=set(range(11)))
    pair = Pair(dut, seed=21, ab=ab)
    await pair.start(limit=5 * TRAIN_LIMIT)
    b = pair.b
    await pair.until(lambda: b.status.get("failed") == 1, TRAIN_LIMIT, "training failure")
    entered = len(b.states)
    b.write("rp_no_progress", 1)
    await pair.cycles(10)
    await pulse(pair, b, "rp_retrain_req")
    await pulse(pair, b, "cfg_retrain_req")
    await pair.cycles(10)
    assert b.status["state"] == STATE_FAILED and len(b.states) == entered
    assert b.counts["flush"] == 0 and b.counts["ev_link_fail"] == 0
    assert b.counts["ev_retrain_drop"] == 1
    b.write("rp_no_progress", 0)
    ab.dead.clear()
    await train(pair, limit=3 * TRAIN_LIMIT)
    assert b.counts["flush"] == 0 and b.counts["link_init"] == 1


def test_link_events():
    abd_runner.run(
        toplevel="tb_link_pair",
        test_module="test_link_events",
        filelists=["abd_link.f"],
        test_dir=HERE,
        build_name="link_pair_events",
        timescale=("1ns", "1fs"),
        extra_sources=CHECKERS + [os.path.join(HERE, "tb_link_pair.v")],
    )
