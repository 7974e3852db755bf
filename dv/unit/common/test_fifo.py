"""Flop FIFO against a Python queue, with random push and pop."""
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, ReadOnly

import abd_runner


@cocotb.test()
async def fifo_random(dut):
    rng = random.Random(3)
    cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())
    dut.rst_n.value = 0
    dut.flush.value = 0
    dut.s_valid.value = 0
    dut.m_ready.value = 0
    dut.s_data.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    model = deque()
    for cycle in range(2000):
        push = rng.random() < 0.5
        pop = rng.random() < 0.5
        data = rng.getrandbits(32)
        dut.s_valid.value = int(push)
        dut.s_data.value = data
        dut.m_ready.value = int(pop)
        await ReadOnly()
        did_push = push and int(dut.s_ready.value)
        did_pop = pop and int(dut.m_valid.value)
        if did_pop:
            assert int(dut.m_data.value) == model.popleft(), f"cycle {cycle}"
        if did_push:
            model.append(data)
        await RisingEdge(dut.clk)


def test_fifo():
    abd_runner.run(
        toplevel="abd_fifo",
        test_module="test_fifo",
        filelists=["abd.f"],
        test_dir=os.path.dirname(__file__),
        build_name="unit_fifo",
        parameters={"WIDTH": 32, "DEPTH": 5, "AW": 3},
    )
