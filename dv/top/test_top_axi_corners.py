"""AXI corner cases checked by the second reference model."""
import pytest

from abd_tb_run import run_top

CASES = [
    "wrap_every_length",
    "fixed_bursts",
    "incr_long_and_page_end",
    "refused_rules",
    "narrow_sparse",
    "strobes_outside_lanes",
    "many_ids_reordered",
    "write_then_read",
    "errors_mid_burst",
    "read_beats_together",
    "stored_reads_back_to_back",
    "traffic_across_retrain",
    "interleaved_narrow_reads",
    "stalls_both_ends",
    "retrain_under_stalls",
    "replays_under_load",
    "eight_lanes",
    "die_reset_a",
    "die_reset_b",
    "refused_while_failed",
    "w_ready_after_aw",
    "aw_without_data_sent",
    "aw_without_data_refused",
]


@pytest.mark.parametrize("case", CASES)
def test_top_axi_corners(case):
    run_top("tb_axi_corners", testcase=case)
