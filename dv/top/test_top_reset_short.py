"""Short resets of one die: on an idle link, on a queued read request and on owed R data."""
import pytest

from abd_tb_run import run_top_case


@pytest.mark.parametrize("case", ["reset_pulse", "reset_queued_read_16", "reset_queued_read_20",
                                  "reset_pulse_owed"])
def test_top_reset_short(case):
    run_top_case("tb_reset_short", case)
