"""Register map, interrupt sources and the remote window, from the register table."""
import pytest

from abd_tb_run import run_top_case


@pytest.mark.parametrize("case", ["regs_map", "irq_link_events", "irq_det_late", "counters_clear",
                                  "remote_window", "status_and_reset",
                                  "irq_no_progress", "irq_clear_race", "counter_clear_exact",
                                  "far_apb_order", "timer_step_and_port",
                                  "time_snapshot_carry"])
def test_top_regs(case):
    run_top_case("tb_regs", case)


def test_top_regs_timer_races():
    run_top_case("tb_regs", "timer_races")
