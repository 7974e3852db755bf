"""Two dies' time units joined by a model of the time flit path."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

PERIOD_FS = 3_000_000
PERIOD_SLOW_FS = 3_000_300
TIME_INC = 0x0300_0000
FRAC = 1 << 16
MASK64 = (1 << 64) - 1

# Flit path, in sender cycles from the packer's handover to the PHY taking the
# first word, then wire time, then receiver cycles from the earliest lane to
# rx_time_valid
DEPART_CYCLES = 4
WIRE_FS = 8 * PERIOD_FS
RECEIVE_CYCLES = 6

# Payload layout
PL_NUM = 0
PL_MASTER = 8
PL_DEP_VALID = 9
PL_ARR_VALID = 10
PL_LOCKED = 11
PL_DEP_NUM = 16
PL_ARR_NUM = 24
PL_DEP = 32
PL_ARR = 96
PL_OFFSET = 160


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def signed64(value):
    value &= MASK64
    return value - (1 << 64) if value >> 63 else value


class Die:
    """One time unit with its clock, packer, lane stamps and receive path."""

    def __init__(self, dut, name, period_fs, rng):
        self.dut = dut
        self.name = name
        self.period_fs = period_fs
        self.rng = rng
        self.clk = getattr(dut, f"clk_{name}")
        self.rst_n = getattr(dut, f"rst_n_{name}")
        self.cycle = 0
        self.edge_fs = 0
        self.far = None
        self.extra_receive = 0
        self.phy_gaps = 0
        self.drop_numbers = set()
        self.drop_all = False
        # Extra cycles on the way out of this die up to the far earliest lane
        self.path_cycles = 0
        self.hold_numbers = {}
        self.last_departure = 0
        self.inbound = []
        self.rx_due = {}
        self.departures = {}
        self.stamp_due = {}
        self.ack = 0
        self.sent = []
        self.dep_stamps = {}
        self.arr_stamps = {}
        self.hooks = []
        self.values = {}
        self.active = 0
        # ls_retrain follows this when it is not None, in step with ls_active
        self.retrain = None
        self.cfg_due = {}

    def sig(self, name):
        return getattr(self.dut, f"{self.name}_{name}")

    def set(self, name, value):
        self.sig(name).value = value

    def get(self, name):
        return int(self.sig(name).value)

    def idle_inputs(self, master):
        self.set("cfg_time_master", int(master))
        self.set("cfg_time_inc", TIME_INC)
        self.set("cfg_sync_interval", 256)
        self.set("cfg_servo_gain", 0x42)
        self.set("cfg_servo_step", 0)
        for name in ("cfg_time_set", "cfg_time_step", "cfg_evt_wr", "cfg_evt_cancel",
                     "ls_active", "ls_retrain", "pk_tm_ack", "lt_time_stamp_valid",
                     "rx_time_valid", "tp_sched_valid"):
            self.set(name, 0)
        for name in ("cfg_time_value", "cfg_evt_idx", "cfg_evt_time", "lt_time_stamp",
                     "rx_time_payload", "rx_time_stamp", "tp_sched_idx", "tp_sched_time"):
            self.set(name, 0)

    async def reset(self, cycles):
        self.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.clk)
        self.rst_n.value = 1

    def start_clock(self):
        cocotb.start_soon(Clock(self.clk, self.period_fs, unit="fs").start())

    def drive(self):
        self.set("ls_active", self.active)
        if self.retrain is not None:
            self.set("ls_retrain", self.retrain)
        for name, value in self.cfg_due.pop(self.cycle, []):
            self.set(name, value)
        self.set("pk_tm_ack", self.ack)
        stamp = self.stamp_due.pop(self.cycle, None)
        self.set("lt_time_stamp_valid", int(stamp is not None))
        if stamp is not None:
            self.set("lt_time_stamp", stamp)
        rx = self.rx_due.pop(self.cycle, None)
        self.set("rx_time_valid", int(rx is not None))
        if rx is not None:
            self.set("rx_time_payload", rx[0])
            self.set("rx_time_stamp", rx[1])

    def sample(self):
        was_locked = self.values.get("tm_locked", 0)
        was_requested = self.values.get("tm_tx_req", 0)
        for name in ("tm_mono", "tm_time", "tm_locked", "tm_far_locked", "tm_tx_req", "tp_event",
                     "st_evt_pending", "tp_sched_ready", "tm_offset"):
            self.values[name] = self.get(name)
        mono = self.values["tm_mono"]

        # The lock flag of a new payload is our lock when it was built
        if self.values["tm_tx_req"] and not was_requested:
            flag = field(self.get("tm_tx_payload"), PL_LOCKED, 1)
            assert flag in (was_locked, self.values["tm_locked"]), "payload lock flag"

        # Packer handover
        req = self.values["tm_tx_req"]
        handover = req and self.ack
        if handover:
            payload = self.get("tm_tx_payload")
            gaps = self.rng.randrange(self.phy_gaps + 1)
            hold = self.hold_numbers.pop(field(payload, PL_NUM, 8), 0)
            departure = max(self.cycle + DEPART_CYCLES + gaps + hold, self.last_departure + 2)
            self.departures[departure] = payload
            self.last_departure = departure
            self.sent.append((self.cycle, payload))
        # Like the replay unit, take no time flit while another waits to go out
        self.ack = int(bool(req) and not handover and self.rng.random() < 0.6 and
                       self.last_departure <= self.cycle + 2 and bool(self.active))

        # PHY takes the first word
        payload = self.departures.pop(self.cycle, None)
        if payload is not None:
            self.stamp_due[self.cycle + 1] = mono
            self.dep_stamps[field(payload, PL_NUM, 8)] = mono
            if field(payload, PL_NUM, 8) in self.drop_numbers:
                self.drop_numbers.discard(field(payload, PL_NUM, 8))
            elif self.far is not None and not self.drop_all:
                arrival = self.edge_fs + WIRE_FS + self.path_cycles * self.period_fs
                self.far.inbound.append([arrival, payload])

        # Earliest lane of a far flit
        while self.inbound and self.inbound[0][0] <= self.edge_fs:
            _, payload = self.inbound.pop(0)
            # A flit that reaches a die out of ACTIVE is lost in its retraining lanes
            if not self.active:
                continue
            self.arr_stamps[field(payload, PL_NUM, 8)] = mono
            self.rx_due[self.cycle + RECEIVE_CYCLES + self.extra_receive] = (payload, mono)

        for hook in self.hooks:
            hook(self)

    async def run(self):
        while True:
            self.drive()
            await ReadOnly()
            self.sample()
            await RisingEdge(self.clk)
            self.cycle += 1
            self.edge_fs = get_sim_time("fs")


class Pair:
    """Master die a and slave die b."""

    def __init__(self, dut, seed, slow_b=False, slow_a=False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.a = Die(dut, "a", PERIOD_SLOW_FS if slow_a else PERIOD_FS, random.Random(seed + 1))
        self.b = Die(dut, "b", PERIOD_SLOW_FS if slow_b else PERIOD_FS, random.Random(seed + 2))
        self.a.far = self.b
        self.b.far = self.a
        self.offsets = []
        self.trims = []
        self.steps = []
        self.b.hooks.append(self.measure)

    def measure(self, die):
        a_time = int(self.dut.a_tm_time.value)
        since_edge = die.edge_fs - self.a.edge_fs
        interpolated = signed64(die.values["tm_time"] - a_time) / FRAC - \
            since_edge * 3.0 / self.a.period_fs
        self.offsets.append((die.cycle, interpolated, die.values["tm_locked"]))
        trim = int(self.dut.u_b.u_servo.trim_reg.value)
        trim -= (trim >> 31) << 32
        self.trims.append((die.cycle, trim * 2.0 ** -32 / 3.0 * 1e6))
        self.steps.append((die.cycle, int(self.dut.u_b.u_servo.step_reg.value)))

    async def start(self, skew_cycles=37):
        self.a.idle_inputs(master=True)
        self.b.idle_inputs(master=False)
        self.a.start_clock()
        self.b.start_clock()
        b_reset = cocotb.start_soon(self.b.reset(5 + skew_cycles))
        await self.a.reset(5)
        await b_reset
        await RisingEdge(self.a.clk)
        cocotb.start_soon(self.a.run())
        cocotb.start_soon(self.b.run())

    async def cycles(self, die, count):
        for _ in range(count):
            await RisingEdge(die.clk)

    def check_payloads(self, die, master, missing_allowed):
        """Every sent payload against the layout and the stamps the model gave."""
        previous = None
        missing = 0
        for _, payload in die.sent:
            number = field(payload, PL_NUM, 8)
            assert field(payload, PL_MASTER, 1) == int(master)
            assert field(payload, 12, 4) == 0 and field(payload, 224, 32) == 0
            if previous is not None:
                assert number == (previous + 1) & 0xFF, "time flit numbers not consecutive"
                if field(payload, PL_DEP_VALID, 1):
                    assert field(payload, PL_DEP_NUM, 8) == previous
                else:
                    missing += 1
            if field(payload, PL_DEP_VALID, 1):
                dep_number = field(payload, PL_DEP_NUM, 8)
                assert field(payload, PL_DEP, 64) == die.dep_stamps[dep_number]
            if field(payload, PL_ARR_VALID, 1):
                arr_number = field(payload, PL_ARR_NUM, 8)
                assert field(payload, PL_ARR, 64) == die.arr_stamps[arr_number]
            previous = number
        assert missing <= missing_allowed, f"{missing} departure stamps missing"
        return len(die.sent)

    def lock_cycle(self, since=0):
        for cycle, _, locked in self.offsets:
            if cycle >= since and locked:
                return cycle
        return None
