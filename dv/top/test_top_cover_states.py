"""Rare receive states reached from the ports."""
import pytest

from abd_tb_run import run_top_case


@pytest.mark.parametrize("case", ["staging_fill", "second_nak"])
def test_top_cover_states(case):
    run_top_case("tb_cover_states", case)
