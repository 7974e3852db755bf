"""Packer arbitration: debt held by an idle source."""
import os

import cocotb

import abd_runner
from packer_model import CLASSES, SOURCES
from test_packer import Config, start

HERE = os.path.dirname(__file__)
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))

DEBT_FLOOR = 64


def placed(flits):
    total = [0] * SOURCES
    for res in flits:
        for s in range(SOURCES):
            total[s] += res.per_source[s]
    return total


@cocotb.test(timeout_time=200, timeout_unit="us")
async def debt_kept_while_idle(dut):
    """A source driven to the debt floor, idle while others run, gets nothing more until it repays."""
    debtor, others = 4, (3, 6)
    weights = [1] * SOURCES
    for s in others:
        weights[s] = 3
    cfg = Config(rate=[0.0] * SOURCES, offer=[1.0] * SOURCES, weights=weights, ready_pattern=[1, 0],
                 return_rate=1.0, credits=[1000] * CLASSES)
    env = await start(dut, cfg, 31)

    # Debtor alone
    cfg.saturate = [s == debtor for s in range(SOURCES)]
    await env.run(cycles=300, drain=False)
    cfg.saturate = [False] * SOURCES
    await env.drain()
    alone = placed(env.flits)[debtor]
    dut._log.info("debtor alone: %d slots in %d flits", alone, len(env.flits))

    # Debtor idle
    mark = len(env.flits)
    cfg.saturate = [s in others for s in range(SOURCES)]
    await env.run(cycles=800, drain=False)
    idle = placed(env.flits[mark:])
    dut._log.info("debtor idle: others placed %s", [idle[s] for s in others])

    # Debtor busy again
    mark = len(env.flits)
    cfg.saturate[debtor] = True
    await env.run(cycles=1500, drain=False)
    share = weights[debtor] / sum(weights[s] for s in (debtor, *others))

    # A grant may overdraw by up to a flit to fill it, so we allow a quantum and a flit over the share
    slack = 4 * weights[debtor] + 15
    got = total = 0
    for index, res in enumerate(env.flits[mark:]):
        got += res.per_source[debtor]
        total += res.filled
        allowed = max(0.0, share * total - DEBT_FLOOR) + slack
        assert got <= allowed, \
            f"flit {index}: debtor placed {got} of {total} slots, allowed {allowed:.1f}"

    owed = share * total - DEBT_FLOOR
    dut._log.info("debtor busy: %d of %d slots, %.1f expected", got, total, owed)
    assert abs(got - owed) <= 0.2 * share * total, f"debtor placed {got} of {total}, expected {owed:.1f}"


def test_packer_debt():
    abd_runner.run(
        toplevel="abd_packer",
        test_module="test_packer_debt",
        filelists=["abd_packer.f"],
        test_dir=HERE,
        build_name="packer_debt",
        extra_sources=[os.path.join(ROOT, "rtl", "checkers", "abd_packer_chk.sv")],
    )
