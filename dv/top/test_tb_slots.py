"""Slot decoder of the flit monitor against flits built here from the flit format."""
import zlib

from abd_tb_slots import SlotDecoder, aw_slots

CONTROL, WRITE, RESPONSE = 1, 2, 3


def beats(seq, runs, slots, det=None):
    """Two beats of a sequenced flit with runs given as (end, type), up to three."""
    last = 14 if det is not None or seq % 4 == 0 else 15
    runs = list(runs) + [(last, 0)] * (3 - len(runs))
    header = 1 | seq << 2 | runs[0][0] << 46 | runs[1][0] << 50
    header |= runs[0][1] << 54 | runs[1][1] << 57 | runs[2][1] << 60
    slots = list(slots) + [0] * (15 - len(slots))
    if det is not None:
        header |= 1 << 28
        slots[14] = det
    content = header.to_bytes(8, "little") + b"".join(s.to_bytes(16, "little") for s in slots)
    halves = [content[:124], content[124:]]
    return [int.from_bytes(h + zlib.crc32(h).to_bytes(4, "little"), "little") for h in halves]


def aw(addr, length, size, burst=1, strobes=False):
    return 1 | addr << 18 | length << 82 | size << 90 | burst << 93 | int(strobes) << 127


def ar(addr):
    return 2 | addr << 18 | 3 << 82 | 6 << 90 | 1 << 93


def rdesc(entries, follow):
    return 4 | entries << 4 | follow << 116


def bdesc(entries):
    return 3 | entries << 4


DATA = 0x5A5A5A5A5A5A5A5A5A5A5A5A5A5A5A5A


def test_packed_burst_sizes():
    # Four beats of 64 bytes at 0x1010: 48 + 3 * 64 = 240 bytes, 15 slots
    assert aw_slots(aw(0x1010, 3, 6)) == (15, 0)
    assert aw_slots(aw(0x1010, 3, 6, strobes=True)) == (15, 2)
    # Two beats of 4 bytes at 0x1006: 2 + 4 bytes, one slot
    assert aw_slots(aw(0x1006, 1, 2)) == (1, 0)
    # Sixteen FIXED beats of 8 bytes at 0x2003: 5 bytes each
    assert aw_slots(aw(0x2003, 15, 3, burst=0)) == (5, 0)


def test_response_runs():
    decoder = SlotDecoder()
    first = [aw(0x1010, 3, 6, strobes=True), ar(0x4000),
             rdesc(2, 3), DATA, DATA, DATA, bdesc(3), rdesc(1, 2), DATA,
             DATA, DATA, DATA, DATA, DATA, DATA]
    decoder.flit(*beats(1, [(2, CONTROL), (9, RESPONSE), (15, WRITE)], first), cycle=10)
    assert not decoder.errors, decoder.errors
    # AW and AR, four R data, W waits for nothing because its AW came first
    assert decoder.payload_between(10, 10) == 2 + 4 + 6
    assert decoder.remaining == 1

    # Nine more W data and two strobe slots, the last R data slot, a stream run
    second = [DATA] * 11 + [DATA] + [DATA] * 2
    decoder.flit(*beats(2, [(11, WRITE), (12, RESPONSE), (14, 5)], second, det=DATA), cycle=12)
    assert not decoder.errors, decoder.errors
    assert decoder.counts["wdata"] == 15 and decoder.counts["wstrobe"] == 2
    assert decoder.payload_between(12, 12) == 9 + 1 + 2 + 1
    assert decoder.remaining == 0

    # A replay of flit 1 counts nothing
    decoder.flit(*beats(1, [(2, CONTROL), (9, RESPONSE), (15, WRITE)], first), cycle=14)
    assert decoder.counts["replayed"] == 1
    assert decoder.payload_between(0, 20) == 12 + 13


def test_write_data_before_its_aw():
    decoder = SlotDecoder()
    decoder.flit(*beats(1, [(15, WRITE)], [DATA] * 15), cycle=4)
    assert decoder.payload_between(0, 100) == 0
    decoder.flit(*beats(2, [(1, CONTROL)], [aw(0x1010, 3, 6, strobes=True)]), cycle=6)
    # The AW sorts the waiting slots: all 15 are data, counted at the cycle of their flit
    assert decoder.payload_between(4, 4) == 15
    assert decoder.payload_between(6, 6) == 1
    assert not decoder.errors


def test_response_run_errors():
    decoder = SlotDecoder()
    decoder.flit(*beats(1, [(2, RESPONSE)], [rdesc(1, 1), DATA]), cycle=1)
    assert not decoder.errors
    # R data where a descriptor is due
    decoder.flit(*beats(2, [(1, RESPONSE)], [DATA]), cycle=3)
    assert decoder.errors
    # FOLLOW beyond 60 and a descriptor in a control run
    decoder = SlotDecoder()
    decoder.flit(*beats(1, [(1, RESPONSE), (2, CONTROL)], [rdesc(1, 61), bdesc(1)]), cycle=1)
    assert len(decoder.errors) == 2


def test_descriptor_in_control_run_is_an_error():
    decoder = SlotDecoder()
    decoder.flit(*beats(0, [(2, CONTROL)], [aw(0x1000, 0, 6), bdesc(2)]), cycle=2)
    assert decoder.errors
    assert decoder.counts["reserved"] == 1


def test_sequence_gap_is_an_error():
    decoder = SlotDecoder()
    decoder.flit(*beats(1, [], []), cycle=1)
    decoder.flit(*beats(9, [], []), cycle=3)
    assert decoder.errors
