"""Remote accesses given up on a cut sideband, the flush after seven of them, and the window after it."""
import cocotb

from abd_tb_det import R_SCRATCH, quiet_none
from abd_tb_env import ID_VALUE, TbEnv, watchdog
from tb_remote_regs import GIVE_UP_CYCLES, expect_ok, remote

# Give-ups in a row before the next request is replaced by a flush (link specification,
# Register window)
GIVE_UPS_BEFORE_FLUSH = 7


async def given_up(env, address, value):
    done, err, _, cycles = await remote(env, "a", address, value, limit=GIVE_UP_CYCLES + 4000)
    if not done or not err:
        env._fail(f"a: remote access with a cut sideband ends with done {done} err {err}")
    return cycles


@cocotb.test()
async def remote_regs_giveup(dut):
    quiet_none()
    env = TbEnv(dut, seed=521, max_latency=60000)
    cocotb.start_soon(watchdog(env, 200000))
    await env.start()
    await env.wait_link_up()

    value = env.rng.getrandbits(32)
    await expect_ok(env, "a", R_SCRATCH, value)

    # Requests cut on the way to b: nothing runs there
    dut.sb_cut_ab.value = 1
    for _ in range(3):
        cycles = await given_up(env, R_SCRATCH, env.rng.getrandbits(32))
    dut.sb_cut_ab.value = 0
    env.log.info("remote write given up after %d cycles", cycles)
    if await env.read_reg("b", R_SCRATCH) != value:
        env._fail("b: SCRATCH changed by a write whose every send was cut")

    # Replies cut on the way back: every write runs once on b, and a sees an error
    dut.sb_cut_ba.value = 1
    for _ in range(GIVE_UPS_BEFORE_FLUSH - 3):
        value = env.rng.getrandbits(32)
        await given_up(env, R_SCRATCH, value)
        direct = await env.read_reg("b", R_SCRATCH)
        if direct != value:
            env._fail(f"b: SCRATCH reads {direct:#x} after a write of {value:#x} whose replies were cut")
    dut.sb_cut_ba.value = 0

    # The next access is replaced by a flush: it ends in error and does not run on b
    done, err, _, cycles = await remote(env, "a", R_SCRATCH, value ^ 0xFFFFFFFF, limit=GIVE_UP_CYCLES)
    env.log.info("access replaced by a flush: done %s err %s after %d cycles", done, err, cycles)
    if not done or not err:
        env._fail(f"a: access after {GIVE_UPS_BEFORE_FLUSH} give-ups ends with done {done} err {err}")
    if await env.read_reg("b", R_SCRATCH) != value:
        env._fail("b: SCRATCH changed by the access that a flush replaced")

    # The window is open again, without SBINIT
    await expect_ok(env, "a", R_SCRATCH, expected=value)
    value = env.rng.getrandbits(32)
    await expect_ok(env, "a", R_SCRATCH, value)
    if await env.read_reg("b", R_SCRATCH) != value:
        env._fail("b: SCRATCH misses the first write after the flush")
    await expect_ok(env, "a", 0x000, expected=ID_VALUE)
