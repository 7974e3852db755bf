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


def test_top_time_master_reset():
    run_top_case("tb_time_rules", "master_reset_old_time_flit")


@pytest.mark.parametrize("case", ["repairs_opposite_ppm", "repairs_opposite_ppm_late", "repairs_opposite_ppm_random_1",
                                  "repairs_opposite_ppm_random_2", "repairs_opposite_ppm_random_3"])
def test_top_time_repairs_opposite(case):
    run_top_case("tb_time_rules", case)
