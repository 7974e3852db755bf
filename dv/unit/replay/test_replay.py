"""Replay and rxcheck, two dies back to back through a lossy link."""
import os

import cocotb
from cocotb.clock import Clock

import abd_runner
from replay_env import Env, Rule, KIND_NULL, KIND_SEQ, ST_MY_NAK

HERE = os.path.dirname(__file__)
CHECKERS = os.path.join(HERE, "..", "..", "..", "rtl", "checkers")


async def setup(dut, seed, watchdog, **kwargs):
    cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())
    env = Env(dut, seed, **kwargs)
    await env.start(watchdog)
    return env


def first_send(index):
    return lambda info: info["index"] == index and info["count"] == 1


def no_retrain(env):
    for side in (env.a, env.b):
        assert side.counts["retrain"] == 0, f"{side.name}: retrain requested"


@cocotb.test()
async def clean_traffic(dut):
    """Both directions loaded, time and deterministic flits, PHY gaps; no replay at all."""
    env = await setup(dut, 1, 6000)
    env.a.ready_fn = lambda c: (c * 7919) % 97 != 0
    await env.step(1500)
    await env.drain()
    for side in (env.a, env.b):
        assert side.counts["replay"] == 0 and side.counts["nak"] == 0
        assert side.counts["crc_err"] == 0
    assert len(env.a.sent) > 200 and len(env.b.sent) > 200
    assert env.time_delivered > 10
    no_retrain(env)


@cocotb.test()
async def eight_lane_pacing(dut):
    """Lane takes a beat every other cycle, as at 8 lanes, with CRC errors both ways."""
    env = await setup(dut, 2, 9000, timeout=400)
    for side in (env.a, env.b):
        side.ready_fn = lambda c: c % 2 == 0
    env.a2b.rules.append(Rule(lambda i: i["kind"] == KIND_SEQ and i["cycle"] % 300 < 4, 5))
    env.b2a.rules.append(Rule(lambda i: i["cycle"] % 450 < 4, 5))
    await env.step(2500)
    await env.drain()
    no_retrain(env)


@cocotb.test()
async def single_errors(dut):
    """Isolated CRC errors on first sends: exactly one replay each, no timeout, no retrain."""
    env = await setup(dut, 3, 8000)
    for index in (20, 90, 160, 230):
        env.a2b.rules.append(Rule(first_send(index)))
    for index in (50, 140):
        env.b2a.rules.append(Rule(first_send(index), half=1))
    await env.step(2500)
    await env.drain()
    assert env.a2b.corrupted == 4 and env.b2a.corrupted == 2
    assert env.a.counts["replay"] == 4, env.a.counts
    assert env.b.counts["replay"] == 2, env.b.counts
    assert env.b.counts["nak"] == 4 and env.a.counts["nak"] == 2
    assert env.b.counts["crc_err"] == 4 and env.a.counts["crc_err"] == 2
    for side in (env.a, env.b):
        assert side.counts["timeout"] == 0
    no_retrain(env)


@cocotb.test()
async def burst_errors(dut):
    """Bursts of consecutive bad flits: one replay per burst."""
    env = await setup(dut, 4, 8000)
    for start in (40, 150):
        env.a2b.rules.append(Rule(first_send(start)))
        env.a2b.rules.append(Rule(
            lambda i, s=start: i["index"] is not None and s < i["index"] <= s + 3
            and i["count"] == 1, 3))
    await env.step(1500)
    await env.drain()
    assert env.a2b.corrupted == 8
    assert env.a.counts["replay"] == 2, env.a.counts
    assert env.b.counts["nak"] == 2
    for side in (env.a, env.b):
        assert side.counts["timeout"] == 0
    no_retrain(env)


@cocotb.test()
async def lost_acks_timeout(dut):
    """Every flit back to A is lost for a while: A times out and replays, B drops the copies."""
    env = await setup(dut, 5, 8000)
    env.a.rate = 0.2
    env.b2a.rules.append(Rule(lambda i: 250 <= i["cycle"] < 650, 10**6, half=0))
    await env.step(1200)
    await env.drain()
    assert env.a.counts["timeout"] >= 1, env.a.counts
    assert env.a.counts["replay"] == env.a.counts["timeout"]
    assert env.b.counts["nak"] == 0 and env.b.counts["crc_err"] == 0
    no_retrain(env)


@cocotb.test()
async def lost_naks(dut):
    """The nak never reaches A, so the replay timer resends the flit, once."""
    env = await setup(dut, 6, 8000)
    env.a2b.rules.append(Rule(first_send(60)))
    env.b2a.rules.append(Rule(lambda i: i["nak"] == 1, 10**6, half=0))
    await env.step(1200)
    await env.drain()
    assert env.b.counts["nak"] == 1
    assert env.a.counts["replay"] == 1 and env.a.counts["timeout"] == 1, env.a.counts
    no_retrain(env)


@cocotb.test()
async def nak_during_retrain(dut):
    """A receives B's nak while both are in RETRAIN; one replay when ACTIVE returns."""
    env = await setup(dut, 7, 8000)
    env.a2b.rules.append(Rule(first_send(80)))
    for _ in range(2000):
        await env.step()
        if (env.b.status >> ST_MY_NAK) & 1:
            break
    await env.step(5)
    start = env.cycle
    await env.retrain(120)
    arrived = [c for c, _, _ in env.b2a.nak_arrivals if c >= start]
    assert arrived and arrived[0] < start + 120, "nak did not arrive during the retrain"
    await env.step(400)
    await env.drain()
    assert env.a.counts["replay"] == 1, env.a.counts
    assert env.a.counts["timeout"] == 0
    no_retrain(env)


@cocotb.test()
async def replay_fails_again(dut):
    """The replayed flit is hit too: B names it again with a new nak id, a second replay."""
    env = await setup(dut, 8, 8000)
    env.a.rate = 0.9
    env.a2b.rules.append(Rule(lambda i: i["index"] == 70 and i["count"] <= 2, 2))
    await env.step(1000)
    await env.drain()
    assert env.b.counts["nak"] == 2
    assert env.a.counts["replay"] == 2 and env.a.counts["timeout"] == 0, env.a.counts
    no_retrain(env)


@cocotb.test()
async def replay_fails_again_idle(dut):
    """Same, with nothing sent after the flit: the timer gives the second replay."""
    env = await setup(dut, 9, 8000)
    env.a.rate = 0.9
    env.a2b.rules.append(Rule(lambda i: i["index"] == 40 and i["count"] <= 2, 2))
    for _ in range(2000):
        await env.step()
        if len(env.a.sent) > 40:
            env.a.generate = False
            break
    await env.step(800)
    await env.drain()
    assert env.a.counts["replay"] == 2 and env.a.counts["timeout"] == 1, env.a.counts
    no_retrain(env)


@cocotb.test()
async def seq_wrap_replay(dut):
    """Replays that cross the wrap of the sequence number, both directions."""
    env = await setup(dut, 10, 12000)
    env.a.rate = env.b.rate = 1.0
    for index in (250, 510):
        env.a2b.rules.append(Rule(first_send(index)))
    env.b2a.rules.append(Rule(first_send(252)))
    for _ in range(6000):
        await env.step()
        if len(env.a.sent) > 530 and len(env.b.sent) > 280:
            break
    await env.drain()
    assert env.a2b.corrupted == 2 and env.b2a.corrupted == 1
    assert env.a.counts["replay"] == 2 and env.b.counts["replay"] == 1
    assert env.a2b.transmissions[255] == 2 and env.a2b.transmissions[256] == 2
    no_retrain(env)


@cocotb.test()
async def ram_full(dut):
    """Acks stop while A sends at full rate: the replay RAM fills and rp_full holds the packer."""
    env = await setup(dut, 11, 8000, timeout=600)
    env.a.rate = 1.0
    env.b2a.rules.append(Rule(lambda i: 200 <= i["cycle"] < 450, 10**6, half=0))
    await env.step(900)
    await env.drain()
    assert env.a.full_seen > 50, env.a.full_seen
    no_retrain(env)


@cocotb.test()
async def flush_and_reset(dut):
    """Link flush and then a reset in mid-traffic; each new session starts at sequence 0."""
    env = await setup(dut, 12, 9000)
    env.a2b.rules.append(Rule(lambda i: i["count"] == 1 and i["cycle"] % 200 < 3, 10**6))
    await env.step(500)
    await env.flush()
    await env.step(500)
    await env.drain()
    await env.step(300)
    await env.reset()
    await env.link_init()
    await env.step(500)
    await env.drain()
    no_retrain(env)


@cocotb.test()
async def late_bit(dut):
    """A replay after the deadline carries the late bit; the first send did not."""
    env = await setup(dut, 13, 9000)
    env.a.force_det = True
    env.a.det_slack_cycles = 24
    env.a.rate = 0.3
    hit = (30, 120, 300, 420)
    for index in hit:
        env.a2b.rules.append(Rule(first_send(index)))
    await env.step(2200)
    await env.drain()
    late = {index: value for name, index, value in env.det_delivered if name == "b"}
    for index in hit:
        assert late[index] == 1, f"flit {index} replayed after its deadline without late"
        assert env.a2b.late_bits[index] == {0, 1}
    assert sum(1 for v in late.values() if v == 0) > 100
    no_retrain(env)


@cocotb.test()
async def retrain_request(dut):
    """Replays without progress past the limit ask for a retrain, once; traffic then resumes."""
    env = await setup(dut, 14, 9000, timeout=100, limit=3)
    env.a2b.rules.append(Rule(lambda i: i["cycle"] >= 300 and not env.a.counts["retrain"],
                              10**6))
    asked = None
    for _ in range(1200):
        await env.step()
        if env.a.counts["retrain"] and asked is None:
            asked = env.cycle
            await env.retrain(60)
    assert asked is not None and env.a.counts["retrain"] == 1, env.a.counts
    await env.drain()


@cocotb.test()
async def budgets(dut):
    """Bad CRC to nak on the wire, and nak in to first replayed beat, at 16 lanes."""
    env = await setup(dut, 15, 8000)
    env.a.rate = 1.0
    # One gap on B moves its flits by a beat against A's, so both phases are measured
    env.b.ready_fn = lambda c: c != 330
    hit = (40, 120, 260, 340)
    for index in hit:
        env.a2b.rules.append(Rule(first_send(index), half=1))
    await env.step(1200)
    await env.drain()
    nak_out, replay_start = [], []
    for index in hit:
        bad = [c for c, first in env.a2b.bad_arrivals if not first]
        bad_cycle = min(c for c in bad if c >= env.a2b.first_sent[index])
        sent = min(c for c, _, _ in env.b2a.nak_out if c >= bad_cycle)
        nak_out.append(sent - bad_cycle)
        arrive = min(c for c, _, _ in env.b2a.nak_arrivals if c >= sent)
        replay_start.append(env.a2b.resent[index] - arrive)
    dut._log.info("bad CRC beat to nak leaving, cycles: %s", nak_out)
    dut._log.info("nak arriving to first replayed beat, cycles: %s", replay_start)
    assert max(nak_out) <= 6 and max(replay_start) <= 6
    no_retrain(env)


@cocotb.test()
async def null_error_then_loss(dut):
    """A bad null flit leaves a nak out, so losing the next sequenced flit costs a timeout."""
    env = await setup(dut, 18, 8000)
    await env.step(300)
    env.a.generate = False
    await env.step(100)
    env.a2b.rules.append(Rule(lambda i: i["kind"] == KIND_NULL))
    await env.step(60)
    assert env.a2b.corrupted == 1 and (env.b.status >> ST_MY_NAK) & 1
    env.a2b.rules.append(Rule(first_send(len(env.a.sent))))
    env.a.generate = True
    await env.step(600)
    await env.drain()
    assert env.a2b.corrupted == 2
    assert env.a.counts["replay"] == 1 and env.a.counts["timeout"] == 1, env.a.counts
    no_retrain(env)


@cocotb.test()
async def retrain_with_lane_stalls(dut):
    """Short retrains that start while the lane holds a beat; owed second beats still go out."""
    env = await setup(dut, 17, 9000)
    rng = env.rng
    for side in (env.a, env.b):
        side.ready_fn = lambda c: rng.random() > 0.3
    for _ in range(10):
        await env.step(rng.randint(100, 250))
        await env.retrain(rng.randint(5, 60))
    await env.drain()
    no_retrain(env)


@cocotb.test()
async def random_soak(dut):
    """Random errors both ways, PHY gaps, 8-lane pacing for a while and two retrains."""
    env = await setup(dut, 16, 30000, timeout=300)
    rng = env.rng
    env.a.ready_fn = lambda c: rng.random() > 0.05
    env.b.ready_fn = lambda c: rng.random() > 0.05 if c < 6000 else c % 2 == 0
    env.a2b.rules.append(Rule(lambda i: rng.random() < 0.02, 10**6))
    env.b2a.rules.append(Rule(lambda i: rng.random() < 0.02, 10**6))
    await env.step(4000)
    await env.retrain(80)
    await env.step(4000)
    await env.retrain(200)
    await env.step(4000)
    await env.drain()
    assert env.a2b.corrupted > 20 and env.b2a.corrupted > 20
    no_retrain(env)


def test_replay():
    abd_runner.run(
        toplevel="abd_replay_tb",
        test_module="test_replay",
        filelists=["abd_replay.f"],
        test_dir=HERE,
        build_name="replay_pair",
        extra_sources=[os.path.join(CHECKERS, "abd_replay_chk.sv"),
                       os.path.join(CHECKERS, "abd_rxcheck_chk.sv"),
                       os.path.join(CHECKERS, "abd_replay_prop_chk.sv"),
                       os.path.join(CHECKERS, "abd_rxcheck_prop_chk.sv"),
                       os.path.join(HERE, "abd_replay_side.v"),
                       os.path.join(HERE, "abd_replay_tb.v")],
    )
