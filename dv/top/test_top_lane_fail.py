"""Lane failures under AXI load: repair and degrade."""
from abd_tb_run import run_top


def test_top_lane_repair():
    run_top("tb_lane_fail")


def test_top_lane_degrade():
    run_top("tb_lane_degrade")
