"""One write at a time with chosen strobe patterns, each read back, to isolate the strobe slot path."""
import random

import cocotb

from abd_tb_axi import FIXED, INCR, WRAP, Burst, beat_lanes, lane_mask
from abd_tb_env import TbEnv, backpressure, watchdog

# (address, beats, size, burst, pattern); the pattern picks the strobes of each beat
CASES = [
    (0x4000, 4, 64, INCR, "full"),
    (0x4100, 4, 64, INCR, "hole"),
    (0x4210, 4, 64, INCR, "hole"),
    (0x4300, 256, 1, INCR, "full"),
    (0x4400, 256, 1, INCR, "hole"),
    (0x451D, 256, 1, INCR, "sparse"),
    (0x4600, 32, 8, INCR, "sparse"),
    (0x4700, 16, 16, WRAP, "hole"),
    (0x4800, 16, 4, FIXED, "sparse"),
    (0x4900, 2, 64, INCR, "none"),
    (0x4A8D, 128, 2, INCR, "sparse"),
    (0x4B8D, 128, 2, INCR, "full"),
    (0x4C8D, 128, 2, INCR, "hole"),
    (0x4DC4, 5, 8, FIXED, "full"),
    (0x4EC4, 5, 8, FIXED, "sparse"),
]


def strobes(rng, item, pattern):
    out = []
    for n, address in enumerate(item.addresses()):
        mask = lane_mask(*beat_lanes(address, item.size))
        if pattern == "full":
            out.append(mask)
        elif pattern == "none":
            out.append(0)
        elif pattern == "hole":
            out.append(mask if n != 1 else mask & ~(mask & -mask))
        else:
            out.append(mask if rng.random() < 0.8 else 0)
    return out


@cocotb.test()
async def axi_strobes(dut):
    env = TbEnv(dut, seed=231)
    cocotb.start_soon(watchdog(env, 200000))
    await env.start()
    await env.wait_link_up()
    rng = random.Random(231)
    for address, beats, size, burst, pattern in CASES:
        for side in ("a", "b"):
            write = Burst(True, 1, address, beats, size, burst)
            write.data = [rng.getrandbits(512) for _ in range(beats)]
            write.strobes = strobes(rng, write, pattern)
            assert env.try_queue(side, write)
        await env.drain(20000)
        for side in ("a", "b"):
            read = Burst(False, 1, address - (address % 256), 4, 64, INCR)
            assert env.try_queue(side, read)
        await env.drain(20000)
        env.log.info("strobe case %#x %d x %d %s passed", address, beats, size, pattern)

    # The same cases back to back, so that strobe slots of one burst meet the data of the next,
    # and in the later rounds with gaps in W valid and in the far memory's ready
    for rounds in range(4):
        if rounds >= 2:
            backpressure(env, host_valid=0.5, host_ready=0.7, far_ready=0.6)
        for address, beats, size, burst, pattern in CASES:
            for side in ("a", "b"):
                write = Burst(True, rounds, address + 0x1000 * (rounds + 1), beats, size, burst)
                write.data = [rng.getrandbits(512) for _ in range(beats)]
                write.strobes = strobes(rng, write, pattern)
                assert env.try_queue(side, write)
        await env.drain(40000)
        env.log.info("strobe train %d passed", rounds)
