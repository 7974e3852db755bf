"""Three lanes fail one after another under AXI load: the link ends at 8 lanes and nothing is lost."""
import cocotb

from tb_lane_fail import lane_failure


@cocotb.test()
async def lane_degrade(dut):
    await lane_failure(dut, 251, [("a", 2, "stuck1"), ("a", 9, "stuck0"), ("a", 14, "random")], width8=True)
