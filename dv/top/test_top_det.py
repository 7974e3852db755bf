"""Deterministic class under load, changes of L, time sync and steps, corner cases and the remote window."""
import pytest

from abd_tb_det import run_case
from abd_tb_figure import FigureShortfall

def test_top_det_load_16():
    run_case("tb_det_load", "det_load_16")


def test_top_det_load_8():
    run_case("tb_det_load", "det_load_8")


@pytest.mark.xfail(raises=FigureShortfall, strict=True,
                   reason="at 8 lanes a message accepted one cycle before a flit is handed "
                   "over without it waits for the flit after it, 5 cycles against 4")
def test_top_det_handover_8():
    run_case("tb_det_load", "det_handover_8")


def test_top_det_load_clustered():
    run_case("tb_det_load", "det_load_random_errors")


def test_top_det_load_clustered_l128():
    run_case("tb_det_load", "det_load_random_errors_l128")


def test_top_det_load_ppm():
    run_case("tb_det_load", "det_load_ppm")


@pytest.mark.parametrize("case", ["det_commit", "det_commit_back_to_back", "det_commit_ppm"])
def test_top_det_commit(case):
    run_case("tb_det_commit", case)


def test_top_time_hold():
    run_case("tb_time_hold", "time_hold")


@pytest.mark.parametrize("case", [
    "time_load",
    "time_load_master_slow",
])
def test_top_time_load(case):
    run_case("tb_time_load", case)


def test_top_time_step_events():
    run_case("tb_time_step", "time_step_events")


@pytest.mark.parametrize("case", ["seq_wrap_replay", "nak_during_retrain", "lane_fail_det_pending",
                                  "lost_ack_timeout"])
def test_top_det_corner(case):
    run_case("tb_det_corners", case)


def test_top_det_double_error():
    run_case("tb_det_corners", "double_error_window")


def test_top_det_filler_error():
    run_case("tb_det_corners", "filler_bit_error")


def test_top_remote_registers():
    run_case("tb_remote_regs", "remote_registers")


def test_top_remote_registers_giveup():
    run_case("tb_remote_regs_giveup", "remote_regs_giveup")


def test_top_write_rate():
    run_case("tb_write_rate", "write_rate")


def test_top_stream_reset():
    run_case("tb_stream_reset", "stream_reset_stalled")
