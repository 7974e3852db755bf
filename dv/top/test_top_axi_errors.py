"""Error responses in per-ID order, and sustained read bandwidth."""
from abd_tb_run import run_top


def test_top_axi_errors():
    run_top("tb_axi_errors")


def test_top_axi_bandwidth():
    run_top("tb_bandwidth")
