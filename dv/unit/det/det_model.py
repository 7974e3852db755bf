"""Reference model of the deterministic class, from the specification."""
from collections import deque

M32 = (1 << 32) - 1
FRACTION = 1 << 12        # tm_mono units in 1/16 ns
PER_CYCLE = 48            # 1/16 ns in one nominal cycle
L_DEFAULT = 96
L_MIN = 32
COMMIT_HOLD = 1024
BUFFER = 32


def signed32(value):
    value &= M32
    return value - (1 << 32) if value >> 31 else value


def signed16(value):
    value &= 0xFFFF
    return value - (1 << 16) if value >> 15 else value


def sixteenths(tm):
    return (tm >> 12) & M32


def rounded_up(tm):
    return ((tm + FRACTION - 1) >> 12) & M32


def reached(tm, deadline):
    return signed32(sixteenths(tm) - deadline) >= 0


class CommitModel:
    """Committed L of one die, one call of cycle() per clock cycle."""

    def __init__(self):
        self.l_active = L_DEFAULT
        self.last_take = -COMMIT_HOLD
        self.pending = None
        self.apply = False

    def cycle(self, k, pulse, shadow):
        """Return (L in use, apply) for cycle k, then take the pulse of cycle k."""
        in_use, apply = self.l_active, self.apply
        free = k - self.last_take >= COMMIT_HOLD
        take = None
        if pulse and free:
            take = max(shadow, L_MIN)
        elif pulse:
            self.pending = max(shadow, L_MIN)
        elif self.pending is not None and free:
            take = self.pending
        self.apply = take is not None
        if take is not None:
            self.pending = None
            self.l_active = take
            self.last_take = k
        return in_use, apply


class SendModel:
    """Launch stamp and full deadline of each accepted message."""

    def __init__(self):
        self.queue = deque()

    def accept(self, k, tm, msg, l_use):
        launch = rounded_up(tm)
        entry = {"msg": msg, "accept": k, "launch": launch,
                 "deadline": (launch + l_use * PER_CYCLE) & M32, "l": l_use}
        self.queue.append(entry)
        return entry


class ReleaseModel:
    """Deadline recovery, commit rule and slack of the release buffer."""

    def __init__(self):
        self.commit_time = 0
        self.span_old = L_DEFAULT * PER_CYCLE
        self.span_new = L_DEFAULT * PER_CYCLE
        self.pending = deque()
        self.slack_min = 0xFFFF

    def arrive(self, k, tm, msg, launch16, late, tag=None):
        now = sixteenths(tm)
        delta = signed16(now - launch16)
        if late:
            deadline, slack = now, 0
        else:
            launch = (now - delta) & M32
            span = self.span_old if signed32(launch - self.commit_time) < 0 else self.span_new
            deadline = (launch + span) & M32
            slack = max(0, span - delta) // PER_CYCLE
        self.slack_min = min(self.slack_min, slack)
        entry = {"msg": msg, "arrive": k, "deadline": deadline, "late_in": late, "tag": tag}
        self.pending.append(entry)
        return entry

    def apply(self, tm, l_active):
        self.commit_time = rounded_up(tm)
        self.span_old = self.span_new
        self.span_new = l_active * PER_CYCLE

    def flush(self, k):
        while self.pending and self.pending[0]["arrive"] <= k:
            self.pending.popleft()


def first_due(history, deadline, start):
    """First cycle from start on whose time is at or after the deadline, or None."""
    for j in range(max(start, 0), len(history)):
        if reached(history[j], deadline):
            return j
    return None
