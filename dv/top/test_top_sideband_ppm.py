"""Remote register reads at the smallest sideband bit time with the two clocks 100 ppm apart."""
from abd_tb_run import run_top


def test_top_sideband_ppm():
    run_top("tb_sideband_ppm")
