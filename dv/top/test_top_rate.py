"""Bandwidth at a 540 ns round trip and stream class rates through the link."""
import pytest

from test_top_lanes import run_lanes


def test_top_read_bandwidth():
    run_lanes("tb_rate", testcase="read_bandwidth")


def test_top_write_bandwidth():
    run_lanes("tb_rate", testcase="write_bandwidth")


@pytest.mark.parametrize("stream_class", [0, 1, 2, 3])
def test_top_stream_rate(stream_class):
    run_lanes("tb_rate", testcase=f"stream_class_{stream_class}")


def test_top_stream_all():
    run_lanes("tb_rate", testcase="stream_all")
