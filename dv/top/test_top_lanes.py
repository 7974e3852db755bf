"""Two-adapter link tests: training, lane repair and degrade, marker errors, retrain and efficiency."""
import pytest

from abd_tb_figure import FigureShortfall
from abd_tb_run import run_top_case


def run_lanes(test_module, testcase=None, seed=1):
    """One module, or one of its tests, on the shared two-adapter build."""
    run_top_case(test_module, testcase, seed)


@pytest.mark.parametrize("case", ["train_shared_clock", "train_ppm"])
def test_lanes_train(case):
    run_lanes("tb_lanes_train", testcase=case)


@pytest.mark.parametrize("case", ["one_dead_lane", "one_dead_lane_each_way_reversed", "two_dead_lanes",
                                  "two_dead_lanes_each_way_reversed", "three_dead_lanes",
                                  "three_dead_lanes_reversed"])
def test_lanes_dead(case):
    run_lanes("tb_lanes_failed", testcase=case)


@pytest.mark.parametrize("case", ["sideband_clean", "sideband_lost_early", "sideband_lost_late",
                                  "sideband_corrupt", "sideband_corrupt_and_lost"])
def test_lanes_sideband(case):
    run_lanes("tb_lanes_sideband", testcase=case)


@pytest.mark.parametrize("case", ["repair_one_each_way", "repair_two_same_way"])
def test_lanes_repair(case):
    run_lanes("tb_lanes_repair", testcase=case)


def test_lanes_degrade():
    run_lanes("tb_lanes_repair", testcase="degrade_third_lane")


def test_lanes_marker_errors():
    run_lanes("tb_lanes_marker")


def test_lanes_retrain():
    run_lanes("tb_lanes_retrain")


AXI_256_SHORT = pytest.mark.xfail(
    reason="payload 82.6% and 84.4% of raw against 88%, with 5.1 and 3.3 points of raw in idle slots (response "
           "credit 1.5 and 0.7, sources empty at the closing decision 1.5 and 1.4, packing rules 2.0 and 1.2), and "
           "R and B descriptors that cap full flits at 87.7%", raises=FigureShortfall, strict=True)


@pytest.mark.parametrize("case", ["mixed", pytest.param("axi_256", marks=AXI_256_SHORT),
                                  "writes_one_way", "reads_one_way"])
def test_lanes_efficiency(case):
    run_lanes("tb_lanes_efficiency", testcase=case)
