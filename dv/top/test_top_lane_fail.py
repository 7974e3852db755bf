"""Lane failures under AXI load: repair and degrade."""
import pytest

from abd_tb_run import run_top

TIME_FLIT_DURING_RETRAIN = ("the packer checker a_tm_ack fires in die b during the retrain that "
                            "follows the lane failure, once the time unit is in the build")


@pytest.mark.xfail(reason=TIME_FLIT_DURING_RETRAIN, strict=False)
def test_top_lane_repair():
    run_top("tb_lane_fail")


@pytest.mark.xfail(reason=TIME_FLIT_DURING_RETRAIN, strict=False)
def test_top_lane_degrade():
    run_top("tb_lane_degrade")
