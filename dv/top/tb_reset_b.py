"""Reset of die b alone in mid-traffic."""
import cocotb

from tb_reset_a import reset_one


@cocotb.test()
async def reset_b(dut):
    await reset_one(dut, "b", 182)
