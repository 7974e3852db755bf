"""Reference model of the stream bridge, from the stream port specification."""
from collections import deque

CLASSES = 4
MSG_SLOTS = 4
SLOT_BITS = 128
BUFFER_MSGS = 128
SC_ST0 = 8


def message_slots(message):
    """Slot k of a 64-byte message holds its bytes 16k to 16k+15."""
    mask = (1 << SLOT_BITS) - 1
    return [(message >> (SLOT_BITS * k)) & mask for k in range(MSG_SLOTS)]


def join_slots(slots):
    value = 0
    for k, slot in enumerate(slots):
        value |= slot << (SLOT_BITS * k)
    return value


class SendModel:
    """Send side of one class: messages accepted at the slave port and slots the packer took."""

    def __init__(self):
        self.accepted = deque()
        self.partial = []
        self.sent = 0

    def accept(self, message):
        self.accepted.append(message)

    def take(self, slots):
        """Slots taken by the packer, in order. Returns an error string or None."""
        for slot in slots:
            self.partial.append(slot)
            if len(self.partial) == MSG_SLOTS:
                if not self.accepted:
                    return "message taken that was never accepted"
                want = self.accepted.popleft()
                got = join_slots(self.partial)
                self.partial = []
                if got != want:
                    return f"message {self.sent} differs: got {got:#x} want {want:#x}"
                self.sent += 1
        return None

    def flush(self):
        """The packer drops what it took, so the head message is offered again from slot 0."""
        self.partial = []

    def expected_head_slots(self):
        if not self.accepted:
            return None
        return message_slots(self.accepted[0])[len(self.partial):]


class ReceiveModel:
    """Receive side of one class: slot assembly, delivery order and the used count."""

    def __init__(self):
        self.partial = []
        self.complete = deque()
        self.count_from = deque()   # cycle from which each complete message counts as used
        self.delivered = 0
        self.lost_partials = 0

    def slot(self, value, slot_index, cycle):
        self.partial.append(value)
        if len(self.partial) == MSG_SLOTS:
            self.complete.append(join_slots(self.partial))
            self.count_from.append(cycle + (2 if slot_index < 8 else 3))
            self.partial = []

    def flush(self):
        if self.partial:
            self.lost_partials += 1
        self.partial = []

    def held(self):
        return len(self.complete)

    def used(self, cycle):
        return sum(1 for c in self.count_from if c <= cycle)

    def deliver(self, value):
        if not self.complete:
            return "delivery with nothing complete"
        want = self.complete.popleft()
        self.count_from.popleft()
        self.delivered += 1
        if value != want:
            return f"delivery {self.delivered - 1} differs: got {value:#x} want {want:#x}"
        return None
