"""Resets of one die under deterministic traffic, one aimed at the release cycle of a held message."""
import pytest

from abd_tb_run import run_top_case


@pytest.mark.parametrize("case", ["reset_on_release", "reset_mid_traffic"])
def test_top_reset_det(case):
    run_top_case("tb_reset_det", case)
