"""Far-side faults and requests the link refuses, seen at the ports."""
import pytest

from abd_tb_run import run_top_case


@pytest.mark.xfail(reason="the response error state is not built: after a malformed R descriptor new "
                          "requests are still sent to the far die", strict=False)
@pytest.mark.parametrize("case", ["rsp_follow_short", "rsp_follow_long"])
def test_top_rsp_malformed(case):
    run_top_case("tb_rsp_malformed", case)


def test_top_remote_clear_across_sbinit():
    run_top_case("tb_remote_sbinit", "remote_clear_across_sbinit")


@pytest.mark.xfail(reason="STAT_RETRAIN_DROP does not count a CTRL retrain request written outside ACTIVE",
                   strict=False)
def test_top_retrain_outside_active():
    run_top_case("tb_retrain_drop", "retrain_outside_active")


@pytest.mark.xfail(reason="the lane receiver does not drop or count a second beat whose first beat was "
                          "filler, so STAT_BEAT_DROP stays 0", strict=False)
def test_top_lone_second_beat():
    run_top_case("tb_beat_drop", "lone_second_beat")
