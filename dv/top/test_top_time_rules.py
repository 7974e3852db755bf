"""Time rules under deterministic load: steps over held releases, lane map changes, roles and loss of lock."""
import pytest

from abd_tb_run import run_top_case


@pytest.mark.parametrize("case", ["step_over_held", "step_back_over_held"])
def test_top_time_step_over_held(case):
    run_top_case("tb_time_rules", case)


@pytest.mark.parametrize("case", ["path_lane_changes", "path_lane_changes_ppm", "path_both_maps"])
def test_top_time_path_lane_changes(case):
    run_top_case("tb_time_rules", case)


def test_top_time_path_both_maps_ppm():
    run_top_case("tb_time_rules", "path_both_maps_ppm")


@pytest.mark.parametrize("case", ["two_masters_b_first", "two_slaves_a_first"])
def test_top_time_role_move(case):
    run_top_case("tb_time_rules", case)


@pytest.mark.parametrize("case", ["sync_zero_slave", "sync_zero_master", "time_flits_dropped",
                                  "time_flits_dropped_short"])
def test_top_time_lock_loss(case):
    run_top_case("tb_time_rules", case)
