"""Receive-side slot classes, written from the flit format and replay specifications."""
import zlib

SLOTS, SLOT_BITS, HALF_BYTES = 15, 128, 124
SC_IDLE, SC_AW, SC_AR, SC_BDESC, SC_RDESC, SC_WDATA, SC_RDATA, SC_DET = 0, 1, 2, 3, 4, 5, 6, 12
RUN_IDLE, RUN_CTRL, RUN_WRITE, RUN_RSP = 0, 1, 2, 3
KIND_NULL, KIND_SEQ, KIND_TIME = 0, 1, 2


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def header_of(content):
    return {
        "kind": field(content, 0, 2), "seq": field(content, 2, 8), "det": field(content, 28, 1),
        "b0": field(content, 46, 4), "b1": field(content, 50, 4),
        "t0": field(content, 54, 3), "t1": field(content, 57, 3), "t2": field(content, 60, 3),
    }


def slot_of(content, s):
    return field(content, 64 + SLOT_BITS * s, SLOT_BITS)


def run_of(hdr, s, used):
    if s < hdr["b0"]:
        return hdr["t0"]
    if s < hdr["b1"]:
        return hdr["t1"]
    if s < used:
        return hdr["t2"]
    return RUN_IDLE


class ResponseParse:
    """Slot classes of accepted flits, with the count of R data slots still owed."""

    def __init__(self):
        self.owed = 0

    def clear(self):
        self.owed = 0

    def classify(self, content, commit=True):
        hdr = header_of(content)
        seq = hdr["seq"]
        used = 14 if (hdr["det"] or seq % 4 == 0) else 15
        owed = self.owed
        classes = []
        for s in range(SLOTS):
            slot = slot_of(content, s)
            if s == 14 and used == 14:
                classes.append(SC_DET if hdr["det"] else SC_IDLE)
                continue
            run = run_of(hdr, s, used)
            if run == RUN_CTRL:
                kind = slot & 0xF
                classes.append(kind if kind in (SC_AW, SC_AR) else SC_IDLE)
            elif run == RUN_WRITE:
                classes.append(SC_WDATA)
            elif run == RUN_RSP:
                if owed:
                    classes.append(SC_RDATA)
                    owed -= 1
                else:
                    kind = slot & 0xF
                    if kind == 3:
                        classes.append(SC_BDESC)
                    elif kind == 4:
                        classes.append(SC_RDESC)
                        owed = field(slot, 116, 6)
                    else:
                        classes.append(SC_IDLE)
            elif run >= 4:
                classes.append(8 + run - 4)
            else:
                classes.append(SC_IDLE)
        if commit:
            self.owed = owed
        return classes


def pack_classes(classes):
    return sum(c << (4 * s) for s, c in enumerate(classes))


def beats_of(content):
    """The two 1024-bit beats of a flit, each half followed by its CRC-32."""
    raw = content.to_bytes(2 * HALF_BYTES, "little")
    beats = []
    for h in range(2):
        half = raw[HALF_BYTES * h:HALF_BYTES * (h + 1)]
        beats.append(int.from_bytes(half + zlib.crc32(half).to_bytes(4, "little"), "little"))
    return beats
