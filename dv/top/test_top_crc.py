"""Damaged words at a rate and in bursts, and lost acks, under AXI load."""
from abd_tb_run import run_top


def test_top_crc_rate():
    run_top("tb_crc_rate")


def test_top_crc_burst():
    run_top("tb_crc_burst")


def test_top_lost_acks():
    run_top("tb_lost_acks")
