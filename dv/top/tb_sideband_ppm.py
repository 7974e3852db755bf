"""Remote reads both ways at sideband bit time 2 with die b's clock 100 ppm fast."""
import cocotb

from abd_tb_det import R_SCRATCH, STATS, quiet_none, write_reg
from abd_tb_env import PERIOD_FS, SIDES, TbEnv, watchdog
from abd_tb_model import other
from tb_remote_regs import expect_ok

R_SB_BIT_TIME = 0x024
R_STAT_SB_ERR = STATS["sb_err"]
FAST_PERIOD_FS = PERIOD_FS - 300
READS = 150


@cocotb.test()
async def remote_reads_bit_time_2(dut):
    quiet_none()
    env = TbEnv(dut, seed=531)
    env.period["b"] = FAST_PERIOD_FS
    env.channel["b"].sender_period_fs = FAST_PERIOD_FS
    cocotb.start_soon(watchdog(env, 400000))
    await env.start()

    # Both dies change the bit time while still in RESET, before their first frame
    setups = [cocotb.start_soon(write_reg(env, side, R_SB_BIT_TIME, 2)) for side in SIDES]
    for task in setups:
        await task
    states = {side: await env.link_state(side) for side in SIDES}
    for side in SIDES:
        value = await env.read_reg(side, R_SB_BIT_TIME)
        if value != 2:
            env._fail(f"{side}: SB_BIT_TIME reads {value} after a write of 2")
    env.log.info("SB_BIT_TIME written 2 with the ltsm states %s", states)
    await env.wait_link_up()

    scratch = {side: env.rng.getrandbits(32) for side in SIDES}
    for side in SIDES:
        await write_reg(env, side, R_SCRATCH, scratch[side])
    errors = {side: [await env.read_reg(side, R_STAT_SB_ERR)] for side in SIDES}
    env.log.info("STAT_SB_ERR after training: %s", {side: errors[side][0] for side in SIDES})

    async def reads(side):
        for _ in range(READS):
            await expect_ok(env, side, R_SCRATCH, expected=scratch[other(side)])
            errors[side].append(await env.read_reg(side, R_STAT_SB_ERR))

    tasks = [cocotb.start_soon(reads(side)) for side in SIDES]
    for task in tasks:
        await task

    problems = []
    for side in SIDES:
        counts = errors[side]
        env.log.info("%s: STAT_SB_ERR %d after training, %d after %d remote reads", side, counts[0], counts[-1],
                     READS)
        if counts[-1]:
            first = next(i for i, count in enumerate(counts) if count)
            problems.append(f"{side}: STAT_SB_ERR reads {counts[-1]} after {READS} remote reads each way, "
                            f"first nonzero " + ("after training" if first == 0 else f"after read {first}"))
    if problems:
        env._fail("; ".join(problems))
