"""Stream classes held off and across a one-die reset, the deterministic class across link events, time under steps."""
import pytest

from abd_tb_run import run_top_case


def test_top_stream_head_of_line():
    run_top_case("tb_stream_classes", "stream_head_of_line")


@pytest.mark.parametrize("case", ["stream_credits_reset_a", "stream_credits_reset_b"])
def test_top_stream_credits_reset(case):
    run_top_case("tb_stream_classes", case)
