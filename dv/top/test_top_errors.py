"""Single damaged flits and resets of one die alone, under AXI load."""
from abd_tb_run import run_top


def test_top_crc_single():
    run_top("tb_crc_single")


def test_top_reset_a():
    run_top("tb_reset_a")


def test_top_reset_b():
    run_top("tb_reset_b")
