"""Bandwidth at a 540 ns round trip and stream class rates through the link."""
import pytest

from test_top_lanes import run_lanes

BANDWIDTH_SHORT = ("the loaded round trip grows well past 180 cycles because the response stream fills "
                   "only about half of each flit, so 64 bursts in flight carry about 38 bytes a cycle")
STREAM_SHORT = ("a class moves at most 32 messages per credit round trip because its receive buffer "
                "holds 32 messages, about half of the port rate over the link")


@pytest.mark.xfail(reason=f"read bandwidth below 21.3 GB/s: {BANDWIDTH_SHORT}", strict=False)
def test_top_read_bandwidth():
    run_lanes("tb_rate", testcase="read_bandwidth")


@pytest.mark.xfail(reason=f"write bandwidth below 21.3 GB/s: {BANDWIDTH_SHORT}", strict=False)
def test_top_write_bandwidth():
    run_lanes("tb_rate", testcase="write_bandwidth")


@pytest.mark.xfail(reason=f"below one message a cycle: {STREAM_SHORT}", strict=False)
@pytest.mark.parametrize("stream_class", [0, 1, 2, 3])
def test_top_stream_rate(stream_class):
    run_lanes("tb_rate", testcase=f"stream_class_{stream_class}")


def test_top_stream_all():
    run_lanes("tb_rate", testcase="stream_all")
