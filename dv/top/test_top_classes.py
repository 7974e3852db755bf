"""Stream, deterministic and time-sync tests on the two-adapter testbench."""
from abd_tb_run import run_top_case


def test_top_streams():
    run_top_case("tb_classes", "streams")


def test_top_deterministic():
    run_top_case("tb_classes", "deterministic")


def test_top_time_sync():
    run_top_case("tb_classes", "time_sync")
