"""A sideband message lost or corrupted during training only delays it."""
import cocotb

from abd_tb_env import SIDES, backpressure, run_traffic, watchdog
from tb_lanes_common import LinkEnv, SidebandFault, SidebandLog

SEED = 351
RESEND_PERIOD = 256 * 4 + 74 * 4


async def train_with_fault(dut, faults):
    """``faults`` lists (sending die, frame number, lost or corrupt); returns the training time."""
    env = LinkEnv(dut, seed=SEED)
    for side in SIDES:
        env.channel[side].random_skew()
    cocotb.start_soon(watchdog(env, 150000))
    tasks = []
    for sender, frame, mode in faults:
        fault = SidebandFault(env, sender)
        tasks.append((fault, cocotb.start_soon(fault.run(frame, mode))))
    sideband = {side: SidebandLog(env, side) for side in SIDES}
    await env.start()
    cycles = await env.wait_active(30000 + RESEND_PERIOD * len(faults))
    env.log.info("training time with sideband faults %s: %d cycles", faults, cycles + 2)
    stats = {side: await env.stats(side) for side in SIDES}
    env.log.info("statistics %s", stats)
    for side in SIDES:
        env.log.info("sideband frames from %s: %s", side, sideband[side].since(0))
    for fault, task in tasks:
        assert task.done(), f"frame {faults} never sent during training"
        frame, mode, _, damaged = fault.events[0]
        receiver = "b" if fault.sender == "a" else "a"
        if mode == "corrupt" and damaged:
            assert stats[receiver]["sb_err"] >= 1, stats
    for side in SIDES:
        assert stats[side]["train_fail"] == 0, stats
    await env.check_links({"a": set(), "b": set()}, {"a": False, "b": False})
    backpressure(env)
    await run_traffic(env, 60, seed=SEED, ids=range(4))
    return cycles


@cocotb.test()
async def sideband_clean(dut):
    await train_with_fault(dut, [])


@cocotb.test()
async def sideband_lost_early(dut):
    await train_with_fault(dut, [("a", 2, "lost")])


@cocotb.test()
async def sideband_lost_late(dut):
    await train_with_fault(dut, [("b", 4, "lost")])


@cocotb.test()
async def sideband_corrupt(dut):
    await train_with_fault(dut, [("a", 3, "corrupt")])


@cocotb.test()
async def sideband_corrupt_and_lost(dut):
    await train_with_fault(dut, [("b", 2, "corrupt"), ("a", 5, "lost")])
