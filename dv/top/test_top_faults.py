"""Far-side faults and requests the link refuses, seen at the ports."""
import pytest

from abd_tb_run import run_top_case


@pytest.mark.parametrize("case", ["rsp_follow_short", "rsp_follow_long"])
def test_top_rsp_malformed(case):
    run_top_case("tb_rsp_malformed", case)


def test_top_remote_clear_across_sbinit():
    run_top_case("tb_remote_sbinit", "remote_clear_across_sbinit")


def test_top_retrain_outside_active():
    run_top_case("tb_retrain_drop", "retrain_outside_active")


def test_top_lone_second_beat():
    run_top_case("tb_beat_drop", "lone_second_beat")
