"""Packer first run: the deficit bounds it only while another source could fill the rest."""
import os

import cocotb

import abd_runner
from packer_model import CLASSES, SOURCES, SRC_ST0, SRC_W
from test_packer import Config, start

HERE = os.path.dirname(__file__)
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def first_run_beside_short_source(dut):
    """A W burst of 5 to 8 slots beside one stream message leaves in one flit, whichever source goes first.

    The message cannot fill the slots that a W run cut to its deficit would leave, so W must place all it
    has. Cutting it anyway leaves the rest of the burst, too short to fill the flit as a third run, for
    the next flit.
    """
    cfg = Config(rate=[0.0] * SOURCES, offer=[1.0] * SOURCES, saturate=[True] * SOURCES, ready=1.0,
                 return_rate=1.0, credits=[1000] * CLASSES)
    env = await start(dut, cfg, 41)

    # Burst and message offered whole in the same cycle
    for burst in range(24):
        length = 5 + burst % 4
        stream = (burst // 4) % 4
        for _ in range(length):
            env.q_w.append((env._slot(), False))
        for _ in range(4):
            env.q_st[stream].append(env._slot())
        mark = len(env.flits)
        await env.drain()

        flits = [(res.per_source[SRC_W], res.per_source[SRC_ST0 + stream]) for res in env.flits[mark:]]
        with_w = [w for w, _ in flits if w]
        assert with_w == [length], \
            f"burst {burst}: {length} W slots beside stream {stream} left as {flits} (W, stream) per flit"


def test_packer_first_run():
    abd_runner.run(
        toplevel="abd_packer",
        test_module="test_packer_first_run",
        filelists=["abd_packer.f"],
        test_dir=HERE,
        build_name="packer_first_run",
        extra_sources=[os.path.join(ROOT, "rtl", "checkers", "abd_packer_chk.sv")],
    )
