"""AXI traffic with the two clocks 100 ppm apart."""
from abd_tb_run import run_top


def test_top_clocks_ppm():
    run_top("tb_clocks_ppm")
