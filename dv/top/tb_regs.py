"""Register map, interrupts and the remote window checked from the ports against the register table."""
import random

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from abd_tb_axi import INCR, Burst, Sig, fill_write
from abd_tb_channel import ReadyGaps
from abd_tb_det import quiet_none
from abd_tb_env import SIDES, RandomTraffic, TbEnv, watchdog
from abd_tb_flit import KIND_SEQ, FlitMonitor
from abd_tb_model import other

# Register table: name, offset, access, reset value (None for a status input), readable bits
RO, RW, W1C, WO, CMD = "RO", "RW", "W1C", "WO", "CMD"
TABLE = [
    ("ID", 0x000, RO, 0xABD20100, 0xFFFFFFFF),
    ("CTRL", 0x004, RW, 0x00000000, 0x00000001),
    ("STATUS", 0x008, RO, None, 0x000007FF),
    ("TX_MAP", 0x00C, RO, None, 0x0003FFFF),
    ("RX_MAP", 0x010, RO, None, 0x0003FFFF),
    ("DET_L", 0x014, RW, 0x00006060, 0x0000FFFF),
    ("DET_COMMIT", 0x018, CMD, 0x00000000, 0x00000000),
    ("ARB_WEIGHT", 0x01C, RW, 0x01111111, 0x0FFFFFFF),
    ("MARKER_PERIOD", 0x020, RW, 0x00000100, 0x0000FFFC),
    ("SB_BIT_TIME", 0x024, RW, 0x00000004, 0x000000FF),
    ("REPLAY_TIMEOUT", 0x028, RW, 0x00000100, 0x0000FFFF),
    ("REPLAY_LIMIT", 0x02C, RW, 0x00000308, 0x00000FFF),
    ("SYNC_INTERVAL", 0x030, RW, 0x00000100, 0x0000FFFF),
    ("SERVO_GAIN", 0x034, RW, 0x00000042, 0x000000FF),
    ("SERVO_STEP", 0x038, RW, 0x00000000, 0xFFFFFFFF),
    ("LANE_FAIL_LIMIT", 0x03C, RW, 0x00000003, 0x0000000F),
    ("IRQ_STATUS", 0x040, W1C, 0x00000000, 0x000007FF),
    ("IRQ_ENABLE", 0x044, RW, 0x00000000, 0x000007FF),
    ("TIME_INC", 0x048, RW, 0x03000000, 0xFFFFFFFF),
    ("TIME_CTRL", 0x04C, CMD, 0x00000000, 0x00000000),
    ("TIME_VALUE_LO", 0x050, RW, 0x00000000, 0xFFFFFFFF),
    ("TIME_VALUE_HI", 0x054, RW, 0x00000000, 0xFFFFFFFF),
    ("TIME_NOW_LO", 0x058, RO, None, 0xFFFFFFFF),
    ("TIME_NOW_HI", 0x05C, RO, 0x00000000, 0xFFFFFFFF),
    ("TIME_OFFSET", 0x060, RO, None, 0xFFFFFFFF),
    ("EVT_CTRL", 0x070, RW, 0x00000000, 0x00000007),
    ("EVT_STATUS", 0x074, RO, 0x00000000, 0x000000FF),
    ("EVT_TIME_LO", 0x080, RW, 0x00000000, 0xFFFFFFFF),
    ("EVT_TIME_HI", 0x084, RW, 0x00000000, 0xFFFFFFFF),
    ("SCRATCH", 0x090, RW, 0x00000000, 0xFFFFFFFF),
    ("STAT_CRC_ERR", 0x200, RO, 0, 0xFFFFFFFF),
    ("STAT_NAK_SENT", 0x204, RO, 0, 0xFFFFFFFF),
    ("STAT_REPLAY", 0x208, RO, 0, 0xFFFFFFFF),
    ("STAT_TIMEOUT", 0x20C, RO, 0, 0xFFFFFFFF),
    ("STAT_RETRAIN", 0x210, RO, 0, 0xFFFFFFFF),
    ("STAT_REPAIR", 0x214, RO, 0, 0xFFFFFFFF),
    ("STAT_SB_ERR", 0x218, RO, 0, 0xFFFFFFFF),
    ("STAT_DET_LATE", 0x21C, RO, 0, 0xFFFFFFFF),
    ("STAT_DET_SLACK", 0x220, RO, 0x0000FFFF, 0x0000FFFF),
    ("STAT_FLITS", 0x224, RO, 0, 0xFFFFFFFF),
    ("STAT_PAYLOAD", 0x228, RO, 0, 0xFFFFFFFF),
    ("STAT_MARKER_ERR", 0x22C, RO, 0, 0xFFFFFFFF),
    ("STAT_TRAIN_FAIL", 0x230, RO, 0, 0xFFFFFFFF),
    ("STAT_RSP_ERR", 0x234, RO, 0, 0xFFFFFFFF),
    ("STAT_BEAT_DROP", 0x238, RO, 0, 0xFFFFFFFF),
    ("STAT_RETRAIN_DROP", 0x23C, RO, 0, 0xFFFFFFFF),
    ("STAT_LINK_FAIL", 0x240, RO, 0, 0xFFFFFFFF),
    ("STAT_DET_DROP", 0x244, RO, 0, 0xFFFFFFFF),
    ("STAT_CLEAR", 0x2FC, WO, 0x00000000, 0x00000000),
    ("REMOTE_ADDR", 0x300, RW, 0x00000000, 0x00000FFF),
    ("REMOTE_WDATA", 0x304, RW, 0x00000000, 0xFFFFFFFF),
    ("REMOTE_CTRL", 0x308, CMD, 0x00000000, 0x0000001C),
    ("REMOTE_RDATA", 0x30C, RO, 0x00000000, 0xFFFFFFFF),
] + [(f"LANE_ERR{n}", 0x400 + 4 * n, RO, None, 0x0000FFFF) for n in range(18)]

REG = {name: offset for name, offset, *_ in TABLE}
ENTRY = {name: (offset, access, reset, bits) for name, offset, access, reset, bits in TABLE}
MAPPED = {offset for _, offset, *_ in TABLE}
COUNTERS = [name for name in REG if name.startswith("STAT_") and name not in ("STAT_CLEAR", "STAT_DET_SLACK")]

# Fields
CTRL_TIME_MASTER = 1 << 0
CTRL_RETRAIN = 1 << 1
STATUS_STATE = 0xF
STATUS_LINK_UP = 1 << 4
STATUS_FAILED = 1 << 5
STATUS_LOCKED = 1 << 10
LS_ACTIVE = 5
LS_FAILED = 7
DET_L_DEFAULT = 0x60
DET_L_MIN = 32
TIME_SET = 1 << 0
TIME_STEP = 1 << 1
EVT_ARM = 1 << 8
EVT_CANCEL = 1 << 9
REMOTE_GO = 1 << 0
REMOTE_WRITE = 1 << 1
REMOTE_BUSY = 1 << 2
REMOTE_DONE = 1 << 3
REMOTE_ERR = 1 << 4
REMOTE_FLAGS = REMOTE_BUSY | REMOTE_DONE | REMOTE_ERR

# Interrupt sources, with the counter that counts the same event where there is one
IRQ_LINK_UP = 1 << 0
IRQ_LINK_LOST = 1 << 1
IRQ_TRAIN_FAIL = 1 << 2
IRQ_RETRAIN = 1 << 3
IRQ_TIMEOUT = 1 << 4
IRQ_DET_LATE = 1 << 5
IRQ_REPAIR = 1 << 6
IRQ_REMOTE_DONE = 1 << 7
IRQ_RSP_ERR = 1 << 8
IRQ_NO_PROGRESS = 1 << 9
IRQ_DET_DROP = 1 << 10
IRQ_ALL = 0x7FF
IRQ_COUNTER = {
    IRQ_TRAIN_FAIL: "STAT_TRAIN_FAIL", IRQ_RETRAIN: "STAT_RETRAIN", IRQ_TIMEOUT: "STAT_TIMEOUT",
    IRQ_DET_LATE: "STAT_DET_LATE", IRQ_REPAIR: "STAT_REPAIR", IRQ_RSP_ERR: "STAT_RSP_ERR",
    IRQ_NO_PROGRESS: "STAT_LINK_FAIL", IRQ_DET_DROP: "STAT_DET_DROP",
}

# Cycles from the access phase to the irq change: the register in the next cycle, irq one later
IRQ_DELAY = 2
TIME_PER_CYCLE = 3 << 16
TIME_MASK = (1 << 64) - 1


def unmapped_words():
    return [address for address in range(0, 0x1000, 4) if address not in MAPPED]


class ApbPort:
    """Register access of one die through the environment's driver, which the slave must answer with no wait state."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.driver = env.apb[side]

    @property
    def last_edge(self):
        return self.driver.last_edge

    def edge(self):
        return self.driver.edge()

    async def access(self, address, value=None, strobe=0xF, prot=0):
        """One transfer with no idle cycle before it: returns (read data, PSLVERR)."""
        data, error = await self.driver.access(address, value, strobe, prot)
        if self.driver.wait_states:
            self.env._fail(f"{self.side}: {self.driver.wait_states} wait states at {address:#x}, the slave has none")
        return data, error

    async def read(self, address):
        data, error = await self.access(address)
        if error:
            self.env._fail(f"{self.side}: read of {address:#x} answers PSLVERR")
        return data

    async def write(self, address, value, strobe=0xF, prot=0):
        _, error = await self.access(address, value, strobe, prot)
        if error:
            self.env._fail(f"{self.side}: write of {value:#x} to {address:#x} (strobe {strobe:#x}) answers PSLVERR")


class Checks:
    """Collects every mismatch, so that one run reports them all."""

    def __init__(self, env):
        self.env = env
        self.problems = []

    def expect(self, condition, message):
        if not condition:
            self.env.log.error(message)
            self.problems.append(message)
        return condition

    def equal(self, seen, wanted, what):
        return self.expect(seen == wanted, f"{what}: reads {seen:#010x}, expected {wanted:#010x}")

    def finish(self):
        if self.problems:
            self.env._fail(f"{len(self.problems)} mismatches, first: " + "; ".join(self.problems[:6]))


class IrqWatch:
    """Samples a die's irq pin for a few cycles around one access."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.pin = Sig(getattr(env.dut, f"{side}_irq"))
        self.trace = {}

    async def run(self, cycles):
        period = self.env.period[self.side]
        for _ in range(cycles):
            await RisingEdge(self.env.clock[self.side])
            self.trace[round(get_sim_time("fs") / period)] = self.pin.get()


async def timed_write(env, apb, checks, address, value, level_after, what, strobe=0xF):
    """Write, then check that irq takes ``level_after`` exactly IRQ_DELAY cycles after the access phase."""
    watch = IrqWatch(env, apb.side)
    task = cocotb.start_soon(watch.run(14))
    await apb.write(address, value, strobe)
    await task
    # Edge n samples the level of the cycle that ends there, so the access phase is cycle ``access``
    access = apb.last_edge
    seen = [watch.trace.get(access + k, -1) for k in range(IRQ_DELAY + 7)]
    wanted = [watch.trace.get(access, -1)] * IRQ_DELAY + [level_after] * 7
    checks.expect(seen == wanted, f"{apb.side}: {what}: irq from the access phase on {seen}, expected {wanted}")


async def wait_state(env, apb, accept, what, limit, poll=64):
    start = env.cycles["a"]
    while True:
        status = await apb.read(REG["STATUS"])
        if accept(status):
            return status
        if env.cycles["a"] - start > limit:
            env._fail(f"{apb.side}: {what} not reached in {limit} cycles, STATUS {status:#x}")
        await env.wait_cycles(poll, apb.side)


async def wait_active(env, ports, limit=60000):
    for side in SIDES:
        await wait_state(env, ports[side], lambda s: s & STATUS_STATE == LS_ACTIVE, "ACTIVE", limit)


async def read_counters(apb):
    return {name: await apb.read(REG[name]) for name in COUNTERS}


def delta(before, after):
    return {name: after[name] - before[name] for name in before}


def check_irq_counters(checks, side, irq, change, what):
    """Each source with a counter is set exactly when its counter moved."""
    for bit, counter in IRQ_COUNTER.items():
        checks.expect(bool(irq & bit) == (change[counter] > 0),
                      f"{side}: {what}: IRQ_STATUS {irq:#x} bit {bit.bit_length() - 1} against "
                      f"{counter} rising by {change[counter]}")


def start_env(dut, seed):
    env = TbEnv(dut, seed=seed, max_latency=60000)
    return env, {side: ApbPort(env, side) for side in SIDES}


# Reset values, access types, reserved bits, unmapped addresses, command fields and training failure
@cocotb.test()
async def regs_map(dut):
    quiet_none()
    env, ports = start_env(dut, 1101)
    checks = Checks(env)
    cocotb.start_soon(watchdog(env, 100000))
    await env.start()

    # Reset value of every register on both dies, before the first sideband frame has ended
    async def reset_values(side):
        apb = ports[side]
        for name, offset, access, reset, bits in TABLE:
            value = await apb.read(offset)
            checks.expect(not value & ~bits, f"{side}: {name} reads {value:#010x}, bits outside {bits:#x} set")
            if reset is not None and name != "STATUS":
                checks.equal(value, reset, f"{side}: {name} after reset")
            if name == "STATUS":
                checks.expect(value in (0, 1), f"{side}: STATUS reads {value:#x} a few cycles after reset, "
                                               "expected RESET or SBINIT with no flag")
        checks.equal(await apb.read(REG["TX_MAP"]), 0, f"{side}: TX_MAP before training")
        checks.equal(await apb.read(REG["RX_MAP"]), 0, f"{side}: RX_MAP before training")
    tasks = [cocotb.start_soon(reset_values(side)) for side in SIDES]
    for task in tasks:
        await task
    env.log.info("reset values read by cycle %d", env.cycles["a"])

    # b stays in reset from here, so a trains alone and fails
    env.reset_n["b"].value = 0
    env.in_reset["b"] = True
    apb = ports["a"]
    refused_retrains = 0

    def retrain_pulse(name, value, strobe):
        return name == "CTRL" and value & CTRL_RETRAIN and strobe & 1

    # Read-write fields: all ones, zeros, patterns and single bytes
    for name, offset, access, reset, bits in TABLE:
        if access != RW:
            continue
        # TIME_INC stays above zero, because the time checker stops on a base that does not rise
        low = {"DET_L": DET_L_MIN, "TIME_INC": 1 << 8}.get(name, 0)
        shown = (lambda v: (v & 0xFF) | DET_L_DEFAULT << 8) if name == "DET_L" else (lambda v: v & bits)
        for value in (0xFFFFFFFF, low, 0xA5A5A5A5, 0x5A5A5A5A):
            if name == "DET_L" and value & 0xFF < DET_L_MIN:
                value |= DET_L_MIN
            if name == "TIME_INC" and value == 0:
                value = low
            await apb.write(offset, value)
            refused_retrains += bool(retrain_pulse(name, value, 0xF))
            checks.equal(await apb.read(offset), shown(value), f"a: {name} after a write of {value:#010x}")
        await apb.write(offset, low)
        expected = low
        for byte in range(4):
            await apb.write(offset, 0xFFFFFFFF, strobe=1 << byte)
            refused_retrains += bool(retrain_pulse(name, 0xFFFFFFFF, 1 << byte))
            expected |= 0xFF << (8 * byte)
            checks.equal(await apb.read(offset), shown(expected), f"a: {name} after byte {byte} alone")
        await apb.write(offset, 0, strobe=0)
        checks.equal(await apb.read(offset), shown(expected), f"a: {name} after a write with no strobe")
        await apb.write(offset, reset & 0xFF if name == "DET_L" else reset)

    # Every CTRL[1] pulse so far came outside ACTIVE and was refused
    checks.equal(await apb.read(REG["STAT_RETRAIN_DROP"]), refused_retrains,
                 "a: STAT_RETRAIN_DROP after the CTRL writes outside ACTIVE")
    env.log.info("%d refused retrain requests written, read-write walk done by cycle %d",
                 refused_retrains, env.cycles["a"])

    # Read-only, write-only and command registers ignore writes without an error
    stable = [name for name, _, access, reset, _ in TABLE
              if access == RO and reset is not None and name not in ("TIME_NOW_HI",)]
    before = {name: await apb.read(REG[name]) for name in stable}
    for name in stable + ["STATUS", "TX_MAP", "RX_MAP", "TIME_NOW_LO", "TIME_OFFSET", "LANE_ERR0"]:
        for value in (0xFFFFFFFF, 0):
            await apb.write(REG[name], value)
    for name in stable:
        checks.equal(await apb.read(REG[name]), before[name], f"a: {name} after writes of all ones and zeros")
    for name in ("DET_COMMIT", "TIME_CTRL", "STAT_CLEAR"):
        await apb.write(REG[name], 0xFFFFFFFC if name == "TIME_CTRL" else 0xFFFFFFFE)
        checks.equal(await apb.read(REG[name]), 0, f"a: {name}, a {ENTRY[name][1]} register")
    await apb.write(REG["REMOTE_CTRL"], 0xFFFFFFFE)
    remote = await apb.read(REG["REMOTE_CTRL"])
    checks.equal(remote, 0, "a: REMOTE_CTRL after a write without go")
    env.log.info("REMOTE_CTRL reads %#x after a write of 0xfffffffe without go", remote)

    # Unmapped words and unaligned addresses answer PSLVERR, read as 0 and change nothing
    await apb.write(REG["SCRATCH"], 0x5CA7C40E)
    await apb.write(REG["IRQ_ENABLE"], 0x155)
    for address in unmapped_words():
        data, error = await apb.access(address)
        checks.expect(error and data == 0, f"a: read of unmapped {address:#x}: PSLVERR {error}, data {data:#x}")
        _, error = await apb.access(address, 0xFFFFFFFF)
        checks.expect(error, f"a: write to unmapped {address:#x} without PSLVERR")
    irq_before = await apb.read(REG["IRQ_STATUS"])
    for offset in sorted(MAPPED):
        for low in (1, 2, 3):
            data, error = await apb.access(offset + low)
            checks.expect(error and data == 0, f"a: read of {offset + low:#x}: PSLVERR {error}, data {data:#x}")
            _, error = await apb.access(offset + low, 0xFFFFFFFF)
            checks.expect(error, f"a: write to {offset + low:#x} without PSLVERR")
    checks.equal(await apb.read(REG["SCRATCH"]), 0x5CA7C40E, "a: SCRATCH after the refused writes")
    checks.equal(await apb.read(REG["IRQ_ENABLE"]), 0x155, "a: IRQ_ENABLE after the refused writes")
    checks.equal(await apb.read(REG["DET_L"]), DET_L_DEFAULT << 8 | DET_L_DEFAULT,
                 "a: DET_L after the refused writes")
    checks.equal(await apb.read(REG["REMOTE_CTRL"]) & REMOTE_FLAGS, 0, "a: REMOTE_CTRL after the refused writes")
    irq_after = await apb.read(REG["IRQ_STATUS"])
    checks.expect(irq_after & irq_before == irq_before,
                  f"a: IRQ_STATUS {irq_before:#x} lost bits to refused writes ({irq_after:#x})")
    await apb.write(REG["IRQ_ENABLE"], 0)

    # PPROT is ignored
    await apb.write(REG["SCRATCH"], 0x600DF00D, prot=7)
    data, error = await apb.access(REG["SCRATCH"], prot=7)
    checks.expect(not error and data == 0x600DF00D, f"a: SCRATCH with PPROT 7 reads {data:#x}, PSLVERR {error}")

    # DET_L: a shadow below 32 is refused when byte 0 is strobed, and a commit needs its byte
    for value, strobe, refused in ((0x1F, 0xF, True), (0x00, 0x1, True), (0x1F, 0x2, False),
                                   (0xFF1F, 0xE, False)):
        _, error = await apb.access(REG["DET_L"], value, strobe)
        checks.expect(error == refused, f"a: DET_L write {value:#x} strobe {strobe:#x}: PSLVERR {error}")
        checks.equal(await apb.read(REG["DET_L"]), DET_L_DEFAULT << 8 | DET_L_DEFAULT,
                     f"a: DET_L after a write of {value:#x} with strobe {strobe:#x}")
    await apb.write(REG["DET_L"], 0x40)
    await apb.write(REG["DET_COMMIT"], 1, strobe=0xE)
    checks.equal(await apb.read(REG["DET_L"]), 0x6040, "a: DET_L after a commit with byte 0 not strobed")
    await apb.write(REG["DET_COMMIT"], 0xFFFFFFFE)
    checks.equal(await apb.read(REG["DET_L"]), 0x6040, "a: DET_L after a DET_COMMIT write with bit 0 low")
    await apb.write(REG["DET_COMMIT"], 1, strobe=0x1)
    checks.equal(await apb.read(REG["DET_L"]), 0x4040, "a: DET_L after a commit")
    await apb.write(REG["DET_L"], DET_L_DEFAULT)
    await apb.write(REG["DET_COMMIT"], 1)
    checks.equal(await apb.read(REG["DET_L"]), 0x6060, "a: DET_L after a commit back to 96")

    # Event timers: arm, cancel, arm with cancel, strobes, and a target in the past
    await apb.write(REG["EVT_TIME_HI"], 0x7FFF0000)
    await apb.write(REG["EVT_TIME_LO"], 0)
    await apb.write(REG["EVT_CTRL"], 3 | EVT_ARM)
    checks.equal(await apb.read(REG["EVT_STATUS"]), 1 << 3, "a: EVT_STATUS after arming timer 3")
    checks.equal(await apb.read(REG["EVT_CTRL"]), 3, "a: EVT_CTRL after the arm")
    await apb.write(REG["EVT_CTRL"], 5 | EVT_ARM | EVT_CANCEL)
    checks.equal(await apb.read(REG["EVT_STATUS"]), 1 << 3, "a: EVT_STATUS after arm and cancel of timer 5")
    await apb.write(REG["EVT_CTRL"], 6 | EVT_ARM, strobe=0x1)
    checks.equal(await apb.read(REG["EVT_STATUS"]), 1 << 3, "a: EVT_STATUS after an arm with byte 1 not strobed")
    checks.equal(await apb.read(REG["EVT_CTRL"]), 6, "a: EVT_CTRL index after the byte 0 write")
    await apb.write(REG["EVT_CTRL"], 0x30 | EVT_ARM, strobe=0x2)
    checks.equal(await apb.read(REG["EVT_STATUS"]), 1 << 3 | 1 << 6,
                 "a: EVT_STATUS after an arm with byte 1 alone, timer 6 from the index")
    await apb.write(REG["EVT_CTRL"], 3 | EVT_CANCEL)
    await apb.write(REG["EVT_CTRL"], 6 | EVT_CANCEL)
    checks.equal(await apb.read(REG["EVT_STATUS"]), 0, "a: EVT_STATUS after cancelling timers 3 and 6")
    events = Sig(getattr(dut, "a_tp_event"))
    fired = []

    async def watch_events(cycles):
        for _ in range(cycles):
            await RisingEdge(env.clock["a"])
            if events.get():
                fired.append((apb.edge(), events.get()))
    watcher = cocotb.start_soon(watch_events(40))
    await apb.write(REG["EVT_TIME_HI"], 0)
    await apb.write(REG["EVT_CTRL"], 2 | EVT_ARM)
    armed = apb.last_edge
    await watcher
    checks.expect(len(fired) == 1 and fired[0][1] == 1 << 2,
                  f"a: timer 2 armed in the past fires {fired}, expected one pulse of bit 2")
    # Pulse in the cycle after the access phase, target reached in the next, fire two later
    if fired:
        checks.equal(fired[0][0] - armed, 4, "a: cycles from the arm access phase to tp_event")
    checks.equal(await apb.read(REG["EVT_STATUS"]), 0, "a: EVT_STATUS after the timer fired")

    # Timers armed on the timing port show in EVT_STATUS and are cancelled from the registers
    sched = {name: getattr(dut, f"a_tp_sched_{name}") for name in ("valid", "idx", "time")}
    sched_ready = Sig(dut.a_tp_sched_ready)
    for index, target in ((5, 0x7FFF0000 << 32), (1, 0)):
        fired.clear()
        watcher = cocotb.start_soon(watch_events(40))
        sched["idx"].value = index
        sched["time"].value = target
        sched["valid"].value = 1
        while True:
            await RisingEdge(env.clock["a"])
            if sched_ready.get():
                break
        sched["valid"].value = 0
        await watcher
        pending = await apb.read(REG["EVT_STATUS"])
        if target:
            checks.equal(pending, 1 << index, "a: EVT_STATUS after an arm on the timing port")
            checks.expect(not fired, f"a: timer {index} armed in the future fired {fired}")
            await apb.write(REG["EVT_CTRL"], index | EVT_CANCEL)
            checks.equal(await apb.read(REG["EVT_STATUS"]), 0, "a: EVT_STATUS after a register cancel")
        else:
            checks.equal(pending, 0, "a: EVT_STATUS after a timing-port arm in the past")
            checks.expect([bits for _, bits in fired] == [1 << index],
                          f"a: timer {index} armed in the past on the timing port fires {fired}")

    # Time set, step, set with step, the TIME_NOW_HI snapshot, and no effect when not the master.
    # A pulse in cycle c moves the offset from cycle c+2, and a set reads its value in c+1.
    async def command(bits, strobe=0xF):
        await apb.write(REG["TIME_CTRL"], bits, strobe)
        access = apb.last_edge
        await env.wait_cycles(4, "a")
        return access

    async def time_value(value):
        await apb.write(REG["TIME_VALUE_HI"], value >> 32 & 0xFFFFFFFF)
        await apb.write(REG["TIME_VALUE_LO"], value & 0xFFFFFFFF)

    def check_time(seen, wanted, what):
        checks.expect(seen == wanted & TIME_MASK, f"a: time {seen:#018x} {what}, expected {wanted & TIME_MASK:#018x}")

    await time_value(0x1234_0000_0000)
    start, edge = await read_time(apb)
    await command(TIME_SET)
    seen, later = await read_time(apb)
    check_time(seen, start + (later - edge) * TIME_PER_CYCLE, "after a set while not the master")
    await apb.write(REG["CTRL"], CTRL_TIME_MASTER)
    access = await command(TIME_SET)
    seen, edge = await read_time(apb)
    check_time(seen, 0x1234_0000_0000 + (edge - access - 2) * TIME_PER_CYCLE, "after a set")
    await time_value(0x10_0000_0000)
    await command(TIME_STEP)
    checks.equal(await apb.read(REG["TIME_NOW_HI"]), seen >> 32, "a: TIME_NOW_HI before a new read of TIME_NOW_LO")
    stepped, later = await read_time(apb)
    check_time(stepped, seen + 0x10_0000_0000 + (later - edge) * TIME_PER_CYCLE, "after a step of 0x10_00000000")
    await time_value(0x5555_0000_0000)
    access = await command(TIME_SET | TIME_STEP)
    seen, edge = await read_time(apb)
    check_time(seen, 0x5555_0000_0000 + (edge - access - 2) * TIME_PER_CYCLE, "after set and step together")
    await command(TIME_STEP, strobe=0x2)
    stepped, later = await read_time(apb)
    check_time(stepped, seen + (later - edge) * TIME_PER_CYCLE, "after a step with byte 0 not strobed")
    await time_value(-0x1_0000_0000)
    await command(TIME_STEP)
    seen, edge = await read_time(apb)
    check_time(seen, stepped - 0x1_0000_0000 + (edge - later) * TIME_PER_CYCLE, "after a step of -1_00000000")
    await apb.write(REG["TIME_INC"], 1 << 16)
    await env.wait_cycles(8, "a")
    first, edge = await read_time(apb)
    await env.wait_cycles(20, "a")
    second, later = await read_time(apb)
    checks.expect(second - first == 256 * (later - edge),
                  f"a: time rose by {second - first} units in {later - edge} cycles at 1/256 ns a cycle")
    await apb.write(REG["TIME_INC"], ENTRY["TIME_INC"][2])
    for name in ("CTRL", "TIME_VALUE_HI", "TIME_VALUE_LO", "EVT_TIME_HI", "EVT_CTRL", "SCRATCH"):
        await apb.write(REG[name], ENTRY[name][2])

    env.log.info("register walk done by cycle %d", env.cycles["a"])

    # Training fails with b in reset: status, counter, interrupt and irq
    await apb.write(REG["IRQ_ENABLE"], IRQ_ALL & ~IRQ_TRAIN_FAIL)
    status = await wait_state(env, apb, lambda s: s & STATUS_STATE == LS_FAILED, "FAILED", 30000, poll=32)
    checks.expect(status & STATUS_FAILED and not status & STATUS_LINK_UP,
                  f"a: STATUS {status:#x} in FAILED, expected training failed set and link up clear")
    irq = await apb.read(REG["IRQ_STATUS"])
    checks.equal(irq, IRQ_TRAIN_FAIL, "a: IRQ_STATUS after a training failure")
    checks.expect(not dut.a_irq.value, "a: irq high with the training failure source masked")
    checks.equal(await apb.read(REG["STAT_TRAIN_FAIL"]), 1, "a: STAT_TRAIN_FAIL after one failure")
    await timed_write(env, apb, checks, REG["IRQ_ENABLE"], IRQ_TRAIN_FAIL, 1, "enable of bit 2")
    await timed_write(env, apb, checks, REG["IRQ_STATUS"], IRQ_TRAIN_FAIL, 0, "clear of bit 2")

    # Clear every counter
    await apb.write(REG["STAT_CLEAR"], 0)
    for name in COUNTERS:
        checks.equal(await apb.read(REG[name]), 0, f"a: {name} after STAT_CLEAR")
    checks.equal(await apb.read(REG["STAT_DET_SLACK"]), 0xFFFF, "a: STAT_DET_SLACK after STAT_CLEAR")

    # A remote read waits, unsent, for as long as no sideband session is open, then runs
    await apb.write(REG["REMOTE_ADDR"], REG["ID"])
    await apb.write(REG["REMOTE_CTRL"], REMOTE_GO)
    await env.wait_cycles(3000)
    checks.equal(await apb.read(REG["REMOTE_CTRL"]) & REMOTE_FLAGS, REMOTE_BUSY,
                 "a: REMOTE_CTRL with the far die in reset")
    env.reset_n["b"].value = 1
    env.in_reset["b"] = False
    start = env.cycles["a"]
    while (ctrl := await apb.read(REG["REMOTE_CTRL"])) & REMOTE_BUSY:
        if env.cycles["a"] - start > 30000:
            env._fail("a: remote read still busy 30,000 cycles after b left reset")
        await env.wait_cycles(64)
    env.log.info("remote read ended %d cycles after b left reset", env.cycles["a"] - start)
    checks.equal(ctrl & REMOTE_FLAGS, REMOTE_DONE, "a: REMOTE_CTRL after the session opened")
    checks.equal(await apb.read(REG["REMOTE_RDATA"]), 0xABD20100, "a: REMOTE_RDATA of the far ID")
    checks.expect(await apb.read(REG["IRQ_STATUS"]) & IRQ_REMOTE_DONE, "a: remote done not set")
    checks.finish()


# Interrupt sources raised by link events, with enable, mask, clear and the irq pin
@cocotb.test()
async def irq_link_events(dut):
    env, ports = start_env(dut, 1111)
    checks = Checks(env)
    cocotb.start_soon(watchdog(env, 100000))
    await env.start()
    await wait_active(env, ports)
    await env.wait_cycles(200)

    # Link up is the only source after a clean bring-up, and irq stays low until it is enabled
    for side in SIDES:
        apb = ports[side]
        first = await apb.read(REG["IRQ_STATUS"])
        checks.equal(first, IRQ_LINK_UP, f"{side}: IRQ_STATUS after link up")
        checks.equal(await apb.read(REG["IRQ_STATUS"]), first, f"{side}: IRQ_STATUS read a second time")
        checks.expect(not getattr(dut, f"{side}_irq").value, f"{side}: irq high with IRQ_ENABLE 0")
    apb = ports["a"]
    await timed_write(env, apb, checks, REG["IRQ_ENABLE"], IRQ_ALL, 1, "enable of every source")
    await timed_write(env, apb, checks, REG["IRQ_ENABLE"], IRQ_ALL & ~IRQ_LINK_UP, 0, "mask of bit 0")
    await timed_write(env, apb, checks, REG["IRQ_ENABLE"], IRQ_LINK_UP, 1, "enable of bit 0 alone")
    await timed_write(env, apb, checks, REG["IRQ_STATUS"], 0xFFFFFFFE, 1, "W1C of every other bit")
    await timed_write(env, apb, checks, REG["IRQ_STATUS"], IRQ_LINK_UP, 1, "W1C with byte 0 not strobed",
                      strobe=0xE)
    checks.equal(await apb.read(REG["IRQ_STATUS"]), IRQ_LINK_UP, "a: IRQ_STATUS after W1C without its byte")
    await timed_write(env, apb, checks, REG["IRQ_STATUS"], IRQ_LINK_UP, 0, "W1C of bit 0")
    checks.equal(await apb.read(REG["IRQ_STATUS"]), 0, "a: IRQ_STATUS after W1C of bit 0")
    for side in SIDES:
        await ports[side].write(REG["IRQ_STATUS"], IRQ_ALL)
        await ports[side].write(REG["IRQ_ENABLE"], IRQ_ALL)

    traffic = [RandomTraffic(env, side, 1_000_000, 11110 + i, ids=range(8)) for i, side in enumerate(SIDES)]
    tasks = [cocotb.start_soon(g.run(limit=32)) for g in traffic]
    await env.wait_cycles(1000)

    async def event(what, action, settle):
        before = {side: await read_counters(ports[side]) for side in SIDES}
        for side in SIDES:
            await ports[side].write(REG["IRQ_STATUS"], IRQ_ALL)
        action()
        await env.wait_cycles(settle)
        await wait_active(env, ports)
        await env.wait_cycles(2000)
        change, irq = {}, {}
        for side in SIDES:
            change[side] = delta(before[side], await read_counters(ports[side]))
            irq[side] = await ports[side].read(REG["IRQ_STATUS"])
            env.log.info("%s: %s: IRQ_STATUS %#x, counters %s", what, side, irq[side],
                         {k: v for k, v in change[side].items() if v})
            check_irq_counters(checks, side, irq[side], change[side], what)
            checks.expect(bool(getattr(dut, f"{side}_irq").value) == bool(irq[side]),
                          f"{side}: {what}: irq {getattr(dut, f'{side}_irq').value} with every source enabled "
                          f"and IRQ_STATUS {irq[side]:#x}")
            checks.expect(not irq[side] & (IRQ_LINK_UP | IRQ_LINK_LOST),
                          f"{side}: {what}: link bits in IRQ_STATUS {irq[side]:#x} without a link loss")
        return change, irq

    # A lane from a dies: both retrain, b repairs
    change, irq = await event("lane 5 from a stuck", lambda: env.channel["a"].fail_lane(5, "stuck0"), 3000)
    for side in SIDES:
        checks.expect(change[side]["STAT_RETRAIN"] == 1 and irq[side] & IRQ_RETRAIN,
                      f"{side}: lane failure: {change[side]['STAT_RETRAIN']} retrains, IRQ_STATUS {irq[side]:#x}")
    checks.expect(change["b"]["STAT_REPAIR"] == 1 and irq["b"] & IRQ_REPAIR,
                  f"b: lane failure: {change['b']['STAT_REPAIR']} repairs, IRQ_STATUS {irq['b']:#x}")
    checks.expect(change["a"]["STAT_REPAIR"] == 0, "a: repair counted for a lane it transmits")

    # Software retrain from b: retrain on both, no repair
    ctrl = await ports["b"].read(REG["CTRL"])
    before = {side: await read_counters(ports[side]) for side in SIDES}
    for side in SIDES:
        await ports[side].write(REG["IRQ_STATUS"], IRQ_ALL)
    await ports["b"].write(REG["CTRL"], ctrl | CTRL_RETRAIN)
    await env.wait_cycles(3000)
    await wait_active(env, ports)
    await env.wait_cycles(1000)
    for side in SIDES:
        change = delta(before[side], await read_counters(ports[side]))
        irq = await ports[side].read(REG["IRQ_STATUS"])
        env.log.info("software retrain: %s: IRQ_STATUS %#x, counters %s", side, irq,
                     {k: v for k, v in change.items() if v})
        check_irq_counters(checks, side, irq, change, "software retrain")
        checks.expect(change["STAT_RETRAIN"] == 1 and change["STAT_REPAIR"] == 0
                      and change["STAT_RETRAIN_DROP"] == 0,
                      f"{side}: software retrain counted {change['STAT_RETRAIN']} retrains, "
                      f"{change['STAT_REPAIR']} repairs, {change['STAT_RETRAIN_DROP']} refusals")
    checks.equal(await ports["b"].read(REG["CTRL"]), ctrl, "b: CTRL after the retrain request")

    # Damaged words from b to a under load: CRC errors at a, replay timeouts where acks were lost
    change, irq = await event("350 damaged words from b", lambda: env.channel["b"].burst_at(350), 1500)
    checks.expect(change["a"]["STAT_CRC_ERR"] > 0, "a: no CRC error counted for 350 damaged words")
    checks.expect(any(change[side]["STAT_TIMEOUT"] for side in SIDES), "no replay timeout on either die")

    # Reset of b alone: a loses the link and gets it back, b starts from its reset values
    for generator in traffic:
        generator.count = generator.queued
    for task in tasks:
        await task
    await env.drain(60000)
    for side in SIDES:
        await ports[side].write(REG["IRQ_STATUS"], IRQ_ALL)
    await env.reset_die("b")
    await env.wait_cycles(4)
    checks.equal(await ports["b"].read(REG["IRQ_STATUS"]), 0, "b: IRQ_STATUS right after its reset")
    checks.expect(not dut.b_irq.value, "b: irq high after its reset")
    await wait_active(env, ports)
    await env.wait_cycles(200)
    for side in SIDES:
        irq = await ports[side].read(REG["IRQ_STATUS"])
        wanted = IRQ_LINK_UP | (IRQ_LINK_LOST if side == "a" else 0)
        checks.equal(irq & (IRQ_LINK_UP | IRQ_LINK_LOST | IRQ_TRAIN_FAIL), wanted,
                     f"{side}: IRQ_STATUS link bits after the reset of b")
    checks.expect(bool(dut.a_irq.value), "a: irq low with link lost pending and enabled")
    checks.expect(not dut.b_irq.value, "b: irq high with IRQ_ENABLE at its reset value")
    checks.finish()


class DetPorts:
    """Deterministic messages offered by a at every chance, releases and late flags counted at b."""

    def __init__(self, env, sender):
        dut = env.dut
        self.env = env
        self.sender = sender
        self.receiver = other(sender)
        self.valid = Sig(getattr(dut, f"{sender}_s_det_valid"))
        self.ready = Sig(getattr(dut, f"{sender}_s_det_ready"))
        self.data = Sig(getattr(dut, f"{sender}_s_det_data"))
        self.out_valid = Sig(getattr(dut, f"{self.receiver}_m_det_valid"))
        self.out_late = Sig(getattr(dut, f"{self.receiver}_m_det_late"))
        self.irq = Sig(getattr(dut, f"{self.receiver}_irq"))
        self.late_edges = []
        self.irq_levels = {}
        self.rng = random.Random(77)
        self.sending = False
        self.accepted = 0
        self.released = 0
        self.late = 0

    async def run(self):
        offered = False
        period = self.env.period[self.sender]
        while True:
            await RisingEdge(self.env.clock[self.sender])
            edge = round(get_sim_time("fs") / period)
            self.irq_levels[edge] = self.irq.get()
            if offered and self.ready.get():
                self.accepted += 1
                offered = False
            if self.out_valid.get():
                self.released += 1
                if self.out_late.get():
                    self.late += 1
                    self.late_edges.append(edge)
            if self.sending and not offered:
                self.data.set(self.rng.getrandbits(128))
                offered = True
            self.valid.set(int(offered))


# Deterministic late source: messages from a at L = 32 through damaged words
@cocotb.test()
async def irq_det_late(dut):
    quiet_none()
    env, ports = start_env(dut, 1121)
    checks = Checks(env)
    cocotb.start_soon(watchdog(env, 60000))
    await env.start()
    await wait_active(env, ports)
    await ports["a"].write(REG["CTRL"], CTRL_TIME_MASTER)
    for side in SIDES:
        await wait_state(env, ports[side], lambda s: s & STATUS_LOCKED, "time locked", 30000)
    await env.wait_cycles(2000)
    for side in SIDES:
        checks.equal(await ports[side].read(REG["TIME_OFFSET"]), 0, f"{side}: TIME_OFFSET locked on a shared clock")
    await ports["a"].write(REG["DET_L"], DET_L_MIN)
    await ports["a"].write(REG["DET_COMMIT"], 1)
    checks.equal(await ports["a"].read(REG["DET_L"]), DET_L_MIN << 8 | DET_L_MIN, "a: DET_L after a commit of 32")
    for side in SIDES:
        await ports[side].write(REG["IRQ_STATUS"], IRQ_ALL)
        checks.equal(await ports[side].read(REG["STAT_DET_SLACK"]), 0xFFFF,
                     f"{side}: STAT_DET_SLACK before the first arrival")
        await ports[side].write(REG["IRQ_ENABLE"], IRQ_DET_LATE)

    det = DetPorts(env, "a")
    cocotb.start_soon(det.run())
    det.sending = True
    await env.wait_cycles(1500)
    checks.equal(await ports["b"].read(REG["STAT_DET_LATE"]), det.late, "b: STAT_DET_LATE on a clean link")
    # The late release is the event, so bit 5 is set in the next cycle and irq rises one later
    for burst in range(3):
        await ports["b"].write(REG["IRQ_STATUS"], IRQ_DET_LATE)
        cleared = ports["b"].last_edge
        env.channel["a"].burst_at(6 + 4 * burst)
        await env.wait_cycles(1200)
        first = next((edge for edge in det.late_edges if edge > cleared + 1), None)
        if not checks.expect(first is not None, f"b: no late release after burst {burst}"):
            continue
        levels = [det.irq_levels.get(first + k) for k in range(IRQ_DELAY + 2)]
        checks.expect(levels == [0] * IRQ_DELAY + [1, 1],
                      f"b: irq {levels} from the late release in cycle {first} on, expected a rise "
                      f"{IRQ_DELAY} cycles later")
    det.sending = False
    await env.wait_cycles(1000)
    env.log.info("%d messages accepted at a, %d released at b, %d of them late",
                 det.accepted, det.released, det.late)
    checks.expect(det.released == det.accepted and det.late > 0,
                  f"{det.accepted} messages sent, {det.released} released, {det.late} late")
    late = {side: await ports[side].read(REG["STAT_DET_LATE"]) for side in SIDES}
    irq = {side: await ports[side].read(REG["IRQ_STATUS"]) for side in SIDES}
    checks.equal(late["b"], det.late, "b: STAT_DET_LATE against the late flags seen")
    checks.equal(late["a"], 0, "a: STAT_DET_LATE with nothing received")
    checks.expect(irq["b"] & IRQ_DET_LATE and not irq["a"] & IRQ_DET_LATE,
                  f"IRQ_STATUS a {irq['a']:#x} b {irq['b']:#x}, expected bit 5 on b alone")
    checks.expect(bool(dut.b_irq.value) and not dut.a_irq.value, "irq should be high on b alone")
    slack = await ports["b"].read(REG["STAT_DET_SLACK"])
    env.log.info("b: STAT_DET_SLACK %d", slack)
    checks.expect(slack < 32, f"b: STAT_DET_SLACK {slack:#x} at L = 32")
    checks.equal(await ports["a"].read(REG["STAT_DET_SLACK"]), 0xFFFF, "a: STAT_DET_SLACK with nothing received")

    # The clear leaves the slack alone
    await ports["b"].write(REG["STAT_CLEAR"], 0xFFFFFFFF)
    checks.equal(await ports["b"].read(REG["STAT_DET_LATE"]), 0, "b: STAT_DET_LATE after STAT_CLEAR")
    checks.equal(await ports["b"].read(REG["STAT_DET_SLACK"]), slack, "b: STAT_DET_SLACK after STAT_CLEAR")
    await timed_write(env, ports["b"], checks, REG["IRQ_STATUS"], IRQ_DET_LATE, 0, "clear of bit 5")
    checks.finish()


async def axi_round(env, side, items):
    for item in items:
        while not env.try_queue(side, item):
            await env.wait_cycles(8, side)
    await env.drain(20000)


async def stream_messages(env, side, stream, count, limit=4000):
    """Offer ``count`` messages on one stream class and return how many were taken."""
    dut = env.dut
    valid = getattr(dut, f"{side}_s_stream_valid")
    data = getattr(dut, f"{side}_s_stream_data")
    ready = Sig(getattr(dut, f"{side}_s_stream_ready"))
    getattr(dut, f"{other(side)}_m_stream_ready").value = 0xF
    data.value = random.Random(count).getrandbits(512) << (512 * stream)
    valid.value = 1 << stream
    taken = 0
    for _ in range(limit):
        await RisingEdge(env.clock[side])
        if ready.get() >> stream & 1:
            taken += 1
            if taken == count:
                break
    valid.value = 0
    return taken


# Counters: exact payload counts, clear, writes ignored
@cocotb.test()
async def counters_clear(dut):
    quiet_none()
    env, ports = start_env(dut, 1131)
    checks = Checks(env)
    cocotb.start_soon(watchdog(env, 40000))
    await env.start()
    await wait_active(env, ports)
    await env.wait_cycles(500)
    rng = random.Random(1131)

    for side in SIDES:
        await ports[side].write(REG["STAT_CLEAR"], 0)
    await env.wait_cycles(600)
    for side in SIDES:
        for name, value in (await read_counters(ports[side])).items():
            checks.equal(value, 0, f"{side}: {name} on an idle link after STAT_CLEAR")

    # Ten full 64-byte writes: an AW and four W data slots each at a, nothing at b
    writes = []
    for n in range(10):
        item = Burst(True, n % 4, 0x20000 + 0x40 * n, 1, 64, INCR)
        fill_write(rng, item, sparse=0)
        writes.append(item)
    await axi_round(env, "a", writes)
    payload = {side: await ports[side].read(REG["STAT_PAYLOAD"]) for side in SIDES}
    checks.equal(payload["a"], 50, "a: STAT_PAYLOAD after ten 64-byte writes")
    checks.equal(payload["b"], 0, "b: STAT_PAYLOAD after B responses only")
    flits = await ports["a"].read(REG["STAT_FLITS"])
    checks.expect(4 <= flits <= 20, f"a: STAT_FLITS {flits} for ten writes of five slots")

    # Writes to a counter are ignored
    await ports["a"].write(REG["STAT_PAYLOAD"], 0)
    checks.equal(await ports["a"].read(REG["STAT_PAYLOAD"]), 50, "a: STAT_PAYLOAD after a write of 0")

    # Four 256-byte reads: an AR slot each at a, sixteen R data slots each at b
    for side in SIDES:
        await ports[side].write(REG["STAT_CLEAR"], 0x12345678)
    reads = [Burst(False, n, 0x30000 + 0x100 * n, 4, 64, INCR) for n in range(4)]
    await axi_round(env, "a", reads)
    payload = {side: await ports[side].read(REG["STAT_PAYLOAD"]) for side in SIDES}
    checks.equal(payload["a"], 4, "a: STAT_PAYLOAD after four reads")
    checks.equal(payload["b"], 64, "b: STAT_PAYLOAD after the data of four 256-byte reads")
    for side in SIDES:
        for name in ("STAT_CRC_ERR", "STAT_NAK_SENT", "STAT_REPLAY", "STAT_TIMEOUT", "STAT_RETRAIN"):
            checks.equal(await ports[side].read(REG[name]), 0, f"{side}: {name} on a clean link")

    # Stream messages of class 2: four payload slots each
    for side in SIDES:
        await ports[side].write(REG["STAT_CLEAR"], 0)
    sent = await stream_messages(env, "a", 2, 25)
    checks.equal(sent, 25, "a: stream messages of class 2 taken")
    await env.wait_cycles(500)
    payload = {side: await ports[side].read(REG["STAT_PAYLOAD"]) for side in SIDES}
    checks.equal(payload["a"], 4 * sent, f"a: STAT_PAYLOAD after {sent} stream messages")
    checks.equal(payload["b"], 0, "b: STAT_PAYLOAD with nothing sent")

    # A write with no byte strobed: the specification does not say whether it clears
    await ports["b"].write(REG["STAT_CLEAR"], 0, strobe=0)
    env.log.info("b: STAT_PAYLOAD reads %d after a STAT_CLEAR write with no byte strobed",
                 await ports["b"].read(REG["STAT_PAYLOAD"]))
    checks.finish()


async def remote(env, apb, address, value=None, limit=12000):
    """One access through the window: returns REMOTE_CTRL at the end and REMOTE_RDATA."""
    await apb.write(REG["REMOTE_ADDR"], address)
    if value is not None:
        await apb.write(REG["REMOTE_WDATA"], value)
    await apb.write(REG["REMOTE_CTRL"], REMOTE_GO | (REMOTE_WRITE if value is not None else 0))
    start = env.cycles[apb.side]
    while True:
        ctrl = await apb.read(REG["REMOTE_CTRL"])
        if not ctrl & REMOTE_BUSY:
            return ctrl, await apb.read(REG["REMOTE_RDATA"])
        if env.cycles[apb.side] - start > limit:
            env._fail(f"{apb.side}: remote access to {address:#x} busy after {limit} cycles")
        await env.wait_cycles(16, apb.side)


# Remote window and far-die access rules
@cocotb.test()
async def remote_window(dut):
    env, ports = start_env(dut, 1141)
    checks = Checks(env)
    cocotb.start_soon(watchdog(env, 60000))
    await env.start()
    await wait_active(env, ports)
    a, b = ports["a"], ports["b"]
    for side in SIDES:
        await ports[side].write(REG["IRQ_STATUS"], IRQ_ALL)

    await a.write(REG["REMOTE_ADDR"], 0xFFFFFFFF)
    checks.equal(await a.read(REG["REMOTE_ADDR"]), 0xFFF, "a: REMOTE_ADDR after all ones")

    def flags(ctrl, done, err, what):
        checks.equal(ctrl & (REMOTE_FLAGS | REMOTE_GO | ~0x1F & 0xFFFFFFFF),
                     (REMOTE_DONE if done else 0) | (REMOTE_ERR if err else 0), f"a: REMOTE_CTRL after {what}")

    # Good write and read
    ctrl, _ = await remote(env, a, REG["SCRATCH"], 0xC0FFEE11)
    flags(ctrl, True, False, "a remote write")
    checks.equal(await b.read(REG["SCRATCH"]), 0xC0FFEE11, "b: SCRATCH after a remote write")
    irq = {side: await ports[side].read(REG["IRQ_STATUS"]) for side in SIDES}
    checks.expect(irq["a"] & IRQ_REMOTE_DONE and not irq["b"] & IRQ_REMOTE_DONE,
                  f"IRQ_STATUS a {irq['a']:#x} b {irq['b']:#x}, expected remote done on a alone")
    ctrl, data = await remote(env, a, REG["SCRATCH"])
    flags(ctrl, True, False, "a remote read")
    checks.equal(data, 0xC0FFEE11, "a: REMOTE_RDATA after a remote read of SCRATCH")
    ctrl, data = await remote(env, a, REG["ID"])
    checks.equal(data, 0xABD20100, "a: REMOTE_RDATA after a remote read of ID")

    # Errors of the far die: unmapped, unaligned, its own window, a shadow below 32
    for address, what in ((0x0FC, "an unmapped word"), (0x091, "an unaligned address"),
                          (REG["REMOTE_ADDR"], "its REMOTE_ADDR"), (REG["REMOTE_RDATA"], "its REMOTE_RDATA")):
        await a.write(REG["IRQ_STATUS"], IRQ_REMOTE_DONE)
        ctrl, data = await remote(env, a, address)
        flags(ctrl, True, True, f"a remote read of {what}")
        checks.equal(data, 0xABD20100, f"a: REMOTE_RDATA after a refused remote read of {what}")
        checks.equal(await a.read(REG["IRQ_STATUS"]) & IRQ_REMOTE_DONE, IRQ_REMOTE_DONE,
                     f"a: remote done after a refused remote read of {what}")
    await b.write(REG["REMOTE_ADDR"], 0x123)
    ctrl, _ = await remote(env, a, REG["REMOTE_ADDR"], 0x456)
    flags(ctrl, True, True, "a remote write of the far REMOTE_ADDR")
    checks.equal(await b.read(REG["REMOTE_ADDR"]), 0x123, "b: REMOTE_ADDR after a refused far write")
    ctrl, _ = await remote(env, a, REG["REMOTE_CTRL"], REMOTE_GO)
    flags(ctrl, True, True, "a remote write of the far REMOTE_CTRL")
    checks.equal(await b.read(REG["REMOTE_CTRL"]) & REMOTE_FLAGS, 0, "b: REMOTE_CTRL after a refused far go")
    ctrl, _ = await remote(env, a, REG["DET_L"], 0x10)
    flags(ctrl, True, True, "a remote write of DET_L below 32")
    checks.equal(await b.read(REG["DET_L"]), 0x6060, "b: DET_L after a refused far write")
    ctrl, data = await remote(env, a, REG["ID"], 0)
    flags(ctrl, True, False, "a remote write of the read-only ID")
    checks.equal(await b.read(REG["ID"]), 0xABD20100, "b: ID after a far write")
    checks.equal(data, 0xABD20100, "a: REMOTE_RDATA after a good remote write")

    # A far write of IRQ_STATUS clears with all strobes
    ctrl, data = await remote(env, b, REG["ID"])
    checks.equal(await b.read(REG["IRQ_STATUS"]), IRQ_REMOTE_DONE, "b: IRQ_STATUS after its own remote read")
    ctrl, _ = await remote(env, a, REG["IRQ_STATUS"], IRQ_ALL)
    flags(ctrl, True, False, "a remote W1C")
    checks.equal(await b.read(REG["IRQ_STATUS"]), 0, "b: IRQ_STATUS after a far W1C of every bit")
    ctrl, _ = await remote(env, a, REG["DET_L"], 0x45)
    await remote(env, a, REG["DET_COMMIT"], 1)
    checks.equal(await b.read(REG["DET_L"]), 0x4545, "b: DET_L after a far write and commit")
    await b.write(REG["DET_L"], DET_L_DEFAULT)
    await b.write(REG["DET_COMMIT"], 1)

    # A far read of TIME_NOW_LO replaces the stored high half
    await b.write(REG["CTRL"], CTRL_TIME_MASTER)
    await b.write(REG["TIME_VALUE_HI"], 0x100)
    await b.write(REG["TIME_VALUE_LO"], 0)
    await b.read(REG["TIME_NOW_LO"])
    stored = await b.read(REG["TIME_NOW_HI"])
    await b.write(REG["TIME_CTRL"], TIME_STEP)
    checks.equal(await b.read(REG["TIME_NOW_HI"]), stored, "b: TIME_NOW_HI without a new low read")
    await remote(env, a, REG["TIME_NOW_LO"])
    high = await b.read(REG["TIME_NOW_HI"])
    # One carry from the low half is allowed, as the far read comes hundreds of cycles later
    checks.expect(high in (stored + 0x100, stored + 0x101),
                  f"b: TIME_NOW_HI reads {high:#x} after a far low read, expected {stored + 0x100:#x}")
    await b.write(REG["CTRL"], 0)

    # Busy window: the request is lost on the sideband and resent
    await a.write(REG["IRQ_STATUS"], IRQ_ALL)
    dut.sb_cut_ab.value = 1
    await a.write(REG["REMOTE_ADDR"], REG["SCRATCH"])
    await a.write(REG["REMOTE_WDATA"], 0x0B5E55ED)
    await a.write(REG["REMOTE_CTRL"], REMOTE_GO | REMOTE_WRITE)
    ctrl = await a.read(REG["REMOTE_CTRL"])
    checks.equal(ctrl & (REMOTE_FLAGS | REMOTE_GO), REMOTE_BUSY, "a: REMOTE_CTRL right after go")
    for name, value in (("REMOTE_ADDR", 0x0FC), ("REMOTE_WDATA", 0xBAD)):
        _, error = await a.access(REG[name], value)
        checks.expect(error, f"a: write to {name} while busy without PSLVERR")
    for name in ("REMOTE_ADDR", "REMOTE_WDATA"):
        _, error = await a.access(REG[name], 0, strobe=0)
        checks.expect(error, f"a: write to {name} with no byte strobed while busy without PSLVERR")
    _, error = await a.access(REG["REMOTE_CTRL"], REMOTE_GO)
    checks.expect(error, "a: go while busy without PSLVERR")
    # Whether go counts as set when its byte is not strobed is not given, so this is only logged
    _, error = await a.access(REG["REMOTE_CTRL"], REMOTE_GO, strobe=0xE)
    env.log.info("a: REMOTE_CTRL write of go with byte 0 not strobed while busy: PSLVERR %d", error)
    _, error = await a.access(REG["REMOTE_CTRL"], REMOTE_WRITE)
    checks.expect(not error, "a: REMOTE_CTRL write without go while busy answers PSLVERR")
    checks.equal(await a.read(REG["REMOTE_ADDR"]), REG["SCRATCH"], "a: REMOTE_ADDR after a refused write")
    checks.equal(await a.read(REG["REMOTE_WDATA"]), 0x0B5E55ED, "a: REMOTE_WDATA after a refused write")
    checks.expect(not await a.read(REG["IRQ_STATUS"]) & IRQ_REMOTE_DONE, "a: remote done set while busy")
    await env.wait_cycles(600)
    dut.sb_cut_ab.value = 0
    start = env.cycles["a"]
    while (ctrl := await a.read(REG["REMOTE_CTRL"])) & REMOTE_BUSY:
        if env.cycles["a"] - start > 12000:
            env._fail("a: remote access still busy after the cut")
        await env.wait_cycles(16)
    flags(ctrl, True, False, "a write resent after a cut")
    checks.equal(await b.read(REG["SCRATCH"]), 0x0B5E55ED, "b: SCRATCH after the resent write")
    checks.expect(await a.read(REG["IRQ_STATUS"]) & IRQ_REMOTE_DONE, "a: remote done not set")
    await a.write(REG["IRQ_ENABLE"], IRQ_REMOTE_DONE)
    await timed_write(env, a, checks, REG["IRQ_STATUS"], IRQ_REMOTE_DONE, 0, "clear of bit 7")

    # The next go clears done and err
    await a.write(REG["REMOTE_ADDR"], REG["SCRATCH"])
    await a.write(REG["REMOTE_CTRL"], REMOTE_GO)
    ctrl = await a.read(REG["REMOTE_CTRL"])
    checks.expect(ctrl & (REMOTE_DONE | REMOTE_ERR) == 0, f"a: REMOTE_CTRL {ctrl:#x} right after a new go")
    checks.finish()


# STATUS and the lane maps after a training with reversal, a dead lane and a noisy one, side effects of
# reads, and every register back at its reset value after a reset of one die
@cocotb.test()
async def status_and_reset(dut):
    env, ports = start_env(dut, 1151)
    checks = Checks(env)
    cocotb.start_soon(watchdog(env, 80000))
    env.channel["a"].reverse = True
    env.channel["b"].fail_lane(3, "stuck0")
    env.channel["b"].error_lanes = [7]
    env.channel["b"].error_rate = 0.05
    await env.start()
    await wait_active(env, ports)
    env.channel["b"].error_rate = 0
    a, b = ports["a"], ports["b"]

    # a transmits reversed on lanes 2 to 17, b transmits straight around lanes 3 and 7
    status = {side: await ports[side].read(REG["STATUS"]) for side in SIDES}
    checks.equal(status["a"], 1 << 8 | STATUS_LINK_UP | LS_ACTIVE, "a: STATUS")
    checks.equal(status["b"], 1 << 9 | STATUS_LINK_UP | LS_ACTIVE, "b: STATUS")
    checks.equal(await a.read(REG["TX_MAP"]), 0x3FFFC, "a: TX_MAP with the link reversed")
    checks.equal(await b.read(REG["RX_MAP"]), 0x0FFFF, "b: RX_MAP with the link reversed")
    checks.equal(await a.read(REG["RX_MAP"]), 0x3FF77, "a: RX_MAP without lanes 3 and 7")
    checks.equal(await b.read(REG["TX_MAP"]), 0x3FF77, "b: TX_MAP without lanes 3 and 7")
    errors = {side: [await ports[side].read(REG[f"LANE_ERR{n}"]) for n in range(18)] for side in SIDES}
    env.log.info("LANE_ERR a %s b %s", errors["a"], errors["b"])
    checks.expect(errors["a"][7] >= 4 and not any(errors["a"][:7] + errors["a"][8:]) and not any(errors["b"]),
                  f"LANE_ERR a {errors['a']} b {errors['b']}, expected lane 7 of a alone at 4 or more")

    # Reads have no side effects
    await axi_round(env, "a", [Burst(True, 1, 0x40000, 1, 64, INCR, data=[0] * 1, strobes=[(1 << 64) - 1])])
    payload = await a.read(REG["STAT_PAYLOAD"])
    checks.equal(payload, 5, "a: STAT_PAYLOAD after one 64-byte write")
    await a.write(REG["DET_L"], 0x50)
    for name in ("STAT_CLEAR", "DET_COMMIT", "TIME_CTRL", "REMOTE_CTRL", "IRQ_STATUS", "IRQ_STATUS"):
        await a.read(REG[name])
    checks.equal(await a.read(REG["STAT_PAYLOAD"]), payload, "a: STAT_PAYLOAD after a read of STAT_CLEAR")
    checks.equal(await a.read(REG["DET_L"]), 0x6050, "a: DET_L after a read of DET_COMMIT")
    checks.equal(await a.read(REG["REMOTE_CTRL"]) & REMOTE_FLAGS, 0, "a: REMOTE_CTRL after reads of it")
    checks.equal(await a.read(REG["IRQ_STATUS"]), IRQ_LINK_UP, "a: IRQ_STATUS after reads of it")

    # A retrain request needs its byte strobed
    retrains = await a.read(REG["STAT_RETRAIN"])
    await a.write(REG["CTRL"], CTRL_RETRAIN, strobe=0xE)
    await env.wait_cycles(2000)
    checks.equal(await a.read(REG["STAT_RETRAIN"]), retrains, "a: STAT_RETRAIN after CTRL[1] without its byte")
    checks.equal(await a.read(REG["STAT_RETRAIN_DROP"]), 0, "a: STAT_RETRAIN_DROP after CTRL[1] without its byte")

    # When a new TIME_INC shows in the visible time is not given, so it is measured and logged
    await a.write(REG["CTRL"], CTRL_TIME_MASTER)
    await a.write(REG["TIME_INC"], 0x02000000)
    access = a.last_edge
    samples = []
    for _ in range(6):
        samples.append((await a.read(REG["TIME_NOW_LO"]), a.last_edge))
    steps = [((y - x) & 0xFFFFFFFF) // (later - edge) for (x, edge), (y, later) in zip(samples, samples[1:])]
    env.log.info("a: TIME_INC written in cycle %d, time per cycle over the reads in cycles %s: %s", access,
                 [edge - access for _, edge in samples], [hex(step) for step in steps])
    checks.expect(steps[-1] == 2 << 16, f"a: time per cycle {steps[-1]:#x} with TIME_INC 2 ns")
    await a.write(REG["TIME_INC"], ENTRY["TIME_INC"][2])
    await a.write(REG["CTRL"], 0)

    # b: remote data, every read-write field away from its reset value, a commit, a pending timer,
    # a stored time half, and a remote access left open on a cut sideband
    ctrl, data = await remote(env, b, REG["ID"])
    checks.equal(data, 0xABD20100, "b: REMOTE_RDATA after a read of ID")
    for name, offset, access, reset, bits in TABLE:
        if access != RW or name in ("REMOTE_ADDR", "REMOTE_WDATA"):
            continue
        value = {"CTRL": CTRL_TIME_MASTER, "DET_L": 0x50, "SB_BIT_TIME": 6, "TIME_INC": 0x02000000,
                 "EVT_TIME_HI": 0x7FFF0000}.get(name, (reset ^ 0x5A5A5A5A) & bits)
        await b.write(offset, value)
    await b.write(REG["DET_COMMIT"], 1)
    await b.write(REG["EVT_CTRL"], 4 | EVT_ARM)
    await b.write(REG["TIME_CTRL"], TIME_SET)
    await env.wait_cycles(4, "b")
    await b.read(REG["TIME_NOW_LO"])
    checks.expect(await b.read(REG["TIME_NOW_HI"]) != 0, "b: TIME_NOW_HI after a set from a non-zero value")
    checks.equal(await b.read(REG["EVT_STATUS"]), 1 << 4, "b: EVT_STATUS with timer 4 armed")
    checks.equal(await b.read(REG["DET_L"]), 0x5050, "b: DET_L after a commit of 0x50")
    dut.sb_cut_ba.value = 1
    await b.write(REG["REMOTE_ADDR"], REG["SCRATCH"])
    await b.write(REG["REMOTE_WDATA"], 0x13579BDF)
    await b.write(REG["REMOTE_CTRL"], REMOTE_GO | REMOTE_WRITE)
    checks.equal(await b.read(REG["REMOTE_CTRL"]) & REMOTE_FLAGS, REMOTE_BUSY, "b: REMOTE_CTRL before its reset")
    await env.reset_die("b")

    # Setup phase in the first cycle after reset
    env.log.info("b: reset, reading its registers from the first cycle after it")
    for name, offset, access, reset, bits in TABLE:
        value = await b.read(offset)
        if reset is not None and name != "STATUS":
            checks.equal(value, reset, f"b: {name} after a reset of b alone")
        if name == "STATUS":
            checks.expect(value in (0, 1), f"b: STATUS reads {value:#x} a few cycles after its reset")
    checks.expect(not dut.b_irq.value, "b: irq high after its reset")
    dut.sb_cut_ba.value = 0
    await wait_active(env, ports)
    await env.wait_cycles(2000)
    checks.equal(await b.read(REG["IRQ_STATUS"]), IRQ_LINK_UP, "b: IRQ_STATUS after the new link, no remote done")
    checks.equal(await b.read(REG["REMOTE_CTRL"]) & REMOTE_FLAGS, 0, "b: REMOTE_CTRL after the new link")
    checks.equal(await a.read(REG["SCRATCH"]), 0, "a: SCRATCH, written by no one")
    checks.finish()


# No-progress source: a software retrain with the retrain limit at 0 and flits outstanding takes the link down
@cocotb.test()
async def irq_no_progress(dut):
    quiet_none()
    env, ports = start_env(dut, 1161)
    checks = Checks(env)
    cocotb.start_soon(watchdog(env, 60000))
    await env.start()
    await wait_active(env, ports)
    a, b = ports["a"], ports["b"]

    # Stream class traffic from a that nobody checks keeps sequenced flits outstanding
    await a.write(REG["REPLAY_LIMIT"], 0x008)
    dut.a_s_stream_data.value = random.Random(1161).getrandbits(2048)
    dut.a_s_stream_valid.value = 0xF
    dut.b_m_stream_ready.value = 0xF
    await env.wait_cycles(1000)
    before = {side: await read_counters(ports[side]) for side in SIDES}
    for side in SIDES:
        await ports[side].write(REG["IRQ_STATUS"], IRQ_ALL)
    await a.write(REG["IRQ_ENABLE"], IRQ_NO_PROGRESS)
    await a.write(REG["CTRL"], CTRL_RETRAIN)
    await wait_state(env, a, lambda s: not s & STATUS_LINK_UP, "link down", 2000, poll=4)
    await env.wait_cycles(IRQ_DELAY + 1, "a")
    checks.expect(bool(dut.a_irq.value), "a: irq low with the no-progress source enabled and set")
    await wait_active(env, ports)
    await env.wait_cycles(500)

    change, irq = {}, {}
    for side in SIDES:
        change[side] = delta(before[side], await read_counters(ports[side]))
        irq[side] = await ports[side].read(REG["IRQ_STATUS"])
        env.log.info("%s: IRQ_STATUS %#x, counters %s", side, irq[side], {k: v for k, v in change[side].items() if v})
        check_irq_counters(checks, side, irq[side], change[side], "software retrain without progress")
        checks.equal(irq[side] & (IRQ_LINK_UP | IRQ_LINK_LOST), IRQ_LINK_UP | IRQ_LINK_LOST,
                     f"{side}: link bits after the link was taken down")
    checks.expect(change["a"]["STAT_LINK_FAIL"] == 1 and change["a"]["STAT_RETRAIN_DROP"] == 1
                  and change["a"]["STAT_RETRAIN"] == 0,
                  f"a: {change['a']['STAT_LINK_FAIL']} link failures, {change['a']['STAT_RETRAIN_DROP']} refused "
                  f"and {change['a']['STAT_RETRAIN']} retrains for one request turned into a link loss")
    checks.expect(change["b"]["STAT_LINK_FAIL"] == 0, "b: link failure counted on the far die")

    # Bit 9 sits in byte 1, so a clear needs that byte strobed
    await timed_write(env, a, checks, REG["IRQ_STATUS"], IRQ_NO_PROGRESS, 1, "W1C of bit 9 with byte 0 alone",
                      strobe=0x1)
    await timed_write(env, a, checks, REG["IRQ_STATUS"], IRQ_NO_PROGRESS, 0, "W1C of bit 9 with byte 1",
                      strobe=0x2)
    checks.equal(await a.read(REG["IRQ_STATUS"]), IRQ_LINK_UP | IRQ_LINK_LOST, "a: IRQ_STATUS after W1C of bit 9")
    checks.finish()


class AccessTrace:
    """Per-cycle record of one die's APB write access phases and its irq pin."""

    def __init__(self, env, side):
        dut = env.dut
        self.env = env
        self.side = side
        self.select = Sig(getattr(dut, f"{side}_s_apb_psel"))
        self.enable = Sig(getattr(dut, f"{side}_s_apb_penable"))
        self.write = Sig(getattr(dut, f"{side}_s_apb_pwrite"))
        self.irq = Sig(getattr(dut, f"{side}_irq"))
        self.accesses = set()
        self.levels = {}
        self.running = True

    async def run(self):
        period = self.env.period[self.side]
        while self.running:
            await RisingEdge(self.env.clock[self.side])
            edge = round(get_sim_time("fs") / period)
            if self.select.get() and self.enable.get() and self.write.get():
                self.accesses.add(edge)
            self.levels[edge] = self.irq.get()

    def pulses(self):
        edges = sorted(self.levels)
        found, start = [], None
        for edge in edges:
            if self.levels[edge] and start is None:
                start = edge
            if not self.levels[edge] and start is not None:
                found.append((start, edge - start))
                start = None
        return found


# Remote done raised while IRQ_STATUS[7] is cleared every other cycle: an event in the cycle of a
# clear must survive it
@cocotb.test()
async def irq_clear_race(dut):
    env, ports = start_env(dut, 1171)
    checks = Checks(env)
    cocotb.start_soon(watchdog(env, 60000))
    await env.start()
    await wait_active(env, ports)
    a = ports["a"]
    await a.write(REG["IRQ_STATUS"], IRQ_ALL)
    await a.write(REG["IRQ_ENABLE"], IRQ_REMOTE_DONE)
    await a.write(REG["REMOTE_ADDR"], REG["SCRATCH"])
    cases = {1: 0, 2: 0}
    for trial in range(12):
        await a.write(REG["REMOTE_CTRL"], REMOTE_GO)
        go = a.last_edge
        trace = AccessTrace(env, "a")
        task = cocotb.start_soon(trace.run())
        await env.wait_cycles(1 + trial % 2, "a")
        while True:
            await a.write(REG["IRQ_STATUS"], IRQ_REMOTE_DONE)
            pulses = trace.pulses()
            if pulses and a.last_edge > pulses[-1][0] + pulses[-1][1] + 4:
                break
            if a.last_edge - go > 6000:
                break
        trace.running = False
        await task
        pulses = trace.pulses()
        ctrl = await a.read(REG["REMOTE_CTRL"])
        status = await a.read(REG["IRQ_STATUS"])
        what = f"a: remote access {trial}"
        if not checks.expect(len(pulses) == 1, f"{what}: irq pulses {pulses} under a clear every other cycle, "
                                               f"REMOTE_CTRL {ctrl:#x}"):
            continue
        rise, width = pulses[0]
        # The event is two cycles before the rise; on an access phase the bit lives until the next clear
        on_clear = rise - IRQ_DELAY in trace.accesses
        cases[2 if on_clear else 1] += 1
        checks.expect(width == (2 if on_clear else 1),
                      f"{what}: irq high for {width} cycles from cycle {rise}, event "
                      f"{'in' if on_clear else 'between'} clear access phases")
        checks.expect(ctrl & REMOTE_FLAGS == REMOTE_DONE and not status & IRQ_REMOTE_DONE,
                      f"{what}: REMOTE_CTRL {ctrl:#x}, IRQ_STATUS {status:#x} after the clears")
    env.log.info("remote done events between clears %d, in the cycle of a clear %d", cases[1], cases[2])
    checks.expect(cases[2] > 0, "no remote done event fell in the cycle of a clear")
    checks.finish()


# STAT_FLITS against the sequenced flits seen on the lanes, read and cleared back to back: a clear keeps
# the events of its own cycle, and a read returns every event before its access phase
@cocotb.test()
async def counter_clear_exact(dut):
    quiet_none()
    env, ports = start_env(dut, 1181)
    checks = Checks(env)
    cocotb.start_soon(watchdog(env, 80000))
    for side in SIDES:
        env.gaps[side] = ReadyGaps(random.Random(0), 0, 0)
    channel = env.channel["a"]
    monitor = FlitMonitor(channel.name)
    channel.monitor = monitor
    taken = []
    plain_send = channel.send

    def send(word, now_fs):
        taken.append(round(now_fs / env.period["a"]))
        plain_send(word, now_fs)
    channel.send = send
    await env.start()
    await wait_active(env, ports)
    a = ports["a"]
    # Stream class traffic that nobody checks, in bursts as b's consumer stalls, so that windows hold
    # anything from no flit to many
    dut.a_s_stream_data.value = random.Random(1181).getrandbits(2048)
    dut.a_s_stream_valid.value = 0xF

    async def bursts():
        pick = random.Random(1182)
        while True:
            dut.b_m_stream_ready.value = pick.choice((0, 0x1, 0xF))
            await env.wait_cycles(pick.randrange(1, 60), "b")
    cocotb.start_soon(bursts())
    await env.wait_cycles(500)

    rng = random.Random(1181)
    windows = []
    clear = None
    for _ in range(150):
        if rng.random() < 0.7:
            await a.write(REG["STAT_CLEAR"], 0)
            clear = a.last_edge
        value = await a.read(REG["STAT_FLITS"])
        if clear is not None:
            windows.append((clear, a.last_edge, value))
        await env.wait_cycles(rng.randrange(1, 6), "a")
    await env.wait_cycles(200)

    # The lane transmitter takes a first beat a fixed number of cycles before the PHY does, with no ready gaps
    starts = sorted(taken[f["cycle"] - 1] for f in monitor.flits if f["kind"] == KIND_SEQ)
    replays = monitor.rewinds
    fits = []
    for lag in range(0, 64):
        misses = [(c, r, v, sum(1 for s in starts if c <= s - lag < r)) for c, r, v in windows]
        misses = [m for m in misses if m[2] != m[3]]
        fits.append((len(misses), lag, misses[:4]))
    best = min(fits)
    perfect = [lag for count, lag, _ in fits if count == 0]
    env.log.info("lags that explain every window: %s", perfect)
    checks.expect(len(perfect) <= 1, f"the windows do not tell lags {perfect} apart")
    env.log.info("%d windows holding %d flits, %d sequenced flits, %d rewinds, best lag %d with %d misses %s",
                 len(windows), sum(v for _, _, v in windows), len(starts), replays, best[1], best[0], best[2])
    checks.expect(best[0] == 0, f"no fixed lag explains STAT_FLITS after a clear: best lag {best[1]} misses "
                                f"{best[0]} of {len(windows)} windows, (clear, read, value, flits) {best[2]}")
    checks.expect(sum(v for _, _, v in windows) > 100, "too few flits in the windows to judge")
    checks.finish()


# A far-die access against an APB access on one register, swept cycle by cycle across the end of
# the request frame on the sideband
SWEEP = range(-4, 13)
FRAME_BITS = 74


async def frame_start(env, line, limit=4000):
    """Edge of the first low cycle on a sideband line."""
    period = env.period["a"]
    for _ in range(limit):
        await RisingEdge(env.clock["a"])
        if not line.get():
            return round(get_sim_time("fs") / period)
    env._fail(f"no sideband frame within {limit} cycles")


async def access_at(env, apb, edge, address, value=None):
    """Access phase in exactly cycle ``edge``."""
    period = env.period[apb.side]
    while round(get_sim_time("fs") / period) < edge - 2:
        await RisingEdge(env.clock[apb.side])
    if round(get_sim_time("fs") / period) != edge - 2:
        env._fail(f"{apb.side}: too late for an access phase in cycle {edge}")
    data, error = await apb.access(address, value)
    if apb.last_edge != edge or error:
        env._fail(f"{apb.side}: access phase in cycle {apb.last_edge}, PSLVERR {error}, wanted cycle {edge}")
    return data


@cocotb.test()
async def far_apb_order(dut):
    env, ports = start_env(dut, 1191)
    checks = Checks(env)
    cocotb.start_soon(watchdog(env, 150000))
    await env.start()
    await wait_active(env, ports)
    a, b = ports["a"], ports["b"]
    line = Sig(dut.u_die_a.sb_tx)
    bit_time = ENTRY["SB_BIT_TIME"][2]
    old, local, far = 0x0000AAAA, 0x0000BBBB, 0x0000CCCC
    after = {}

    # Each kind answers one question per offset: did the far access run after the APB access?
    for kind in ("write_write", "read_write", "write_read"):
        for offset in SWEEP:
            await b.write(REG["SCRATCH"], old)
            far_write = kind != "read_write"
            await a.write(REG["REMOTE_ADDR"], REG["SCRATCH"])
            await a.write(REG["REMOTE_WDATA"], far)
            await a.write(REG["REMOTE_CTRL"], REMOTE_GO | (REMOTE_WRITE if far_write else 0))
            end = await frame_start(env, line) + FRAME_BITS * bit_time
            seen = await access_at(env, b, end + offset, REG["SCRATCH"], None if kind == "write_read" else local)
            start = env.cycles["a"]
            while (ctrl := await a.read(REG["REMOTE_CTRL"])) & REMOTE_BUSY:
                if env.cycles["a"] - start > 6000:
                    env._fail(f"a: remote access of the {kind} sweep still busy")
                await env.wait_cycles(16)
            checks.expect(ctrl & REMOTE_FLAGS == REMOTE_DONE, f"{kind} {offset}: REMOTE_CTRL {ctrl:#x}")
            final = await b.read(REG["SCRATCH"])
            if kind == "write_write":
                checks.expect(final in (local, far), f"{kind} {offset}: SCRATCH {final:#x}")
                after[kind, offset] = final == far
            elif kind == "read_write":
                data = await a.read(REG["REMOTE_RDATA"])
                checks.expect(data in (old, local) and final == local,
                              f"{kind} {offset}: far read {data:#x}, SCRATCH {final:#x}")
                after[kind, offset] = data == local
            else:
                checks.expect(seen in (old, far) and final == far, f"{kind} {offset}: APB read {seen:#x}, "
                                                                   f"SCRATCH {final:#x}")
                after[kind, offset] = seen == old

    # The far access runs after the APB access exactly up to one boundary, the same for every kind
    rows = {kind: "".join("A" if after[kind, offset] else "B" for offset in SWEEP)
            for kind in ("write_write", "read_write", "write_read")}
    env.log.info("far access after (A) or before (B) the APB access, offsets %d to %d from the frame end: %s",
                 SWEEP[0], SWEEP[-1], rows)
    for kind, row in rows.items():
        checks.expect(row == "A" * row.count("A") + "B" * row.count("B") and 0 < row.count("A") < len(row),
                      f"{kind}: order {row} over the sweep is not one boundary inside it")
    checks.expect(len(set(rows.values())) == 1, f"the three kinds place the boundary differently: {rows}")
    checks.finish()


async def read_time(apb):
    """Visible time from TIME_NOW_LO and the stored high half, with the cycle it belongs to."""
    low = await apb.read(REG["TIME_NOW_LO"])
    edge = apb.last_edge
    return (await apb.read(REG["TIME_NOW_HI"])) << 32 | low, edge


class EventWatch:
    """Cycle and bits of every ``tp_event`` pulse of one die."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.pin = Sig(getattr(env.dut, f"{side}_tp_event"))
        self.fired = []

    async def run(self, cycles):
        period = self.env.period[self.side]
        for _ in range(cycles):
            await RisingEdge(self.env.clock[self.side])
            if self.pin.get():
                self.fired.append((round(get_sim_time("fs") / period), self.pin.get()))


# A timer due in cycle X fires in X+2, unless a cancel or a new arm comes in X+1, where the firing is decided
@cocotb.test()
async def timer_races(dut):
    quiet_none()
    env, ports = start_env(dut, 1201)
    checks = Checks(env)
    cocotb.start_soon(watchdog(env, 30000))
    await env.start()
    env.reset_n["b"].value = 0
    env.in_reset["b"] = True
    apb = ports["a"]
    await apb.write(REG["CTRL"], CTRL_TIME_MASTER)
    far_future = 0x7FFF0000 << 32

    # Cycle of the arm or cancel relative to X, its kind, and whether the timer still fires in X+2.
    # A timing-port transfer in cycle t arms in t+1.
    port = "port"
    for lag, command, fires in ((None, None, True), (1, EVT_CANCEL, False), (2, EVT_CANCEL, True),
                                (3, EVT_CANCEL, True), (1, EVT_ARM, False), (2, EVT_ARM, True),
                                (3, EVT_ARM, True), (1, port, False), (2, port, True), (3, port, True)):
        now_value, now_edge = await read_time(apb)
        arm = now_edge + 20
        due = arm + 30
        target = now_value + (due - now_edge) * TIME_PER_CYCLE
        await apb.write(REG["EVT_TIME_HI"], target >> 32)
        await apb.write(REG["EVT_TIME_LO"], target & 0xFFFFFFFF)
        watch = EventWatch(env, "a")
        watcher = cocotb.start_soon(watch.run(arm + 60 - apb.edge()))
        await access_at(env, apb, arm, REG["EVT_CTRL"], 4 | EVT_ARM)
        if command == EVT_ARM:
            await apb.write(REG["EVT_TIME_HI"], far_future >> 32)
        if command == port:
            await schedule_at(env, "a", due + lag - 1, 4, far_future)
        elif lag is not None:
            await access_at(env, apb, due + lag - 1, REG["EVT_CTRL"], 4 | command)
        await watcher
        wanted = [(due + 2, 1 << 4)] if fires else []
        kind = {EVT_CANCEL: "cancel pulse", EVT_ARM: "arm pulse", port: "timing-port arm"}.get(command)
        what = "no pulse" if lag is None else f"{kind} in X+{lag}"
        checks.expect(watch.fired == wanted, f"a: timer 4 due in cycle X = {due}, {what}: fired {watch.fired}, "
                                             f"expected {wanted}")
        pending = await apb.read(REG["EVT_STATUS"])
        checks.equal(pending, 1 << 4 if command in (EVT_ARM, port) else 0, f"a: EVT_STATUS after {what}")
        await apb.write(REG["EVT_CTRL"], 4 | EVT_CANCEL)
    checks.finish()


async def at_edge(env, side, edge):
    """Resume in the callback of rising edge ``edge`` of one die."""
    period = env.period[side]
    while round(get_sim_time("fs") / period) < edge:
        await RisingEdge(env.clock[side])


async def schedule_at(env, side, edge, index, target):
    """Timing-port transfer in exactly cycle ``edge``."""
    dut = env.dut
    await at_edge(env, side, edge - 1)
    getattr(dut, f"{side}_tp_sched_idx").value = index
    getattr(dut, f"{side}_tp_sched_time").value = target
    getattr(dut, f"{side}_tp_sched_valid").value = 1
    await at_edge(env, side, edge)
    if not getattr(dut, f"{side}_tp_sched_ready").value:
        env._fail(f"{side}: tp_sched_ready low in cycle {edge}")
    getattr(dut, f"{side}_tp_sched_valid").value = 0


# Steps of the visible time over a pending target, and timing-port arms held back by register pulses
@cocotb.test()
async def timer_step_and_port(dut):
    quiet_none()
    env, ports = start_env(dut, 1211)
    checks = Checks(env)
    cocotb.start_soon(watchdog(env, 30000))
    await env.start()
    env.reset_n["b"].value = 0
    env.in_reset["b"] = True
    apb = ports["a"]
    await apb.write(REG["CTRL"], CTRL_TIME_MASTER)

    # A step forward over the target fires the timer, a step back never fires it again
    now_value, now_edge = await read_time(apb)
    target = now_value + 200 * TIME_PER_CYCLE
    await apb.write(REG["EVT_TIME_HI"], target >> 32)
    await apb.write(REG["EVT_TIME_LO"], target & 0xFFFFFFFF)
    await apb.write(REG["EVT_CTRL"], 3 | EVT_ARM)
    await apb.write(REG["TIME_VALUE_HI"], 0)
    await apb.write(REG["TIME_VALUE_LO"], 400 * TIME_PER_CYCLE)
    watch = EventWatch(env, "a")
    watcher = cocotb.start_soon(watch.run(900))
    step = apb.edge() + 10
    await access_at(env, apb, step, REG["TIME_CTRL"], TIME_STEP)
    await env.wait_cycles(40, "a")
    back = (-800 * TIME_PER_CYCLE) & TIME_MASK
    await apb.write(REG["TIME_VALUE_HI"], back >> 32)
    await apb.write(REG["TIME_VALUE_LO"], back & 0xFFFFFFFF)
    await apb.write(REG["TIME_CTRL"], TIME_STEP)
    await watcher
    # Pulse in step+1, new offset from step+3, so the target is reached in step+3 and fires in step+5
    checks.expect(watch.fired == [(step + 5, 1 << 3)],
                  f"a: timer 3 stepped over in cycle {step}: fired {watch.fired}, expected {[(step + 5, 8)]}")
    checks.equal(await apb.read(REG["EVT_STATUS"]), 0, "a: EVT_STATUS after the steps")

    # A timing-port transfer in cycle t arms in t+1, or in t+2 when a register pulse comes in t+1
    for pulse in (False, True):
        now_value, now_edge = await read_time(apb)
        transfer = now_edge + 20
        watch = EventWatch(env, "a")
        watcher = cocotb.start_soon(watch.run(60))
        port = cocotb.start_soon(schedule_at(env, "a", transfer, 6, 0))
        if pulse:
            await access_at(env, apb, transfer, REG["EVT_CTRL"], 7 | EVT_CANCEL)
        await port
        await watcher
        # A target in the past fires three cycles after the arm
        fire = transfer + (2 if pulse else 1) + 3
        checks.expect(watch.fired == [(fire, 1 << 6)],
                      f"a: timing-port arm of a past target in cycle {transfer}, register pulse in the next "
                      f"cycle {pulse}: fired {watch.fired}, expected {[(fire, 1 << 6)]}")
    checks.finish()


# TIME_NOW_LO read on either side of a carry into the high half: the stored half is of the same cycle
@cocotb.test()
async def time_snapshot_carry(dut):
    env, ports = start_env(dut, 1221)
    checks = Checks(env)
    cocotb.start_soon(watchdog(env, 20000))
    await env.start()
    env.reset_n["b"].value = 0
    env.in_reset["b"] = True
    apb = ports["a"]
    await apb.write(REG["CTRL"], CTRL_TIME_MASTER)
    for offset in (-2, -1, 0, 1):
        value = (5 << 32) - 40 * TIME_PER_CYCLE
        await apb.write(REG["TIME_VALUE_HI"], value >> 32)
        await apb.write(REG["TIME_VALUE_LO"], value & 0xFFFFFFFF)
        await apb.write(REG["TIME_CTRL"], TIME_SET)
        # The set value is the time of the cycle two after the access phase, so the carry is in that plus 40
        carry = apb.last_edge + 2 + 40
        low = await access_at(env, apb, carry + offset, REG["TIME_NOW_LO"])
        high = await apb.read(REG["TIME_NOW_HI"])
        wanted = (5 << 32) + offset * TIME_PER_CYCLE
        checks.expect(high << 32 | low == wanted, f"a: TIME_NOW read {offset} cycles from the carry: "
                                                  f"{high:#x}_{low:08x}, expected {wanted >> 32:#x}_{wanted & 0xFFFFFFFF:08x}")
    checks.finish()
