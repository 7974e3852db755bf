"""Replay and rxcheck, two dies back to back through a lossy link."""
import os

import cocotb
from cocotb.clock import Clock

import abd_runner
from replay_env import Env, LaneGrid, Rule, KIND_NULL, KIND_SEQ, ST_MY_NAK, ST_NO_PROGRESS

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
        assert side.counts["stuck_request"] == 0, f"{side.name}: link taken down"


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
async def retrain_restarts_count(dut):
    """A retrain for another cause restarts the count of replays without progress, so the
    return from it never asks for a second retrain."""
    env = await setup(dut, 15, 9000, timeout=100, limit=3)
    damage = {"on": False}
    env.a2b.rules.append(Rule(lambda i: damage["on"], 10**6))
    for _ in range(300):
        await env.step()
    damage["on"] = True
    for _ in range(2000):
        await env.step()
        if env.a.counts["replay"] >= 3:
            break
    assert env.a.counts["replay"] == 3 and env.a.counts["retrain"] == 0, env.a.counts
    await env.retrain(60)
    damage["on"] = False
    await env.step(600)
    no_retrain(env)
    await env.drain()


def stuck(side):
    return (side.status >> ST_NO_PROGRESS) & 1


def peek(env, name):
    return int(getattr(env.dut.u_a.u_replay, name).value)


async def retrain_rounds(env, requests, extra=None):
    """Answer every retrain request of A with a retrain of both dies, as the link unit does,
    until A has made ``requests`` requests or makes one with ``rp_no_progress`` high, on which
    the link unit would take the link down. ``extra`` maps a request number to a coroutine run
    after the retrain that answers it. Returns A's replay count at each request and the level of
    ``rp_no_progress`` after each retrain."""
    at, levels = [], []
    downs = env.a.counts["stuck_request"]
    seen = env.a.counts["retrain"]
    for _ in range(20000):
        await env.step()
        if env.a.counts["retrain"] == seen:
            continue
        seen = env.a.counts["retrain"]
        at.append(env.a.counts["replay"])
        if env.a.counts["stuck_request"] > downs or len(at) == requests:
            break
        await env.retrain(60)
        levels.append(stuck(env.a))
        if extra and len(at) in extra:
            await extra[len(at)]()
    assert len(at) == requests, f"{len(at)} requests, replays at {at}, {env.a.counts}"
    return at, levels


async def outside_retrain(env, gap=30):
    await env.step(gap)
    await env.retrain(60)
    return stuck(env.a)


def damaged(env):
    damage = {"on": False}
    env.a2b.rules.append(Rule(lambda i: damage["on"], 10**7))
    return damage


@cocotb.test()
async def retrain_limit_no_progress(dut):
    """A fault that no retrain cures, one way: three replay-limit retrains, rp_no_progress rises
    with the third, and the fourth request comes with it high, where the link unit takes the
    link down. Each round after a retrain is the return replay and three more. The flush clears
    the level and the fault costs the same again on the new link. B, whose flits get through,
    never reaches the level."""
    env = await setup(dut, 30, 30000, timeout=100, limit=3)
    damage = damaged(env)
    await env.step(300)
    damage["on"] = True
    at, levels = await retrain_rounds(env, 4)
    dut._log.info("replays of A at each request: %s, level after each retrain %s", at, levels)
    assert env.a.counts["retrain"] == 4 and env.a.counts["stuck_request"] == 1, env.a.counts
    assert levels == [0, 0, 1], levels
    rounds = [b - a for a, b in zip(at, at[1:])]
    assert at[0] >= 4 and rounds == [4, 4, 4], f"replays at each request {at}"
    assert env.b.counts["retrain"] == 0 and not stuck(env.b)

    # Link lost and trained again, the fault still there
    await env.flush()
    await env.step(2)
    assert not stuck(env.a) and peek(env, "retrain_count_reg") == 0
    at, levels = await retrain_rounds(env, 4)
    assert levels == [0, 0, 1] and env.a.counts["stuck_request"] == 2, (levels, env.a.counts)
    damage["on"] = False
    await env.flush()
    await env.step(300)
    await env.drain()


@cocotb.test()
async def retrain_count_any_cause(dut):
    """Every entry into RETRAIN with flits outstanding counts, whatever its cause, so retrains
    from outside that come too often for the replay limit still raise rp_no_progress after
    three. Entries with nothing outstanding count nothing, and an ack that moves A clears the
    count and the level."""
    env = await setup(dut, 31, 20000, timeout=100, limit=3)
    damage = damaged(env)
    await env.step(300)
    env.a.generate = env.b.generate = False
    await env.step(200)
    for _ in range(4):
        assert await outside_retrain(env) == 0
    assert peek(env, "retrain_count_reg") == 0, "a retrain with nothing outstanding counted"
    env.a.generate = env.b.generate = True

    damage["on"] = True
    await env.step(50)
    levels = [await outside_retrain(env, 150) for _ in range(5)]
    assert levels == [0, 0, 1, 1, 1], levels
    assert peek(env, "retrain_count_reg") == 5
    assert env.a.counts["retrain"] == 0, "the replay limit was reached between retrains"

    # Progress clears the count and the level
    damage["on"] = False
    for _ in range(400):
        await env.step()
        if not stuck(env.a):
            break
    assert not stuck(env.a) and peek(env, "retrain_count_reg") == 0
    await env.drain()
    no_retrain(env)


@cocotb.test()
async def retrain_count_cleared(dut):
    """ls_link_init alone and ls_flush alone each clear the count of retrains without progress
    and drop rp_no_progress."""
    env = await setup(dut, 32, 20000, timeout=100, limit=3)
    damage = damaged(env)
    await env.step(300)
    damage["on"] = True
    for _ in range(3):
        await outside_retrain(env, 100)
    assert stuck(env.a) and peek(env, "retrain_count_reg") == 3

    # ls_link_init without a flush, after the link has been down for a while
    env.a.generate = env.b.generate = False
    env.link_up = False
    env.set_all("ls_active", 0)
    for side in (env.a, env.b):
        side.drop_offer()
    await env.step(40)
    assert stuck(env.a)
    await env.link_init()
    env.a.generate = env.b.generate = True
    await env.step()
    assert not stuck(env.a) and peek(env, "retrain_count_reg") == 0, "ls_link_init kept it"

    for _ in range(3):
        await outside_retrain(env, 100)
    assert stuck(env.a) and peek(env, "retrain_count_reg") == 3

    # ls_flush alone
    env.link_up = False
    env.set_all("ls_active", 0)
    env.set_all("ls_flush", 1)
    for side in (env.a, env.b):
        side.drop_offer()
    await env.step()
    env.set_all("ls_flush", 0)
    await env.step()
    assert not stuck(env.a) and peek(env, "retrain_count_reg") == 0, "ls_flush kept it"
    for link in (env.a2b, env.b2a):
        link.queue.clear()
    await env.step(20)
    await env.link_init()
    damage["on"] = False
    await env.step(300)
    await env.drain()
    no_retrain(env)


@cocotb.test()
async def retrain_limit_values(dut):
    """The level is ``count >= cfg_retrain_limit`` with flits outstanding: at a limit of 0 it
    follows the outstanding flits alone, and a limit written below the count raises it at
    once."""
    env = await setup(dut, 33, 20000, timeout=100, limit=3, retrain_limit=0)
    highs = 0
    for _ in range(600):
        await env.step()
        level = peek(env, "stuck_reg")
        highs += level
        outstanding = peek(env, "wr_seq_reg") != peek(env, "ack_seq_reg")
        assert level == outstanding, f"cycle {env.cycle}: level against outstanding"
    assert highs > 50
    await env.drain()
    assert not stuck(env.a) and not stuck(env.b)

    damage = damaged(env)
    env.a.h["cfg_retrain_limit"].value = 3
    await env.step(2)
    damage["on"] = True
    await env.step(50)
    for _ in range(2):
        assert await outside_retrain(env, 100) == 0
    for limit, level in ((5, 0), (2, 1), (1, 1), (4, 0)):
        env.a.h["cfg_retrain_limit"].value = limit
        await env.step(2)
        assert stuck(env.a) == level, f"limit {limit} at a count of 2"
    damage["on"] = False
    env.a.h["cfg_retrain_limit"].value = 3
    await env.step(300)
    await env.drain()
    no_retrain(env)


@cocotb.test()
async def progress_in_replay_cycle(dut):
    """An ack that moves A arrives on the same flit as a new nak while the replay count and the
    retrain count are both at their limits. The replay it starts is the first since the move, so
    it asks for no retrain, and the retrain count and rp_no_progress are clear after it."""
    env = await setup(dut, 34, 30000, timeout=100, limit=3)
    state = {"on": False, "target": None, "moved": False}

    # With the replay count at the limit, the oldest flit gets through once
    def a2b(info):
        if not state["on"]:
            return False
        if (state["target"] is None and stuck(env.a) and info["index"] == env.b.delivered
                and info["count"] > 1 and peek(env, "no_progress_reg") == 3):
            state["target"] = info["index"]
            return False
        return True

    # B's flits that acknowledge it without a nak are lost, so the ack comes with the nak
    def b2a(info):
        return (state["target"] is not None and not state["moved"]
                and info["ack"] == (state["target"] + 1) % 256 and info["nak"] == 0)

    env.a2b.rules.append(Rule(a2b, 10**7))
    env.b2a.rules.append(Rule(b2a, 10**7, half=0))
    await env.step(300)
    state["on"] = True
    await env.step(50)
    for _ in range(3):
        await outside_retrain(env, 100)
    assert stuck(env.a) and peek(env, "retrain_count_reg") == 3

    for _ in range(2000):
        await env.step()
        if state["target"] is not None:
            break
    assert state["target"] is not None, "no flit let through"
    asked = env.a.counts["retrain"]
    replays = env.a.counts["replay"]
    for _ in range(400):
        await env.step()
        if peek(env, "ack_seq_reg") == (state["target"] + 1) % 256:
            break
    state["moved"] = True
    await env.step(3)
    assert env.a.counts["replay"] == replays + 1, env.a.counts
    assert env.a.counts["retrain"] == asked, "the replay of the progress cycle asked for a retrain"
    assert peek(env, "no_progress_reg") == 1 and peek(env, "retrain_count_reg") == 0
    assert not stuck(env.a)
    state["on"] = False
    await env.step(300)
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


async def nak_episodes(env, words, offsets, extras):
    """One replay per offset: a flit is lost, and a new flit is offered at a chosen cycle
    relative to the cycle the nak reaches the replay unit (two cycles after its first beat
    enters rxcheck). Returns (offset reached, restart, nak arrival) per episode, where restart
    counts from the nak's first beat at rxcheck to the replayed first beat taken by the lane."""
    rng = env.rng
    # Different marker periods on the two dies move the nak through every phase of A's slots
    env.a.ready_fn = LaneGrid(words, rng.randrange(words), period=20)
    env.b.ready_fn = LaneGrid(words, rng.randrange(words), period=28)
    env.a.rate = 0.7
    results = []
    for extra in extras:
        for off in offsets:
            env.a.generate = True
            await env.step(rng.randint(20, 40))
            target = len(env.a.sent) + 1
            env.a2b.rules.append(Rule(first_send(target), half=1))
            for _ in range(400):
                if len(env.a.sent) > target + extra:
                    break
                await env.step()
            env.a.generate = False
            naks = len(env.b2a.nak_out)
            for _ in range(200):
                if len(env.b2a.nak_out) > naks:
                    break
                await env.step()
            sent_at = env.b2a.nak_out[naks][0]
            arrival = sent_at + env.b2a.latency
            seen = arrival + 2
            new_index = len(env.a.sent) + (1 if env.a.offer is not None else 0)
            env.a.offer_at = {seen + off}
            for _ in range(600):
                await env.step()
                if env.cycle > seen + off and env.a.offer is None and env.settled():
                    break
            await env.drain()
            env.a.offer_at = set()
            handed = env.a.handed[new_index]
            restart = env.a2b.resent[target] - arrival
            after = [index for cycle, index in env.a2b.seq_log if cycle > seen]
            assert after[:new_index - target + 1] == list(range(target, new_index + 1)), (
                f"offset {off}: flits after the nak {after[:12]}, replay from {target}, "
                f"new flit {new_index}")
            grid = env.a.ready_fn
            marker = any(grid.position(c) is None
                         for c in range(arrival, env.a2b.resent[target]))
            results.append((handed - seen, restart, extra, marker))
            bad = min(c for c, first in env.a2b.bad_arrivals
                      if not first and c >= env.a2b.first_sent[target])
            env.nak_out_cycles.append(sent_at - bad)
            env.nak_out_marked.append(any(env.b.ready_fn.position(c) is None
                                          for c in range(bad, sent_at + 1)))
            if os.environ.get("REPLAY_DEBUG"):
                grid = env.a.ready_fn
                env.dut._log.info("episode off %d extra %d arrival %d seen %d resent %d "
                                  "positions %s log %s", off, extra, arrival, seen,
                                  env.a2b.resent[target],
                                  [grid.position(c) for c in range(seen - 4, seen + 8)],
                                  [(c, i) for c, i in env.a2b.seq_log if seen - 8 < c < seen + 12])
    return results


@cocotb.test()
async def nak_offsets_16(dut):
    """A nak at every cycle offset from a hand-over, 16 lanes: the new flit goes out in its
    turn within the replay, and the restart stays in budget."""
    env = await setup(dut, 20, 40000)
    env.nak_out_cycles = []
    env.nak_out_marked = []
    results = await nak_episodes(env, 2, range(-3, 5), (0, 3))
    nak_out = sorted({c + 1 for c in env.nak_out_cycles})
    dut._log.info("bad CRC to nak at the PHY, 16 lanes: %s cycles", nak_out)
    assert max(nak_out) <= 6
    dut._log.info("offset, restart, extra flits, marker: %s", results)
    reached = {off for off, _, extra, _ in results if extra == 0}
    assert reached >= set(range(-3, 5)), f"offsets reached {sorted(reached)}"
    # One more cycle from the lane transmit input to the PHY. An alignment marker word in the
    # way adds one.
    plain = sorted({restart + 1 for _, restart, _, marker in results if not marker})
    marked = sorted({restart + 1 for _, restart, _, marker in results if marker})
    dut._log.info("restart at the PHY, 16 lanes: %s cycles, %s with a marker", plain, marked)
    assert max(plain) <= 6 and max(marked, default=0) <= 7
    no_retrain(env)


@cocotb.test()
async def nak_offsets_8(dut):
    """The same at 8 lanes: order within the replay for every offset."""
    env = await setup(dut, 21, 60000)
    env.nak_out_cycles = []
    env.nak_out_marked = []
    results = await nak_episodes(env, 4, range(-3, 5), (0, 3))
    dut._log.info("bad CRC to nak at the PHY, 8 lanes: %s cycles",
                  sorted({c + 1 for c in env.nak_out_cycles}))
    dut._log.info("offset, restart, extra flits, marker: %s", results)
    reached = {off for off, _, extra, _ in results if extra == 0}
    assert reached >= set(range(-3, 5)), f"offsets reached {sorted(reached)}"
    no_retrain(env)


@cocotb.test()
async def restart_budget_8(dut):
    """Restart at 8 lanes against its own budget of 8 cycles at the PHY, 9 with a marker. Lane
    transmit starts a flit only every fourth cycle, so a replayed flit that is ready in the
    second cycle after the nak can wait up to three cycles for its slot, two more than at 16
    lanes."""
    env = await setup(dut, 22, 60000)
    env.nak_out_cycles = []
    env.nak_out_marked = []
    results = await nak_episodes(env, 4, range(-3, 5), (0, 3))
    # The nak waits for a flit slot as the restart does, and a marker word adds one
    naks = list(zip(env.nak_out_cycles, env.nak_out_marked))
    nak_plain = sorted({c + 1 for c, marker in naks if not marker})
    nak_marked = sorted({c + 1 for c, marker in naks if marker})
    dut._log.info("bad CRC to nak at the PHY, 8 lanes: %s cycles, %s with a marker", nak_plain,
                  nak_marked)
    assert max(nak_plain) <= 8, f"nak {max(nak_plain)} cycles after the bad beat"
    assert max(nak_marked, default=0) <= 9, f"nak {max(nak_marked)} cycles with a marker"
    plain = sorted({restart + 1 for _, restart, _, marker in results if not marker})
    marked = sorted({restart + 1 for _, restart, _, marker in results if marker})
    dut._log.info("restart at the PHY, 8 lanes: %s cycles, %s with a marker", plain, marked)
    assert max(plain) <= 8, f"restart {max(plain)} cycles at the PHY"
    assert max(marked, default=0) <= 9, f"restart {max(marked)} cycles at the PHY with a marker"
    no_retrain(env)


@cocotb.test()
async def full_ram_and_wrap(dut):
    """A nak while all 64 flits are outstanding, and a replay across the wrap of the sequence
    number, each within the restart budget at 16 lanes."""
    env = await setup(dut, 23, 20000, timeout=2000)
    env.a.ready_fn = LaneGrid(2, 1)
    env.b.ready_fn = LaneGrid(2, 0)
    env.a.rate = 1.0
    restarts = []

    def full():
        return (env.a.status >> 4) & 1

    # Acks stop, so the RAM fills, and the first flit sent while it is full is lost; the nak
    # for it (which gets through) arrives while all 64 are outstanding
    state = {"hold": False, "lost": None}

    def lose(info):
        if state["lost"] is None and info["count"] == 1 and full():
            state["lost"] = info["index"]
            return True
        return False

    env.b2a.rules.append(Rule(lambda i: state["hold"] and i["nak"] == 0, 10**6, half=0))
    env.a2b.rules.append(Rule(lose))
    await env.step(100)
    state["hold"] = True
    for _ in range(800):
        await env.step()
        if env.b2a.nak_arrivals:
            break
    arrival = env.b2a.nak_arrivals[0][0]
    assert state["lost"] is not None and env.a.full_seen > 0, "RAM never full"
    state["hold"] = False
    await env.drain()
    restarts.append(env.a2b.resent[state["lost"]] - arrival)

    # Sequence wrap: flits 255, 256 and 257 are lost on their first send, one replay
    for index in (255, 256, 257):
        env.a2b.rules.append(Rule(first_send(index)))
    env.a.generate = True
    naks = len(env.b2a.nak_arrivals)
    for _ in range(4000):
        await env.step()
        if len(env.a.sent) > 300:
            break
    await env.drain()
    for index in (255, 256, 257):
        assert env.a2b.transmissions[index] == 2, f"flit {index} sent {env.a2b.transmissions[index]} times"
    arrival = env.b2a.nak_arrivals[naks][0]
    restarts.append(env.a2b.resent[255] - arrival)
    dut._log.info("restart at the PHY, full RAM and wrap: %s cycles", [r + 1 for r in restarts])
    assert max(restarts) + 1 <= 6
    no_retrain(env)


@cocotb.test()
async def replay_rate(dut):
    """A long replay from the RAM keeps the lane busy: one flit every two cycles at 16 lanes and
    every four at 8 lanes, with the lane's flit slots modelled."""
    for words in (2, 4):
        env = await setup(dut, 24 + words, 12000, timeout=300)
        env.a.ready_fn = LaneGrid(words, 0, period=256)
        env.b.ready_fn = LaneGrid(words, 1, period=256)
        env.a.rate = 1.0
        env.b2a.rules.append(Rule(lambda i: 200 <= i["cycle"] < 650, 10**6, half=0))
        await env.step(800)
        await env.drain()
        assert env.a.counts["timeout"] >= 1
        resends = [cycle for cycle, index in env.a2b.seq_log
                   if env.a2b.transmissions[index] >= 2 and cycle >= 450]
        steps = [b - a for a, b in zip(resends, resends[1:])]
        run = steps[2:22]
        dut._log.info("%d lanes: cycles between replayed flits %s", 32 // words, run)
        assert run and max(run) <= words, f"replay gaps {run}"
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
