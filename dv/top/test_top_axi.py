"""Directed AXI cases: narrow bursts, same-ID writes to one address, strobe patterns."""
from abd_tb_run import run_top


def test_top_axi_narrow():
    run_top("tb_axi_narrow")


def test_top_axi_same_id():
    run_top("tb_axi_same_id")


def test_top_axi_strobes():
    run_top("tb_axi_strobes")
