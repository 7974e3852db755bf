"""Reset of one die alone under every class of traffic, with every port used right after."""
import pytest

from abd_tb_run import run_top_case


@pytest.mark.parametrize("case", ["reset_a_classes", "reset_b_classes"])
def test_top_reset_classes(case):
    run_top_case("tb_reset_classes", case)
