"""Every class under random load with a seeded schedule of link events."""
import pytest

from abd_tb_run import run_top_case

TIME_REQ_IN_RETRAIN = ("a software retrain written on a fires the time checker a_req_needs_link on die b "
                       "as b enters RETRAIN (cycle 30,262)")
TIME_APART_AT_8_LANES = ("after a burst that loses a's time flits on a to b at 8 lanes, b measures an "
                         "offset of about 13.5 ns with a shared clock and slews its base, so it releases "
                         "a deterministic message one cycle after its cycle without the late flag")


@pytest.mark.parametrize("case", [
    pytest.param("soak_701", marks=pytest.mark.xfail(strict=True, reason=TIME_REQ_IN_RETRAIN)),
    "soak_702",
    pytest.param("soak_703", marks=pytest.mark.xfail(strict=True, reason=TIME_APART_AT_8_LANES)),
])
def test_top_soak(case):
    run_top_case("tb_soak", case)
