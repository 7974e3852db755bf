"""Every class under random load with a seeded schedule of link events."""
import pytest

from abd_tb_run import run_top_case


@pytest.mark.parametrize("case", [
    "soak_701",
    "soak_702",
    "soak_703",
])
def test_top_soak(case):
    run_top_case("tb_soak", case)
