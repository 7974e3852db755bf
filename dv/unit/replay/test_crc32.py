"""CRC-32 of one flit half against zlib.crc32."""
import os
import random
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import abd_runner

HALF_BYTES = 124


def patterns(rng, count):
    """Random halves, then a few with long runs of equal bytes."""
    for _ in range(count):
        yield rng.randbytes(HALF_BYTES)
    yield bytes(HALF_BYTES)
    yield b"\xff" * HALF_BYTES
    for pos in range(0, HALF_BYTES, 31):
        data = bytearray(HALF_BYTES)
        data[pos] = 0x80
        yield bytes(data)


@cocotb.test()
async def crc_random(dut):
    rng = random.Random(11)
    cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())
    dut.enable.value = 0
    dut.data.value = 0
    await RisingEdge(dut.clk)
    checked = 0
    for data in patterns(rng, 2000):
        dut.enable.value = 1
        dut.data.value = int.from_bytes(data, "little")
        await RisingEdge(dut.clk)
        dut.enable.value = int(rng.random() < 0.3)
        dut.data.value = rng.getrandbits(HALF_BYTES * 8)
        await ReadOnly()
        got = int(dut.crc.value)
        assert got == zlib.crc32(data), f"half {checked}: {got:08x} != {zlib.crc32(data):08x}"
        checked += 1
        await RisingEdge(dut.clk)
    assert checked > 2000


def test_crc32():
    abd_runner.run(
        toplevel="abd_crc32",
        test_module="test_crc32",
        filelists=["abd_replay.f"],
        test_dir=os.path.dirname(__file__),
        build_name="replay_crc32",
    )
