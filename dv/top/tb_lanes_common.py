"""Link-level helpers for the lane tests: registers, expected lane maps, timed monitors and sideband faults."""
import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from abd_tb_channel import LANE_BITS, LANE_MASK, LANES
from abd_tb_cover import cover
from abd_tb_env import SIDES, TbEnv
from abd_tb_flit import KIND_SEQ, FlitMonitor, looks_like_marker

# Registers
R_CTRL = 0x004
R_STATUS = 0x008
R_TX_MAP = 0x00C
R_RX_MAP = 0x010
R_IRQ_STATUS = 0x040
R_IRQ_ENABLE = 0x044
R_STAT_CRC_ERR = 0x200
R_STAT_REPLAY = 0x208
R_STAT_TIMEOUT = 0x20C
R_STAT_RETRAIN = 0x210
R_STAT_REPAIR = 0x214
R_STAT_SB_ERR = 0x218
R_STAT_FLITS = 0x224
R_STAT_PAYLOAD = 0x228
R_STAT_MARKER_ERR = 0x22C
R_STAT_TRAIN_FAIL = 0x230

STATS = {
    "crc_err": R_STAT_CRC_ERR,
    "replay": R_STAT_REPLAY,
    "timeout": R_STAT_TIMEOUT,
    "retrain": R_STAT_RETRAIN,
    "repair": R_STAT_REPAIR,
    "sb_err": R_STAT_SB_ERR,
    "flits": R_STAT_FLITS,
    "payload": R_STAT_PAYLOAD,
    "marker_err": R_STAT_MARKER_ERR,
    "train_fail": R_STAT_TRAIN_FAIL,
}

CTRL_RETRAIN = 1 << 1
STATUS_TX_WIDTH8 = 1 << 6
STATUS_RX_WIDTH8 = 1 << 7
STATUS_TX_REVERSED = 1 << 8
STATUS_RX_REVERSED = 1 << 9
IRQ_RETRAIN = 1 << 3

LS_ACTIVE = 5
ALL_LANES = (1 << LANES) - 1


def expected_maps(dead, reverse):
    """Receive map, far transmit map and width for a set of dead receive lanes.

    The receiver takes the lowest-numbered good receive lanes, 16 of them or 8.
    Receive lane ``l`` carries transmit lane ``17 - l`` on a reversed link.
    """
    good = [lane for lane in range(LANES) if lane not in dead]
    width = 16 if len(good) >= 16 else 8
    used = good[:width]
    rx_map = sum(1 << lane for lane in used)
    tx_map = sum(1 << (LANES - 1 - lane if reverse else lane) for lane in used)
    return rx_map, tx_map, width == 8


class LinkEnv(TbEnv):
    """The shared two-die environment with register views of the link."""

    async def write_reg(self, side, address, value):
        await self.apb[side].write(address, value)

    async def stats(self, side):
        return {name: await self.read_reg(side, address) for name, address in STATS.items()}

    async def link_view(self, side):
        status = await self.read_reg(side, R_STATUS)
        return dict(state=status & 0xF, status=status,
                    tx_map=await self.read_reg(side, R_TX_MAP) & ALL_LANES,
                    rx_map=await self.read_reg(side, R_RX_MAP) & ALL_LANES)

    async def wait_active(self, limit, poll=16, sides=SIDES):
        """Cycles of die a until every die in ``sides`` reads ACTIVE in one round of STATUS reads."""
        start = self.cycles["a"]
        while True:
            states = [await self.link_state(side) for side in sides]
            if all(state == LS_ACTIVE for state in states):
                return self.cycles["a"] - start
            if self.cycles["a"] - start > limit:
                self._fail(f"link not ACTIVE within {limit} cycles, states {states}")
            await self.wait_cycles(poll)

    async def check_direction(self, sender, dead, reverse):
        """STATUS, TX_MAP and RX_MAP of one direction against the map rule."""
        receiver = "b" if sender == "a" else "a"
        rx_map, tx_map, width8 = expected_maps(dead, reverse)
        far = await self.link_view(receiver)
        near = await self.link_view(sender)
        self.log.info("%s to %s: RX_MAP %#07x TX_MAP %#07x STATUS rx %#x tx %#x", sender, receiver,
                      far["rx_map"], near["tx_map"], far["status"], near["status"])
        problems = []
        if far["rx_map"] != rx_map:
            problems.append(f"RX_MAP of {receiver} {far['rx_map']:#07x}, expected {rx_map:#07x}")
        if near["tx_map"] != tx_map:
            problems.append(f"TX_MAP of {sender} {near['tx_map']:#07x}, expected {tx_map:#07x}")
        if bool(far["status"] & STATUS_RX_WIDTH8) != width8:
            problems.append(f"STATUS of {receiver} receive width8 {not width8}, expected {width8}")
        if bool(near["status"] & STATUS_TX_WIDTH8) != width8:
            problems.append(f"STATUS of {sender} transmit width8 {not width8}, expected {width8}")
        if bool(far["status"] & STATUS_RX_REVERSED) != reverse:
            problems.append(f"STATUS of {receiver} receive reversed, expected {reverse}")
        if bool(near["status"] & STATUS_TX_REVERSED) != reverse:
            problems.append(f"STATUS of {sender} transmit reversed, expected {reverse}")
        if problems:
            self._fail("; ".join(problems))
        cover("lanes_8" if width8 else "lanes_16")
        if reverse:
            cover("lanes_reversed")

    async def check_links(self, dead, reverse):
        """Both directions, with ``dead`` and ``reverse`` keyed by sending die."""
        for side in SIDES:
            await self.check_direction(side, dead[side], reverse[side])


class TimedFlitMonitor(FlitMonitor):
    """Flit monitor that stamps every flit with the sending die's cycle count."""

    def __init__(self, env, side):
        super().__init__(env.channel[side].name)
        self.env = env
        self.side = side

    def _record(self, fields, second_ok):
        super()._record(fields, second_ok)
        if self.flits and self.flits[-1] is fields:
            fields["now"] = self.env.cycles[self.side]

    def seq_cycles(self, after=0):
        return [f["now"] for f in self.flits if f["kind"] == KIND_SEQ and f.get("now", 0) >= after]


class MarkerHits:
    """Flips one bit of one lane in chosen alignment markers, before the channel impairments.

    Every ``spacing``-th marker after ``start`` is hit on one lane of ``lanes``,
    so no lane ever sees two bad markers in a row.
    """

    def __init__(self, rng, lanes, spacing=4):
        self.rng = rng
        self.lanes = list(lanes)
        self.spacing = spacing
        self.armed = False
        self.markers = 0
        self.hits = []

    def observe(self, word, index):
        if not looks_like_marker(word & LANE_MASK):
            return word
        if not all(looks_like_marker((word >> (LANE_BITS * lane)) & LANE_MASK) for lane in range(1, LANES)):
            return word
        self.markers += 1
        if not self.armed or self.markers % self.spacing:
            return word
        lane = self.rng.choice(self.lanes)
        bit = self.rng.randrange(LANE_BITS)
        self.hits.append((index, lane, bit))
        return word ^ (1 << (LANE_BITS * lane + bit))

    def summary(self):
        return f"{len(self.hits)} markers hit out of {self.markers} seen"


class SidebandFault:
    """Cuts one sideband direction for a chosen frame, whole (lost) or in part (corrupted).

    The cut holds the receive line high, so a frame is corrupted only where it
    has a low bit under the cut. The fault records whether that happened.
    """

    def __init__(self, env, sender, bit_time=4):
        self.env = env
        self.sender = sender
        self.line = env.dut.sb_a_to_b if sender == "a" else env.dut.sb_b_to_a
        self.cut = env.dut.sb_cut_ab if sender == "a" else env.dut.sb_cut_ba
        self.clock = env.clock[sender]
        self.bit_time = bit_time
        self.frames = 0
        self.events = []

    async def run(self, frame, mode):
        """Watch frames from the sender and damage frame number ``frame`` (0 is the first)."""
        frame_cycles = 74 * self.bit_time

        # The line is undefined until reset has been sampled, and it is low in the break
        # after reset, so counting starts when the break is over
        while self.env.in_reset[self.sender]:
            await RisingEdge(self.clock)
        while int(self.line.value) == 0:
            await RisingEdge(self.clock)
        idle = True
        while True:
            await RisingEdge(self.clock)
            level = int(self.line.value)
            if idle and level == 0:
                if self.frames == frame:
                    break
                self.frames += 1
                idle = False
                await self.env.wait_cycles(frame_cycles - 2, self.sender)
            elif not idle and level == 1:
                idle = True
        start = self.env.cycles[self.sender]
        low_under_cut = False
        if mode == "lost":
            # Release the cut inside the stop bit, so a frame that follows at once is left whole
            self.cut.value = 1
            for _ in range(frame_cycles - self.bit_time + 1):
                await RisingEdge(self.clock)
            low_under_cut = True
        else:
            # Cut 24 data bits, well clear of the start bit
            for _ in range(8 * self.bit_time):
                await RisingEdge(self.clock)
            self.cut.value = 1
            for _ in range(24 * self.bit_time):
                await RisingEdge(self.clock)
                low_under_cut |= int(self.line.value) == 0
        self.cut.value = 0
        self.events.append((frame, mode, start, low_under_cut))
        self.env.log.info("sideband %s: frame %d %s at cycle %d (damaged %s)", self.sender, frame, mode,
                          start, low_under_cut)
        return low_under_cut


SB_TYPES = {0x1: "sbinit req", 0x2: "sbinit rsp", 0x3: "test req", 0x4: "test rsp", 0x5: "map req",
            0x6: "map rsp", 0x7: "aligned req", 0x8: "aligned rsp", 0x9: "reg req", 0xA: "reg rsp",
            0xB: "error"}


class SidebandLog:
    """Decodes the frames on one sideband direction, sampling each bit in its middle."""

    def __init__(self, env, sender, bit_time=4):
        self.env = env
        self.sender = sender
        self.line = env.dut.sb_a_to_b if sender == "a" else env.dut.sb_b_to_a
        self.clock = env.clock[sender]
        self.bit_time = bit_time
        self.frames = []
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await FallingEdge(self.line)
            start = self.env.cycles[self.sender]
            await ClockCycles(self.clock, self.bit_time // 2)
            if int(self.line.value):
                continue
            bits = []
            for _ in range(73):
                await ClockCycles(self.clock, self.bit_time)
                bits.append(int(self.line.value))
            message = int("".join(map(str, bits[:64])), 2)
            kind = SB_TYPES.get(message >> 60, f"type {message >> 60:#x}")
            if not bits[72]:
                await ClockCycles(self.clock, self.bit_time)
                if not int(self.line.value):
                    kind = "break"
                    message = 0
            self.frames.append((start, kind, message >> 59 & 1, message))

    def since(self, cycle):
        return [f"{start} {kind} tag {tag}" for start, kind, tag, _ in self.frames if start >= cycle]
