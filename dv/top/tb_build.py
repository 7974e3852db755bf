"""Empty cocotb module used to build the testbench before the real runs."""
import cocotb
from cocotb.triggers import Timer


@cocotb.test()
async def build_only(dut):
    await Timer(1, unit="ns")
