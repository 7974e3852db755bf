"""Random AXI traffic both ways against the reference model."""
from abd_tb_run import run_top


def test_top_axi_random():
    run_top("tb_axi_random")


def test_top_axi_ram():
    run_top("tb_axi_ram")
