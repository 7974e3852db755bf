"""Time unit: lock, offset, lost time flits, steps and event timers."""
import os
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import abd_runner
from time_env import FRAC, MASK64, PL_OFFSET, Pair, field, signed64

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
WATCHDOG_US = 2000
LOCK_LIMIT = 20_000


async def lock_pair(pair, cycles=LOCK_LIMIT):
    await pair.start()
    pair.a.active = 1
    pair.b.active = 1
    await pair.cycles(pair.b, cycles)
    lock = pair.lock_cycle()
    assert lock is not None, "slave did not lock"
    assert lock <= LOCK_LIMIT, f"lock after {lock} cycles"
    return lock


def worst_offset(pair, since):
    samples = [abs(o) for cycle, o, _ in pair.offsets if cycle >= since]
    return max(samples), len(samples)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lock_shared_clock(dut):
    pair = Pair(dut, seed=11)
    pair.a.extra_receive = 2
    pair.b.phy_gaps = 2
    lock = await lock_pair(pair)
    await pair.cycles(pair.b, 20_000)
    worst, count = worst_offset(pair, lock)
    dut._log.info(f"shared clock: lock at {lock} cycles, worst offset {worst:.4f} ns over {count}")
    # The stamps are exact with a shared clock, so the bases must agree to the bit
    mono_gap = {signed64(int(dut.b_tm_mono.value) - int(dut.a_tm_mono.value))}
    for _ in range(300):
        await ReadOnly()
        mono_gap.add(signed64(int(dut.b_tm_mono.value) - int(dut.a_tm_mono.value)))
        await RisingEdge(dut.clk_b)
    assert mono_gap == {0}, f"bases differ by {mono_gap}"
    # The slave's step forgets its stamps once
    assert pair.check_payloads(pair.a, master=True, missing_allowed=0) > 100
    assert pair.check_payloads(pair.b, master=False, missing_allowed=1) > 100
    assert worst == 0.0, f"offset {worst} ns after lock"


@cocotb.test(timeout_time=WATCHDOG_US * 4, timeout_unit="us")
async def lock_100ppm(dut):
    await lock_ppm(dut, seed=12, slow_master=False, cycles=60_000)


@cocotb.test(timeout_time=WATCHDOG_US * 4, timeout_unit="us")
async def lock_100ppm_slow_master(dut):
    await lock_ppm(dut, seed=20, slow_master=True, cycles=30_000)


async def lock_ppm(dut, seed, slow_master, cycles):
    pair = Pair(dut, seed=seed, slow_b=not slow_master, slow_a=slow_master)
    pair.b.extra_receive = 2
    pair.a.phy_gaps = 2
    pair.b.phy_gaps = 1
    lock = await lock_pair(pair)
    await pair.cycles(pair.b, cycles)
    worst, count = worst_offset(pair, lock)
    locked = [locked for cycle, _, locked in pair.offsets if cycle >= lock]
    for start in range(lock, pair.offsets[-1][0], 4000):
        window = [o for cycle, o, _ in pair.offsets if start <= cycle < start + 4000]
        trims = [ppm for cycle, ppm in pair.trims if start <= cycle < start + 4000]
        dut._log.info(f"  from {start}: {min(window):+.3f} .. {max(window):+.3f} ns, "
                      f"trim {min(trims):+.1f} .. {max(trims):+.1f} ppm")
    trim = pair.trims[-1][1]
    slow = "master" if slow_master else "slave"
    dut._log.info(f"100 ppm, {slow} slow: lock at {lock} cycles, "
                  f"worst offset {worst:.3f} ns over {count}, trim {trim:.1f} ppm")
    assert all(locked), "lock dropped"
    assert worst <= 3.0, f"offset {worst:.3f} ns after lock"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lost_time_flit(dut):
    pair = Pair(dut, seed=13)
    lock = await lock_pair(pair, 8_000)
    for die in (pair.a, pair.b, pair.a):
        next_number = (field(die.sent[-1][1], 0, 8) + 1) & 0xFF
        die.drop_numbers.add(next_number)
        await pair.cycles(pair.b, 1_500)
        assert not die.drop_numbers, "flit to drop was never sent"
    worst, _ = worst_offset(pair, lock)
    steps = sum(step for cycle, step in pair.steps if cycle >= lock)
    dut._log.info(f"lost flits: worst offset {worst:.4f} ns")
    assert worst == 0.0, f"offset {worst} ns after a lost time flit"
    assert all(locked for cycle, _, locked in pair.offsets if cycle >= lock)
    assert steps == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def held_time_flit(dut):
    # A replay can keep a time flit back for longer than a sync interval, so
    # the next request comes before the held flit's departure stamp
    pair = Pair(dut, seed=21)
    lock = await lock_pair(pair, 8_000)
    held = (field(pair.a.sent[-1][1], 0, 8) + 1) & 0xFF
    pair.a.hold_numbers[held] = 300
    await pair.cycles(pair.b, 3_000)
    assert not pair.a.hold_numbers, "flit to hold was never sent"
    worst, _ = worst_offset(pair, lock)
    steps = sum(step for cycle, step in pair.steps if cycle >= lock)
    dut._log.info(f"held time flit: worst offset {worst:.4f} ns")
    pair.check_payloads(pair.a, master=True, missing_allowed=0)
    assert worst == 0.0, f"offset {worst} ns after a held time flit"
    assert all(locked for cycle, _, locked in pair.offsets if cycle >= lock)
    assert steps == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def interval_end_at_link_drop(dut):
    # The link stops in exactly the cycle a's interval ends, so no request
    # may follow until the link is back
    pair = Pair(dut, seed=22)
    await pair.start()
    pair.a.active = 1
    pair.b.active = 1
    interval = 256
    trace = []
    drop = []

    async def retrain():
        await RisingEdge(dut.clk_a)
        for side in (pair.a, pair.b):
            side.set("ls_retrain", 1)

    def watch(die):
        count = int(dut.u_a.u_sync.interval_reg.value)
        trace.append((die.cycle, int(die.sig("ls_active").value), die.values["tm_tx_req"]))
        if not drop and die.cycle > 1_000 and count == interval - 2 and not die.values["tm_tx_req"]:
            drop.append(die.cycle + 1)
            for side in (pair.a, pair.b):
                side.active = 0
            cocotb.start_soon(retrain())

    pair.a.hooks.append(watch)
    await pair.cycles(pair.a, 1_800)
    assert drop, "interval end never seen"
    await pair.cycles(pair.a, 400)
    for side in (pair.a, pair.b):
        side.active = 1
        side.set("ls_retrain", 0)
    sent_before = len(pair.a.sent)
    await pair.cycles(pair.a, 600)
    for (_, active_before, req_before), (cycle, _, req) in zip(trace, trace[1:]):
        assert not (req and not req_before and not active_before), \
            f"cycle {cycle}: tm_tx_req rose after a cycle with ls_active low"
    assert len(pair.a.sent) > sent_before, "no time flit after the retrain"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def master_step(dut):
    pair = Pair(dut, seed=14)
    await lock_pair(pair, 8_000)
    for step_ns in (1000, -300, 7):
        step = (step_ns * FRAC) & MASK64
        a_before = signed64(pair.a.values["tm_time"] - pair.a.values["tm_mono"])
        b_before = signed64(pair.b.values["tm_time"] - pair.b.values["tm_mono"])
        await RisingEdge(dut.clk_a)
        dut.a_cfg_time_value.value = step
        dut.a_cfg_time_step.value = 1
        await RisingEdge(dut.clk_a)
        dut.a_cfg_time_step.value = 0
        await RisingEdge(dut.clk_a)
        await ReadOnly()
        a_after = signed64(int(dut.a_tm_time.value) - int(dut.a_tm_mono.value))
        assert a_after - a_before == step_ns * FRAC, "master offset did not step"
        gap_start = len(pair.offsets)
        await pair.cycles(pair.b, 600)
        b_after = signed64(pair.b.values["tm_time"] - pair.b.values["tm_mono"])
        assert b_after - b_before == step_ns * FRAC, "slave did not follow the step"
        a_offset = (pair.a.values["tm_time"] - pair.a.values["tm_mono"]) & MASK64
        assert field(pair.a.sent[-1][1], PL_OFFSET, 64) == a_offset
        mono_gaps = {signed64(int(dut.b_tm_mono.value) - int(dut.a_tm_mono.value))}
        assert mono_gaps == {0}, "the monotonic base moved"
        tail = [o for _, o, _ in pair.offsets[gap_start + 300:]]
        assert max(abs(o) for o in tail) == 0.0
        assert pair.b.values["tm_locked"] == 1


@cocotb.test(timeout_time=WATCHDOG_US * 2, timeout_unit="us")
async def retrain_and_link_loss(dut):
    pair = Pair(dut, seed=18, slow_b=True)
    await lock_pair(pair)

    await pair.cycles(pair.b, 600)
    assert pair.a.values["tm_far_locked"] == 1 and pair.b.values["tm_far_locked"] == 1

    # Retrain: the rate is held and the lock kept
    trim = int(dut.u_b.u_servo.trim_reg.value)
    for die in (pair.a, pair.b):
        die.active = 0
        die.set("ls_retrain", 1)
    await pair.cycles(pair.b, 3_000)
    assert int(dut.u_b.u_servo.trim_reg.value) == trim, "rate moved during a retrain"
    assert pair.b.values["tm_locked"] == 1 and pair.a.values["tm_locked"] == 1
    assert pair.a.values["tm_far_locked"] == 1 and pair.b.values["tm_far_locked"] == 1
    retrain_worst = max(abs(o) for _, o, _ in pair.offsets[-2_900:])
    for die in (pair.a, pair.b):
        die.active = 1
        die.set("ls_retrain", 0)
    await pair.cycles(pair.b, 3_000)
    after_retrain = max(abs(o) for _, o, _ in pair.offsets[-3_000:])

    # Link loss: the lock drops and comes back
    for die in (pair.a, pair.b):
        die.active = 0
    await pair.cycles(pair.b, 500)
    assert pair.b.values["tm_locked"] == 0 and pair.a.values["tm_locked"] == 0
    assert pair.a.values["tm_far_locked"] == 0 and pair.b.values["tm_far_locked"] == 0
    for die in (pair.a, pair.b):
        die.active = 1
    restart = pair.b.cycle
    await pair.cycles(pair.b, LOCK_LIMIT)
    relock = pair.lock_cycle(restart)
    assert relock is not None and relock - restart <= LOCK_LIMIT
    await pair.cycles(pair.b, 600)
    assert pair.a.values["tm_far_locked"] == 1 and pair.b.values["tm_far_locked"] == 1
    worst, _ = worst_offset(pair, relock)
    dut._log.info(f"retrain: worst offset {retrain_worst:.3f} ns during, {after_retrain:.3f} ns after; "
                  f"relock {relock - restart} cycles after link loss, worst {worst:.3f} ns")
    assert retrain_worst <= 3.0 and after_retrain <= 3.0 and worst <= 3.0


def expected_offset_after_set(value, mono_next):
    return (value - mono_next) & MASK64


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def master_set(dut):
    pair = Pair(dut, seed=15)
    await lock_pair(pair, 8_000)
    value = (123_456_789 << 16) | 0x1234
    await RisingEdge(dut.clk_a)
    dut.a_cfg_time_value.value = value
    dut.a_cfg_time_set.value = 1
    await RisingEdge(dut.clk_a)
    dut.a_cfg_time_set.value = 0
    await ReadOnly()
    mono_next = int(dut.a_tm_mono.value)
    await RisingEdge(dut.clk_a)
    await ReadOnly()
    offset = (int(dut.a_tm_time.value) - int(dut.a_tm_mono.value)) & MASK64
    assert offset == expected_offset_after_set(value, mono_next)
    await pair.cycles(pair.b, 600)
    assert pair.b.values["tm_time"] == int(dut.a_tm_time.value)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def events_across_steps(dut):
    await event_test(dut, seed=16, port_rate=0.0, register_rate=0.025)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def events_timing_port(dut):
    await event_test(dut, seed=17, port_rate=0.6, register_rate=0.3)


async def event_test(dut, seed, port_rate, register_rate):
    rng = random.Random(seed)
    pair = Pair(dut, seed=seed)
    await pair.start()
    die = pair.a
    await RisingEdge(die.clk)

    # Model state: target and the cycle from which it counts, per timer
    target = [None] * 8
    counts_from = [0] * 8
    hold = None
    times = {}
    expected_events = {}
    fired = [0] * 8
    arms = [0] * 8
    cancels = 0
    port_offer = None
    accepted = 0
    stalls = 0

    for cycle in range(6_000):
        now = die.values.get("tm_time", 0)
        register = None
        step = None
        choice = rng.random()
        if choice < register_rate * 0.8:
            register = ("arm", rng.randrange(8), now + rng.randrange(-100, 3000) * FRAC)
        elif choice < register_rate:
            register = ("cancel", rng.randrange(8), 0)
        if rng.random() < 0.005:
            step = rng.choice((700, -700, 2000, -1500, 150)) * FRAC
        if port_offer is None and rng.random() < port_rate:
            port_offer = (rng.randrange(8), now + rng.randrange(-50, 3000) * FRAC)

        dut.a_cfg_evt_wr.value = int(register is not None and register[0] == "arm")
        dut.a_cfg_evt_cancel.value = int(register is not None and register[0] == "cancel")
        dut.a_cfg_evt_idx.value = register[1] if register else 0
        dut.a_cfg_evt_time.value = (register[2] & MASK64) if register else 0
        dut.a_cfg_time_step.value = int(step is not None)
        dut.a_cfg_time_value.value = (step or 0) & MASK64
        dut.a_tp_sched_valid.value = int(port_offer is not None)
        dut.a_tp_sched_idx.value = port_offer[0] if port_offer else 0
        dut.a_tp_sched_time.value = (port_offer[1] & MASK64) if port_offer else 0

        await ReadOnly()
        c = die.cycle
        times[c] = int(dut.a_tm_time.value)
        events = int(dut.a_tp_event.value)
        pending = int(dut.a_st_evt_pending.value)
        ready = int(dut.a_tp_sched_ready.value)

        # Ready and the holding stage
        register_access = register is not None
        expect_ready = int(hold is None or not register_access)
        assert ready == expect_ready, f"cycle {c}: ready {ready}, expected {expect_ready}"
        arm_now = None
        if register is not None and register[0] == "arm":
            arm_now = (register[1], register[2] & MASK64)
        elif hold is not None and not register_access:
            arm_now = hold
            hold = None
        if port_offer is not None:
            if ready:
                hold = (port_offer[0], port_offer[1] & MASK64)
                port_offer = None
                accepted += 1
            else:
                stalls += 1

        # Events due in this cycle, from time two cycles back
        want_events = expected_events.pop(c, 0)
        assert events == want_events, f"cycle {c}: events {events:02x}, expected {want_events:02x}"
        for index in range(8):
            if (events >> index) & 1:
                fired[index] += 1

        # Fire decisions of this cycle, seen as events in the next one
        for index in range(8):
            if target[index] is None:
                continue
            if arm_now is not None and arm_now[0] == index:
                continue
            if register is not None and register[0] == "cancel" and register[1] == index:
                continue
            if c - 1 >= counts_from[index] and times.get(c - 1, -1) >= target[index]:
                expected_events[c + 1] = expected_events.get(c + 1, 0) | (1 << index)
                target[index] = None

        want_pending = sum(1 << i for i in range(8) if target[i] is not None or
                           (expected_events.get(c + 1, 0) >> i) & 1)
        assert pending == want_pending, f"cycle {c}: pending {pending:02x}, expected {want_pending:02x}"

        if register is not None and register[0] == "cancel":
            target[register[1]] = None
            expected_events[c + 1] = expected_events.get(c + 1, 0) & ~(1 << register[1])
            cancels += 1
        if arm_now is not None:
            target[arm_now[0]] = arm_now[1]
            counts_from[arm_now[0]] = c + 1
            arms[arm_now[0]] += 1
        await RisingEdge(die.clk)

    dut._log.info(f"events: arms {sum(arms)}, fired {sum(fired)}, cancels {cancels}, "
                  f"port transfers {accepted}, stalled cycles {stalls}")
    assert sum(fired) > 20
    if port_rate:
        assert accepted > 20 and stalls > 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def events_reset(dut):
    pair = Pair(dut, seed=19)
    await pair.start()
    await RisingEdge(dut.clk_a)
    for index in range(3):
        dut.a_cfg_evt_wr.value = 1
        dut.a_cfg_evt_idx.value = index
        dut.a_cfg_evt_time.value = pair.a.values["tm_time"] + 5_000 * FRAC
        await RisingEdge(dut.clk_a)
    dut.a_cfg_evt_wr.value = 0
    await RisingEdge(dut.clk_a)
    await ReadOnly()
    assert int(dut.a_st_evt_pending.value) == 0b111

    # Reset with a request offered all along
    await RisingEdge(dut.clk_a)
    dut.a_tp_sched_valid.value = 1
    dut.a_tp_sched_idx.value = 5
    dut.a_tp_sched_time.value = 200 * FRAC
    dut.rst_n_a.value = 0
    for _ in range(4):
        await ReadOnly()
        assert int(dut.a_tp_sched_ready.value) == 0 and int(dut.a_tp_event.value) == 0
        assert int(dut.a_tm_tx_req.value) == 0
        await RisingEdge(dut.clk_a)
    dut.rst_n_a.value = 1
    await ReadOnly()
    assert int(dut.a_tp_sched_ready.value) == 1, "no transfer in the first cycle after reset"
    await RisingEdge(dut.clk_a)
    dut.a_tp_sched_valid.value = 0
    await ReadOnly()
    assert int(dut.a_st_evt_pending.value) == 0, "timers survived the reset"
    await RisingEdge(dut.clk_a)
    await ReadOnly()
    assert int(dut.a_st_evt_pending.value) == 1 << 5
    fired_at = None
    for cycle in range(200):
        await RisingEdge(dut.clk_a)
        await ReadOnly()
        if int(dut.a_tp_event.value):
            assert int(dut.a_tp_event.value) == 1 << 5 and fired_at is None
            fired_at = int(dut.a_tm_time.value)
    assert fired_at is not None and fired_at >= 200 * FRAC


def test_time():
    abd_runner.run(
        toplevel="tb_time_pair",
        test_module="test_time",
        filelists=["abd_time.f"],
        test_dir=HERE,
        build_name="time_unit",
        extra_sources=[os.path.join(HERE, "tb_time_pair.v"),
                       os.path.join(ROOT, "rtl", "checkers", "abd_time_chk.sv")],
        testcase=os.environ.get("TIME_TESTCASE"),
        timescale=("1ns", "1fs"),
    )
