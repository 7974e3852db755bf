"""Two-adapter bring-up: reset behaviour and link up."""
from abd_tb_run import run_top


def test_top_reset_idle():
    run_top("tb_reset_idle")


def test_top_link_basic():
    run_top("tb_link_basic")
