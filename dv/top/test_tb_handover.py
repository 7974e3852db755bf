"""Hand-over probe of the deterministic load tests against scripted packer ports."""
import logging

from abd_tb_flit import KIND_SEQ, KIND_TIME
from abd_tb_handover import SIGNALS, HandOverProbe


class Value:
    def __init__(self):
        self.value = 0

    def get(self):
        return self.value


class Script:
    """Packer and replay unit ports of one die, one dict of values per cycle."""

    def __init__(self):
        self.signals = {name: Value() for name in SIGNALS}
        self.probe = HandOverProbe("a", self.signals)
        self.edge = 0

    def cycle(self, **values):
        for name, signal in self.signals.items():
            signal.value = values.get(name, 1 if name == "rp_flit_ready" else 0)
        self.probe.step(self.edge, 0)
        self.edge += 1

    def accept(self, deadline, **values):
        self.cycle(dt_valid=1, pk_dt_ready=1, dt_deadline=deadline, **values)

    def hand_over(self, deadline=0, kind=KIND_SEQ, **values):
        self.cycle(pk_flit_valid=1, pk_flit_kind=kind, pk_flit_deadline=deadline, **values)

    def idle(self, cycles, **values):
        for _ in range(cycles):
            self.cycle(**values)

    def evaluate(self, expected):
        """Functional problems and the breach of the bound, in one list."""
        self.probe.finish()
        problems = self.probe.evaluate(logging.getLogger("test"), expected)
        return problems + ([self.probe.breach] if self.probe.breach else [])


def waits(probe):
    return [m.handed - m.accepted for m in probe.messages]


def test_handover_within_bound():
    script = Script()
    script.accept(0x100)
    script.idle(3)
    script.hand_over()
    script.hand_over(0x100)
    script.accept(0x200)
    script.idle(7)
    script.hand_over(0x200)
    assert waits(script.probe) == [5, 8]
    assert script.evaluate(2) == []


def test_handover_breach_fails():
    script = Script()
    script.accept(0x100)
    script.idle(8)
    script.hand_over(0x100)
    problems = script.evaluate(1)
    assert len(problems) == 1 and "up to 9 cycles" in problems[0]


def test_handover_held_replay_unit_excluded():
    script = Script()
    script.accept(0x100)
    script.idle(2)
    script.idle(30, rp_flit_ready=0)
    script.hand_over(0x100)
    assert waits(script.probe) == [33]
    assert script.evaluate(1) == []


def test_handover_time_flit_excluded():
    script = Script()
    script.accept(0x100)
    script.idle(3)
    script.hand_over(kind=KIND_TIME)
    script.idle(5)
    script.hand_over(0x100)
    assert script.evaluate(1) == []


def test_handover_steady_flow_checked():
    """rp_flit_ready low every second cycle is the replay unit at its rate, so a late message fails."""
    script = Script()
    script.accept(0x100)
    for _ in range(5):
        script.cycle(rp_flit_ready=0)
        script.hand_over()
    script.hand_over(0x100)
    assert waits(script.probe) == [11]
    assert len(script.evaluate(1)) == 1


def test_handover_first_only_and_order():
    script = Script()
    script.accept(0x100)
    script.hand_over(0x300)
    script.hand_over(0x100)
    script.hand_over(0x100)
    problems = script.evaluate(1)
    assert len(problems) == 1 and "0x300" not in problems[0] and str(0x300) in problems[0]


def test_handover_eight_lanes_after_retrain():
    """After a retrain to 8 lanes the first two flits may be planned at 16 lanes, so waits then are not checked."""
    script = Script()
    script.hand_over()
    script.idle(20, rp_flit_ready=0, ls_tx_width8=1)
    script.accept(0x100, ls_tx_width8=1)
    script.idle(2, ls_tx_width8=1)
    script.hand_over(ls_tx_width8=1)
    script.idle(3, ls_tx_width8=1)
    script.hand_over(ls_tx_width8=1)
    script.idle(3, ls_tx_width8=1)
    script.hand_over(0x100, ls_tx_width8=1)
    script.accept(0x200, ls_tx_width8=1)
    script.idle(4, ls_tx_width8=1)
    script.hand_over(0x200, ls_tx_width8=1)
    assert waits(script.probe) == [11, 5]
    problems = script.evaluate(2)
    assert len(problems) == 1 and "up to 5 cycles" in problems[0]


def test_handover_deadline_zero():
    script = Script()
    script.accept(0)
    script.hand_over()
    script.hand_over(0, pk_flit_data=1 << 28)
    assert waits(script.probe) == [2]
    assert script.evaluate(1) == []
