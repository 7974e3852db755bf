"""Register block against a model of the register map."""
import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbHost

import abd_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]

# offset: (name, reset, writable mask, kind) with kind RW, RO, WO, W1C
REGS = {
    0x000: ("ID", 0xABD20100, 0, "RO"),
    0x004: ("CTRL", 0, 0x1, "RW"),
    0x008: ("STATUS", None, 0, "RO"),
    0x00C: ("TX_MAP", None, 0, "RO"),
    0x010: ("RX_MAP", None, 0, "RO"),
    0x014: ("DET_L", 96, 0xFF, "RW"),
    0x018: ("DET_COMMIT", 0, 0, "WO"),
    0x01C: ("ARB_WEIGHT", 0x1111111, 0x0FFFFFFF, "RW"),
    0x020: ("MARKER_PERIOD", 256, 0xFFFC, "RW"),
    0x024: ("SB_BIT_TIME", 4, 0xFF, "RW"),
    0x028: ("REPLAY_TIMEOUT", 256, 0xFFFF, "RW"),
    0x02C: ("REPLAY_LIMIT", 0x308, 0xFFF, "RW"),
    0x030: ("SYNC_INTERVAL", 256, 0xFFFF, "RW"),
    0x034: ("SERVO_GAIN", 0x42, 0xFF, "RW"),
    0x038: ("SERVO_STEP", 0, 0xFFFFFFFF, "RW"),
    0x03C: ("LANE_FAIL_LIMIT", 3, 0xF, "RW"),
    0x040: ("IRQ_STATUS", 0, 0x7FF, "W1C"),
    0x044: ("IRQ_ENABLE", 0, 0x7FF, "RW"),
    0x048: ("TIME_INC", 0x03000000, 0xFFFFFFFF, "RW"),
    0x04C: ("TIME_CTRL", 0, 0, "WO"),
    0x050: ("TIME_VALUE_LO", 0, 0xFFFFFFFF, "RW"),
    0x054: ("TIME_VALUE_HI", 0, 0xFFFFFFFF, "RW"),
    0x058: ("TIME_NOW_LO", None, 0, "RO"),
    0x05C: ("TIME_NOW_HI", 0, 0, "RO"),
    0x060: ("TIME_OFFSET", None, 0, "RO"),
    0x070: ("EVT_CTRL", 0, 0x7, "RW"),
    0x074: ("EVT_STATUS", None, 0, "RO"),
    0x080: ("EVT_TIME_LO", 0, 0xFFFFFFFF, "RW"),
    0x084: ("EVT_TIME_HI", 0, 0xFFFFFFFF, "RW"),
    0x090: ("SCRATCH", 0, 0xFFFFFFFF, "RW"),
    0x2FC: ("STAT_CLEAR", 0, 0, "WO"),
    0x300: ("REMOTE_ADDR", 0, 0xFFF, "RW"),
    0x304: ("REMOTE_WDATA", 0, 0xFFFFFFFF, "RW"),
    0x308: ("REMOTE_CTRL", 0, 0, "CMD"),
    0x30C: ("REMOTE_RDATA", 0, 0, "RO"),
}
STATS = {
    0x200: "ev_crc_err", 0x204: "ev_nak_sent", 0x208: "ev_replay",
    0x20C: "ev_timeout", 0x210: "ev_retrain", 0x214: "ev_repair",
    0x218: "ev_sb_err", 0x21C: "ev_det_late", 0x224: "ev_flit_sent",
    0x228: "ev_payload_slots", 0x22C: "ev_marker_err", 0x230: "ev_train_fail",
    0x234: "ev_rsp_err", 0x238: "ev_beat_drop", 0x23C: "ev_retrain_drop",
    0x240: "ev_link_fail", 0x244: "ev_det_drop",
}
for off in STATS:
    REGS[off] = ("STAT", 0, 0, "RO")
REGS[0x220] = ("STAT_DET_SLACK", None, 0, "RO")
for lane in range(18):
    REGS[0x400 + 4 * lane] = ("LANE_ERR", None, 0, "RO")

IRQ_BIT = {"ev_train_fail": 2, "ev_retrain": 3, "ev_timeout": 4,
           "ev_det_late": 5, "ev_repair": 6, "ev_rsp_err": 8, "ev_link_fail": 9,
           "ev_det_drop": 10}
COUNT_EVENTS = ("ev_payload_slots", "ev_det_drop")
EVENTS = list(STATS.values())

CFG_RESET = {
    "cfg_time_master": 0, "cfg_det_l": 96, "cfg_arb_weight": 0x1111111,
    "cfg_marker_period": 256, "cfg_sb_bit_time": 4, "cfg_replay_timeout": 256,
    "cfg_replay_limit": 8, "cfg_retrain_limit": 3, "cfg_sync_interval": 256, "cfg_servo_gain": 0x42,
    "cfg_servo_step": 0, "cfg_lane_fail_limit": 3, "cfg_time_inc": 0x03000000,
    "cfg_time_value": 0, "cfg_evt_time": 0, "cfg_evt_idx": 0,
    "cfg_retrain_req": 0, "cfg_det_l_commit": 0, "cfg_time_set": 0,
    "cfg_time_step": 0, "cfg_evt_wr": 0, "cfg_evt_cancel": 0,
}


def status_inputs(rng):
    return {
        "ls_state": rng.getrandbits(4), "ls_tx_map": rng.getrandbits(18),
        "ls_rx_map": rng.getrandbits(18), "ls_tx_reverse": rng.getrandbits(1),
        "ls_rx_reverse": rng.getrandbits(1), "ls_tx_width8": rng.getrandbits(1),
        "ls_rx_width8": rng.getrandbits(1), "ls_failed": rng.getrandbits(1),
        "tm_locked": rng.getrandbits(1), "tm_offset": rng.getrandbits(32),
        "st_evt_pending": rng.getrandbits(8), "st_det_l_active": rng.getrandbits(8),
        "st_det_slack_min": rng.getrandbits(16),
        "lr_test_err": rng.getrandbits(18 * 16), "tm_time": rng.getrandbits(64),
    }


def expected_ro(off, st):
    if off == 0x008:
        return (st["ls_state"] | st["ls_link_up"] << 4 | st["ls_failed"] << 5
                | st["ls_tx_width8"] << 6 | st["ls_rx_width8"] << 7
                | st["ls_tx_reverse"] << 8 | st["ls_rx_reverse"] << 9
                | st["tm_locked"] << 10)
    if off == 0x00C:
        return st["ls_tx_map"]
    if off == 0x010:
        return st["ls_rx_map"]
    if off == 0x058:
        return st["tm_time"] & 0xFFFFFFFF
    if off == 0x060:
        return st["tm_offset"]
    if off == 0x074:
        return st["st_evt_pending"]
    if off == 0x220:
        return st["st_det_slack_min"]
    if 0x400 <= off < 0x448:
        lane = (off - 0x400) // 4
        return (st["lr_test_err"] >> (16 * lane)) & 0xFFFF
    raise KeyError(off)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.apb = ApbHost(ApbBus.from_prefix(dut, "s_apb"), dut.clk)
        self.apb.return_int = True
        self.cycle = 0
        self.status = status_inputs(self.rng)
        self.status["ls_link_up"] = 0
        self.sb_rsp = []
        self.far_rsp = []
        self.sb_model = {}
        self.sb_delay = (1, 12)
        self.remote_log = []
        self.cmd_log = []

    async def start(self, limit=200000):
        cocotb.start_soon(Clock(self.dut.clk, 3, unit="ns").start())
        cocotb.start_soon(self.watchdog(limit))
        cocotb.start_soon(self.sideband_model())
        cocotb.start_soon(self.monitor())
        for name in EVENTS:
            getattr(self.dut, name).value = 0
        self.dut.sb_ra_req_valid.value = 0
        self.dut.sb_ra_req_write.value = 0
        self.dut.sb_ra_req_addr.value = 0
        self.dut.sb_ra_req_wdata.value = 0
        self.drive_status()
        await self.reset()

    def drive_status(self):
        for name, value in self.status.items():
            getattr(self.dut, name).value = value

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            assert int(self.dut.s_apb_pready.value) == 0
            assert int(self.dut.rg_rw_req_valid.value) == 0
            assert int(self.dut.rg_ra_rsp_valid.value) == 0
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def watchdog(self, limit):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            assert self.cycle < limit, "watchdog expired"

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                continue
            for name in ("cfg_det_l_commit", "cfg_time_set", "cfg_time_step",
                         "cfg_evt_wr", "cfg_evt_cancel", "cfg_retrain_req"):
                if int(getattr(dut, name).value):
                    self.cmd_log.append((name, int(dut.cfg_evt_idx.value),
                                         int(dut.cfg_evt_time.value),
                                         int(dut.cfg_time_value.value),
                                         int(dut.cfg_det_l.value)))
            if int(dut.rg_ra_rsp_valid.value):
                self.far_rsp.append((int(dut.rg_ra_rsp_rdata.value),
                                     int(dut.rg_ra_rsp_err.value)))

    async def sideband_model(self):
        """Far side of the remote window: takes a request, answers later."""
        dut = self.dut
        dut.sb_rw_req_ready.value = 0
        dut.sb_rw_rsp_valid.value = 0
        dut.sb_rw_rsp_rdata.value = 0
        dut.sb_rw_rsp_err.value = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not (int(dut.rst_n.value) and int(dut.rg_rw_req_valid.value)):
                continue
            write = int(dut.rg_rw_req_write.value)
            addr = int(dut.rg_rw_req_addr.value)
            wdata = int(dut.rg_rw_req_wdata.value)
            await FallingEdge(dut.clk)
            for _ in range(self.rng.randint(*self.sb_delay)):
                await RisingEdge(dut.clk)
                await ReadOnly()
                assert int(dut.rg_rw_req_valid.value) == 1
                await FallingEdge(dut.clk)
            dut.sb_rw_req_ready.value = 1
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            dut.sb_rw_req_ready.value = 0
            for _ in range(self.rng.randint(*self.sb_delay)):
                await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            err = addr >= 0x800
            rdata = 0
            if not err:
                if write:
                    self.sb_model[addr] = wdata
                else:
                    rdata = self.sb_model.get(addr, addr * 0x01010101 & 0xFFFFFFFF)
            self.remote_log.append((write, addr, wdata, rdata, err))
            dut.sb_rw_rsp_valid.value = 1
            dut.sb_rw_rsp_rdata.value = rdata
            dut.sb_rw_rsp_err.value = int(err)
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            dut.sb_rw_rsp_valid.value = 0

    async def read(self, off, err=False):
        return await self.apb.read(off, error_expected=err)

    async def write(self, off, data, strb=-1, err=False):
        await self.apb.write(off, data, strb=strb, error_expected=err)

    async def pulse(self, names, counts=None):
        await FallingEdge(self.dut.clk)
        for name in names:
            value = 1 if counts is None else counts[name]
            getattr(self.dut, name).value = value
        await FallingEdge(self.dut.clk)
        for name in names:
            getattr(self.dut, name).value = 0


async def settle(dut, cycles=3):
    """Lets the APB host release the bus before a transfer by hand."""
    for _ in range(cycles):
        await FallingEdge(dut.clk)


async def raw_apb(dut, write, addr, data=0):
    """One APB transfer driven by hand, setup phase in the current cycle."""
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = int(write)
    dut.s_apb_paddr.value = addr
    dut.s_apb_pwdata.value = data
    dut.s_apb_pstrb.value = 0xF
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    await ReadOnly()
    assert int(dut.s_apb_pready.value) == 1
    result = (int(dut.s_apb_prdata.value), int(dut.s_apb_pslverr.value))
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    dut.s_apb_pwdata.value = 0
    return result


@cocotb.test()
async def reset_values_and_access(dut):
    bench = Bench(dut, 11)
    await bench.start()
    await ReadOnly()
    for name, value in CFG_RESET.items():
        assert int(getattr(dut, name).value) == value, name
    await FallingEdge(dut.clk)
    st = bench.status
    for off, (name, reset, mask, kind) in sorted(REGS.items()):
        got = await bench.read(off)
        if off == 0x014:
            want = reset | st["st_det_l_active"] << 8
        elif off == 0x05C:
            want = st["tm_time"] >> 32
        elif reset is None:
            want = expected_ro(off, st)
        else:
            want = reset
        assert got == want, f"{name} at {off:#x}: {got:#x} != {want:#x}"
    # every writable bit, then the read-only ones stay
    for off, (name, reset, mask, kind) in sorted(REGS.items()):
        if kind != "RW":
            continue
        value = bench.rng.getrandbits(32)
        if off == 0x014:
            value = (value & ~0xFF) | bench.rng.randint(32, 255)
        before = await bench.read(off)
        await bench.write(off, value)
        got = await bench.read(off)
        want = (before & ~mask) | (value & mask)
        assert got == want, f"{name}: {got:#x} != {want:#x}"
        # byte strobes
        strb = bench.rng.getrandbits(4)
        value2 = bench.rng.getrandbits(32)
        if off == 0x014:
            value2 = (value2 & ~0xFF) | bench.rng.randint(32, 255)
        await bench.write(off, value2, strb=strb)
        bytemask = sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)
        want = (want & ~(mask & bytemask)) | (value2 & mask & bytemask)
        got = await bench.read(off)
        assert got == want, f"{name} strobes {strb:x}: {got:#x} != {want:#x}"
    for off, (name, reset, mask, kind) in sorted(REGS.items()):
        if kind != "RO" or off in (0x058, 0x05C):
            continue
        before = await bench.read(off)
        await bench.write(off, 0xFFFFFFFF ^ before)
        assert await bench.read(off) == before, name
    # configuration outputs follow their registers
    await bench.write(0x01C, 0x0ABCDEF1)
    await bench.write(0x038, 0x12345678)
    await bench.write(0x020, 0x0000FFFF)
    await settle(dut, 1)
    await ReadOnly()
    assert int(dut.cfg_arb_weight.value) == 0x0ABCDEF1
    assert int(dut.cfg_servo_step.value) == 0x12345678
    assert int(dut.cfg_marker_period.value) == 0xFFFC


@cocotb.test()
async def slverr_cases(dut):
    bench = Bench(dut, 12)
    await bench.start()
    mapped = set(REGS)
    tried = 0
    while tried < 120:
        off = bench.rng.getrandbits(12)
        if off in mapped:
            continue
        tried += 1
        if bench.rng.getrandbits(1):
            assert await bench.read(off, err=True) == 0
        else:
            await bench.write(off, bench.rng.getrandbits(32), err=True)
    for off in (0x094, 0x248, 0x2F8, 0x310, 0x448, 0x3FC, 0xFFC, 0x001, 0x006):
        await bench.read(off, err=True)
    # L below its minimum is refused and the shadow keeps its value
    await bench.write(0x014, 31, err=True)
    assert (await bench.read(0x014)) & 0xFF == 96
    await bench.write(0x014, 32)
    assert (await bench.read(0x014)) & 0xFF == 32
    # a second go while the window is busy
    bench.sb_delay = (30, 40)
    await bench.write(0x300, 0x010)
    await bench.write(0x308, 0x1)
    await bench.write(0x308, 0x1, err=True)
    await bench.write(0x300, 0x020, err=True)
    await bench.write(0x304, 0x1234, err=True)
    assert await bench.read(0x300) == 0x010
    while (await bench.read(0x308)) & 0x4:
        pass
    assert len(bench.remote_log) == 1


@cocotb.test()
async def irq_w1c(dut):
    bench = Bench(dut, 13)
    await bench.start()
    model = 0
    for _ in range(40):
        names = [n for n in IRQ_BIT if bench.rng.random() < 0.3]
        link = bench.rng.getrandbits(1)
        if link != bench.status["ls_link_up"]:
            model |= 1 if link else 2
            bench.status["ls_link_up"] = link
            dut.ls_link_up.value = link
        await bench.pulse(names)
        for n in names:
            model |= 1 << IRQ_BIT[n]
        for _ in range(2):
            await RisingEdge(dut.clk)
        assert await bench.read(0x040) == model
        enable = bench.rng.getrandbits(11)
        await bench.write(0x044, enable)
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.irq.value) == int(model & enable != 0)
        await FallingEdge(dut.clk)
        clear = bench.rng.getrandbits(11)
        await bench.write(0x040, clear)
        model &= ~clear
        assert await bench.read(0x040) == model
    # an event in the cycle of its clear stays set
    await bench.write(0x040, 0x3FF)
    await settle(dut)
    task = cocotb.start_soon(raw_apb(dut, 1, 0x040, 0x10))
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.ev_timeout.value = 1
    await FallingEdge(dut.clk)
    dut.ev_timeout.value = 0
    await task
    await settle(dut)
    assert await bench.read(0x040) == 0x10


@cocotb.test()
async def counters_and_clear(dut):
    bench = Bench(dut, 14)
    await bench.start()
    model = {off: 0 for off in STATS}
    for round_index in range(6):
        for _ in range(bench.rng.randint(50, 200)):
            counts = {}
            for off, name in STATS.items():
                if name in COUNT_EVENTS:
                    counts[name] = bench.rng.randint(0, 15)
                else:
                    counts[name] = int(bench.rng.random() < 0.4)
                model[off] += counts[name]
            await FallingEdge(dut.clk)
            for name, value in counts.items():
                getattr(dut, name).value = value
        await FallingEdge(dut.clk)
        for name in EVENTS:
            getattr(dut, name).value = 0
        for off in STATS:
            assert await bench.read(off) == model[off], STATS[off]
        if round_index % 2:
            await bench.write(0x2FC, bench.rng.getrandbits(32))
            model = {off: 0 for off in STATS}
    # an event in the clear cycle is counted
    dut.ev_replay.value = 0
    await settle(dut)
    task = cocotb.start_soon(raw_apb(dut, 1, 0x2FC, 0))
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.ev_replay.value = 1
    dut.ev_payload_slots.value = 7
    await FallingEdge(dut.clk)
    dut.ev_replay.value = 0
    dut.ev_payload_slots.value = 0
    await task
    assert await bench.read(0x208) == 1
    assert await bench.read(0x228) == 7
    # saturation, from a preset value
    dut.stat_reg[9].value = 0xFFFFFFF0
    await FallingEdge(dut.clk)
    dut.ev_payload_slots.value = 15
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.ev_payload_slots.value = 0
    assert await bench.read(0x228) == 0xFFFFFFFF


@cocotb.test()
async def commands_and_time(dut):
    bench = Bench(dut, 15)
    await bench.start()
    await bench.write(0x014, 150)
    await bench.write(0x018, 1)
    await bench.write(0x018, 0)
    await bench.write(0x050, 0x89ABCDEF)
    await bench.write(0x054, 0x01234567)
    await bench.write(0x04C, 1)
    await bench.write(0x04C, 2)
    await bench.write(0x04C, 3)
    await bench.write(0x080, 0x11112222)
    await bench.write(0x084, 0x33334444)
    await bench.write(0x070, 0x105)
    await bench.write(0x070, 0x203)
    await bench.write(0x070, 0x306)
    await bench.write(0x004, 0x3)
    await settle(dut)
    log = [(e[0], e[1], e[2], e[3], e[4]) for e in bench.cmd_log]
    tv = 0x0123456789ABCDEF
    et = 0x3333444411112222
    assert log == [
        ("cfg_det_l_commit", 0, 0, 0, 150),
        ("cfg_time_set", 0, 0, tv, 150),
        ("cfg_time_step", 0, 0, tv, 150),
        ("cfg_time_set", 0, 0, tv, 150),
        ("cfg_evt_wr", 5, et, tv, 150),
        ("cfg_evt_cancel", 3, et, tv, 150),
        ("cfg_evt_cancel", 6, et, tv, 150),
        ("cfg_retrain_req", 6, et, tv, 150),
    ], "\n".join(map(str, log))
    assert int(dut.cfg_time_master.value) == 1
    # coherent 64-bit time read
    dut.tm_time.value = 0x0000_0005_FFFF_FFF0
    lo = await bench.read(0x058)
    await settle(dut, 1)
    dut.tm_time.value = 0x0000_0006_0000_0010
    hi = await bench.read(0x05C)
    assert (hi << 32 | lo) == 0x0000_0005_FFFF_FFF0


@cocotb.test()
async def remote_window(dut):
    bench = Bench(dut, 16)
    await bench.start()
    expect_log = []
    model = {}
    for _ in range(30):
        write = bench.rng.getrandbits(1)
        addr = bench.rng.choice([0x090, 0x004, 0x038, 0x900, 0x7FC])
        wdata = bench.rng.getrandbits(32)
        await bench.write(0x300, addr)
        await bench.write(0x304, wdata)
        await bench.write(0x308, 1 | write << 1)
        ctrl = await bench.read(0x308)
        assert ctrl in (0x4, 0x8, 0x18), f"{ctrl:#x} right after go"
        while ctrl & 0x4:
            ctrl = await bench.read(0x308)
            assert ctrl in (0x4, 0x8, 0x18), f"{ctrl:#x} while busy"
        err = addr >= 0x800
        assert ctrl == (0x8 | err << 4), f"{ctrl:#x}"
        if write and not err:
            model[addr] = wdata
        rdata = 0 if (write or err) else model.get(addr, addr * 0x01010101 & 0xFFFFFFFF)
        expect_log.append((write, addr, wdata if True else 0, rdata, err))
        if not write and not err:
            assert await bench.read(0x30C) == rdata
        assert (await bench.read(0x040)) & 0x80
        await bench.write(0x040, 0x80)
    assert [(w, a, r, e) for w, a, _, r, e in bench.remote_log] == \
        [(w, a, r, e) for w, a, _, r, e in expect_log]
    for got, want in zip(bench.remote_log, expect_log):
        if got[0]:
            assert got[2] == want[2]


@cocotb.test()
async def far_die_access(dut):
    bench = Bench(dut, 17)
    await bench.start()
    dut.sb_rw_req_ready.value = 0
    scratch = 0
    expected = []

    async def far(write, addr, wdata):
        await FallingEdge(dut.clk)
        dut.sb_ra_req_valid.value = 1
        dut.sb_ra_req_write.value = write
        dut.sb_ra_req_addr.value = addr
        dut.sb_ra_req_wdata.value = wdata
        await FallingEdge(dut.clk)
        dut.sb_ra_req_valid.value = 0
        for _ in range(6):
            await FallingEdge(dut.clk)

    for _ in range(40):
        kind = bench.rng.randint(0, 4)
        wdata = bench.rng.getrandbits(32)
        if kind == 0:
            await far(1, 0x090, wdata)
            scratch = wdata
            expected.append((0, 0))
        elif kind == 1:
            await far(0, 0x090, 0)
            expected.append((scratch, 0))
        elif kind == 2:
            await far(0, bench.rng.choice([0x094, 0x300, 0x308, 0x30C, 0x002]), 0)
            expected.append((0, 1))
        elif kind == 3:
            await far(1, 0x304, wdata)
            expected.append((0, 1))
        else:
            await far(0, 0x000, 0)
            expected.append((0xABD20100, 0))
    assert bench.far_rsp == expected
    # APB and far die write SCRATCH in the same cycle: APB runs first
    for delay in range(3):
        bench.far_rsp.clear()
        await settle(dut)
        task = cocotb.start_soon(raw_apb(dut, 1, 0x090, 0xAAAA0000 + delay))
        await RisingEdge(dut.clk)
        for _ in range(delay):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.sb_ra_req_valid.value = 1
        dut.sb_ra_req_write.value = 1
        dut.sb_ra_req_addr.value = 0x090
        dut.sb_ra_req_wdata.value = 0x55550000 + delay
        await FallingEdge(dut.clk)
        dut.sb_ra_req_valid.value = 0
        await task
        for _ in range(4):
            await FallingEdge(dut.clk)
        assert bench.far_rsp == [(0, 0)]
        assert await bench.read(0x090) == 0x55550000 + delay
    # far request one cycle ahead of the APB setup phase runs first
    bench.far_rsp.clear()
    await settle(dut)
    dut.sb_ra_req_valid.value = 1
    dut.sb_ra_req_write.value = 1
    dut.sb_ra_req_addr.value = 0x090
    dut.sb_ra_req_wdata.value = 0x77770000
    await FallingEdge(dut.clk)
    dut.sb_ra_req_valid.value = 0
    await raw_apb(dut, 1, 0x090, 0x66660000)
    for _ in range(3):
        await FallingEdge(dut.clk)
    assert bench.far_rsp == [(0, 0)]
    assert await bench.read(0x090) == 0x66660000


@cocotb.test()
async def first_cycle_after_reset(dut):
    bench = Bench(dut, 18)
    await bench.start()
    await bench.write(0x090, 0x12345678)
    await settle(dut)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    # setup phase in the first cycle after reset
    rdata, err = await raw_apb(dut, 0, 0x090)
    assert (rdata, err) == (0, 0)
    rdata, err = await raw_apb(dut, 1, 0x090, 0xCAFEF00D)
    assert err == 0
    rdata, err = await raw_apb(dut, 0, 0x090)
    assert (rdata, err) == (0xCAFEF00D, 0)
    # a far-die request in the first cycle after reset
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.far_rsp.clear()
    dut.sb_ra_req_valid.value = 1
    dut.sb_ra_req_write.value = 0
    dut.sb_ra_req_addr.value = 0x014
    await FallingEdge(dut.clk)
    dut.sb_ra_req_valid.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
    assert bench.far_rsp == [(96 | bench.status["st_det_l_active"] << 8, 0)]


@cocotb.test()
async def reset_during_remote_access(dut):
    """A remote access open at reset is forgotten and its late answer ignored."""
    bench = Bench(dut, 20)
    await bench.start()
    bench.sb_delay = (1, 1)
    await bench.write(0x300, 0x090)
    bench.sb_delay = (1, 40)
    await bench.write(0x308, 0x1)
    while not bench.remote_log and not int(dut.sb_rw_req_ready.value):
        await RisingEdge(dut.clk)
    await settle(dut, 2)
    dut.rst_n.value = 0
    await settle(dut, 2)
    dut.rst_n.value = 1
    for _ in range(60):
        await RisingEdge(dut.clk)
    assert len(bench.remote_log) == 1
    assert await bench.read(0x308) == 0
    assert await bench.read(0x040) == 0
    assert await bench.read(0x30C) == 0


@cocotb.test()
async def apb_and_far_die_random(dut):
    """APB and far-die accesses at random cycles against a cycle model."""
    bench = Bench(dut, 19)
    await bench.start()
    await settle(dut)
    rng = bench.rng
    regs = {0x090: 0, 0x038: 0, 0x048: 0x03000000, 0x01C: 0x1111111}
    masks = {0x090: 0xFFFFFFFF, 0x038: 0xFFFFFFFF, 0x048: 0xFFFFFFFF, 0x01C: 0x0FFFFFFF}
    apb_phase = 0
    apb_op = None
    far_pending = None
    far_gap = 0
    far_expect = []
    checked = 0
    for cycle in range(6000):
        await FallingEdge(dut.clk)
        # APB: idle, setup, access
        if apb_phase == 2:
            apb_phase = 0
            dut.s_apb_psel.value = 0
            dut.s_apb_penable.value = 0
        elif apb_phase == 1:
            apb_phase = 2
            dut.s_apb_penable.value = 1
        elif rng.random() < 0.5:
            apb_phase = 1
            apb_op = (rng.getrandbits(1), rng.choice(list(regs)), rng.getrandbits(32))
            dut.s_apb_psel.value = 1
            dut.s_apb_penable.value = 0
            dut.s_apb_pwrite.value = apb_op[0]
            dut.s_apb_paddr.value = apb_op[1]
            dut.s_apb_pwdata.value = apb_op[2]
            dut.s_apb_pstrb.value = 0xF
        # far die: one request at a time
        dut.sb_ra_req_valid.value = 0
        far_gap -= 1
        new_far = None
        if far_gap <= 0 and far_pending is None and not far_expect and rng.random() < 0.5:
            new_far = (rng.getrandbits(1), rng.choice(list(regs)), rng.getrandbits(32))
            dut.sb_ra_req_valid.value = 1
            dut.sb_ra_req_write.value = new_far[0]
            dut.sb_ra_req_addr.value = new_far[1]
            dut.sb_ra_req_wdata.value = new_far[2]
            far_gap = rng.randint(1, 4)
        await ReadOnly()
        # the access of this cycle
        if far_expect and int(dut.rg_ra_rsp_valid.value):
            assert int(dut.rg_ra_rsp_rdata.value) == far_expect.pop(0)
            checked += 1
        else:
            assert not int(dut.rg_ra_rsp_valid.value)
        if apb_phase == 2:
            write, addr, data = apb_op
            if write:
                regs[addr] = data & masks[addr]
            else:
                assert int(dut.s_apb_prdata.value) == regs[addr], f"cycle {cycle}"
                checked += 1
        elif far_pending is not None:
            write, addr, data = far_pending
            far_expect.append(0 if write else regs[addr])
            if write:
                regs[addr] = data & masks[addr]
            far_pending = None
        if new_far is not None:
            far_pending = new_far
    assert checked > 1000


@cocotb.test()
async def drop_counters_and_response_error_irq(dut):
    """STAT_BEAT_DROP and STAT_RETRAIN_DROP count their own events only, saturate and clear
    with STAT_CLEAR, and ev_rsp_err sets IRQ_STATUS[8] and counts in STAT_RSP_ERR."""
    bench = Bench(dut, 21)
    await bench.start()

    # Counting, each counter from its own input
    for _ in range(5):
        await bench.pulse(["ev_beat_drop"])
    for _ in range(3):
        await bench.pulse(["ev_retrain_drop"])
    await bench.pulse(["ev_beat_drop", "ev_retrain_drop"])
    assert await bench.read(0x238) == 6
    assert await bench.read(0x23C) == 4
    assert await bench.read(0x210) == 0, "a refused retrain is not a retrain"
    assert await bench.read(0x040) == 0, "drops raise no interrupt"

    # STAT_CLEAR, with an event of each in the clear cycle
    await settle(dut)
    task = cocotb.start_soon(raw_apb(dut, 1, 0x2FC, 0))
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.ev_beat_drop.value = 1
    dut.ev_retrain_drop.value = 1
    await FallingEdge(dut.clk)
    dut.ev_beat_drop.value = 0
    dut.ev_retrain_drop.value = 0
    await task
    assert await bench.read(0x238) == 1
    assert await bench.read(0x23C) == 1
    await bench.write(0x2FC, 0)
    assert await bench.read(0x238) == 0
    assert await bench.read(0x23C) == 0

    # Saturation, from a preset value
    dut.stat_reg[13].value = 0xFFFFFFFD
    dut.stat_reg[14].value = 0xFFFFFFFE
    await FallingEdge(dut.clk)
    for _ in range(4):
        await bench.pulse(["ev_beat_drop", "ev_retrain_drop"])
    assert await bench.read(0x238) == 0xFFFFFFFF
    assert await bench.read(0x23C) == 0xFFFFFFFF
    await bench.write(0x2FC, 0)
    assert await bench.read(0x238) == 0 and await bench.read(0x23C) == 0

    # Response error: status bit 8 in the cycle after the event, irq only when enabled
    await settle(dut)
    await FallingEdge(dut.clk)
    dut.ev_rsp_err.value = 1
    await ReadOnly()
    assert int(dut.irq_status_reg.value) == 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.irq_status_reg.value) == 1 << 8
    await FallingEdge(dut.clk)
    dut.ev_rsp_err.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.irq.value) == 0
    assert await bench.read(0x040) == 1 << 8
    assert await bench.read(0x234) == 1
    await bench.write(0x044, 1 << 8)
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.irq.value) == 1
    await FallingEdge(dut.clk)
    await bench.write(0x040, 0xFF)
    assert await bench.read(0x040) == 1 << 8, "W1C of the low byte leaves bit 8"
    await bench.write(0x040, 1 << 8)
    assert await bench.read(0x040) == 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.irq.value) == 0


@cocotb.test()
async def link_fail_counter(dut):
    """STAT_LINK_FAIL counts ev_link_fail pulses and nothing else, each pulse sets
    IRQ_STATUS[9] and nothing else, the counter keeps an event of the clear cycle and
    saturates, and REPLAY_LIMIT[11:8] drives cfg_retrain_limit."""
    bench = Bench(dut, 22)
    await bench.start()

    for _ in range(3):
        await bench.pulse(["ev_link_fail"])
    await bench.pulse(["ev_retrain", "ev_train_fail", "ev_rsp_err"])
    assert await bench.read(0x240) == 3
    assert await bench.read(0x210) == 1 and await bench.read(0x230) == 1
    await bench.write(0x040, 0x3FF)
    await bench.pulse(["ev_link_fail"])
    await settle(dut)
    assert await bench.read(0x040) == 1 << 9
    assert await bench.read(0x240) == 4
    await bench.write(0x044, 1 << 9)
    await settle(dut)
    await ReadOnly()
    assert int(dut.irq.value) == 1
    await FallingEdge(dut.clk)
    await bench.write(0x040, 0xFF)
    assert await bench.read(0x040) == 1 << 9, "W1C of the low byte leaves bit 9"
    await bench.write(0x040, 1 << 9)
    assert await bench.read(0x040) == 0
    await bench.write(0x044, 0)

    # The retrain limit field, with byte strobes
    assert await bench.read(0x02C) == 0x308
    assert int(dut.cfg_retrain_limit.value) == 3
    await bench.write(0x02C, 0xA05)
    await settle(dut)
    assert int(dut.cfg_retrain_limit.value) == 0xA and int(dut.cfg_replay_limit.value) == 5
    await bench.write(0x02C, 0x0F00, strb=0x1)
    assert await bench.read(0x02C) == 0xA00
    await bench.write(0x02C, 0xF0300, strb=0x2)
    assert await bench.read(0x02C) == 0x300
    assert int(dut.cfg_retrain_limit.value) == 3

    # STAT_CLEAR, with a pulse in the clear cycle
    await settle(dut)
    task = cocotb.start_soon(raw_apb(dut, 1, 0x2FC, 0))
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.ev_link_fail.value = 1
    await FallingEdge(dut.clk)
    dut.ev_link_fail.value = 0
    await task
    assert await bench.read(0x240) == 1
    await bench.write(0x2FC, 0)
    assert await bench.read(0x240) == 0

    # Saturation, from a preset value
    dut.stat_reg[15].value = 0xFFFFFFFE
    await FallingEdge(dut.clk)
    for _ in range(3):
        await bench.pulse(["ev_link_fail"])
    assert await bench.read(0x240) == 0xFFFFFFFF
    await bench.write(0x2FC, 0)
    assert await bench.read(0x240) == 0


REPLAY_TIMEOUT_FLOOR = 128


def replay_timer(value):
    """cfg_replay_timeout for a REPLAY_TIMEOUT value, by the register specification."""
    return max(value & 0xFFFF, REPLAY_TIMEOUT_FLOOR)


@cocotb.test()
async def replay_timeout_floor(dut):
    """REPLAY_TIMEOUT reads back as written, and cfg_replay_timeout is never below 128, from
    the cycle after the access phase, for APB writes with byte strobes and far-die writes."""
    bench = Bench(dut, 23)
    await bench.start()
    dut.sb_rw_req_ready.value = 0
    await ReadOnly()
    assert int(dut.cfg_replay_timeout.value) == 256
    await FallingEdge(dut.clk)
    value = 256

    async def check(label):
        await settle(dut, 2)
        await ReadOnly()
        got = int(dut.cfg_replay_timeout.value)
        assert got == replay_timer(value), f"{label}: port {got} for register {value:#x}"
        await FallingEdge(dut.clk)
        assert await bench.read(0x028) == value, label

    for written in (0, 1, 127, 128, 129, 0x7F, 0x80, 0xFFFF, 0xFFFF0000, 0x0001007F, 160, 0):
        await bench.write(0x028, written)
        value = written & 0xFFFF
        await check(f"write {written:#x}")

    # Byte strobes merge into the register, the floor applies to the result
    for written, strobe in ((0x0150, 0xF), (0, 0x2), (0xFF, 0x1), (0, 0x1), (0x0100, 0x2),
                            (0x7F00, 0x1), (0, 0x0)):
        mask = sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1) & 0xFFFF
        await bench.write(0x028, written, strb=strobe)
        value = (value & ~mask) | (written & mask)
        await check(f"write {written:#x} with strobes {strobe:x}")

    # The port changes in the cycle after the access phase, not before
    await bench.write(0x028, 300)
    value = 300
    await settle(dut)
    task = cocotb.start_soon(raw_apb(dut, 1, 0x028, 5))
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.cfg_replay_timeout.value) == 300, "access phase"
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.cfg_replay_timeout.value) == REPLAY_TIMEOUT_FLOOR, "cycle after the access"
    await task
    value = 5
    await check("hand-driven write of 5")

    # Far-die writes take the same path
    for written in (0, 0x81, 2, 0x1234):
        await FallingEdge(dut.clk)
        dut.sb_ra_req_valid.value = 1
        dut.sb_ra_req_write.value = 1
        dut.sb_ra_req_addr.value = 0x028
        dut.sb_ra_req_wdata.value = written
        await FallingEdge(dut.clk)
        dut.sb_ra_req_valid.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        value = written
        await check(f"far-die write {written:#x}")

    # Random writes against the model, then reset
    for _ in range(100):
        written = bench.rng.choice([bench.rng.getrandbits(32), bench.rng.getrandbits(8)])
        strobe = bench.rng.getrandbits(4)
        mask = sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1) & 0xFFFF
        await bench.write(0x028, written, strb=strobe)
        value = (value & ~mask) | (written & mask)
        await check(f"random write {written:#x} with strobes {strobe:x}")
    await bench.reset()
    value = 256
    await check("after reset")


def test_regs():
    abd_runner.run(
        toplevel="abd_regs",
        test_module="test_regs",
        filelists=["abd_regs.f"],
        test_dir=os.path.dirname(__file__),
        build_name="regs_unit",
        extra_sources=[ROOT / "rtl" / "checkers" / "abd_regs_chk.sv"],
    )


def test_header_matches_map():
    """The C header carries every offset of the shared defines, and the test map."""
    import re
    header = (ROOT / "sw" / "abd_regs.h").read_text()
    defines = (ROOT / "rtl" / "abd_defines.vh").read_text()
    in_header = {name: int(value, 16) for name, value in
                 re.findall(r"#define (ABD_R_\w+)\s+0x([0-9A-Fa-f]+)u", header)}
    in_rtl = {name: int(value, 16) for name, value in
              re.findall(r"`define (ABD_R_\w+)\s+12'h([0-9A-Fa-f]+)", defines)}
    in_rtl.pop("ABD_R_STAT_BASE", None)
    in_rtl.pop("ABD_R_LANE_ERR_BASE", None)
    for name, offset in in_rtl.items():
        assert in_header.get(name) == offset, name
    assert set(in_header.values()) == set(off for off in REGS if off < 0x400)


@cocotb.test()
async def det_drop_counter(dut):
    """STAT_DET_DROP adds ev_det_drop (0 to 15 a cycle), IRQ_STATUS[10] is set by any cycle
    with a count and by nothing else, the clear cycle keeps its count, and the counter
    saturates."""
    bench = Bench(dut, 23)
    await bench.start()

    total = 0
    for value in (1, 15, 0, 7, 13):
        await FallingEdge(dut.clk)
        dut.ev_det_drop.value = value
        total += value
    await FallingEdge(dut.clk)
    dut.ev_det_drop.value = 0
    assert await bench.read(0x244) == total
    assert await bench.read(0x040) == 1 << 10
    await bench.write(0x040, 1 << 10)
    assert await bench.read(0x040) == 0

    # A cycle with no count sets nothing
    await bench.pulse(["ev_det_late"])
    await settle(dut)
    assert await bench.read(0x040) == 1 << 5
    await bench.write(0x040, 0x7FF)
    await bench.write(0x044, 1 << 10)
    await FallingEdge(dut.clk)
    dut.ev_det_drop.value = 3
    await FallingEdge(dut.clk)
    dut.ev_det_drop.value = 0
    await settle(dut)
    await ReadOnly()
    assert int(dut.irq.value) == 1
    await FallingEdge(dut.clk)
    assert await bench.read(0x244) == total + 3
    await bench.write(0x040, 1 << 10)
    await bench.write(0x044, 0)

    # STAT_CLEAR keeps the count of its own cycle
    await settle(dut)
    task = cocotb.start_soon(raw_apb(dut, 1, 0x2FC, 0))
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.ev_det_drop.value = 5
    await FallingEdge(dut.clk)
    dut.ev_det_drop.value = 0
    await task
    assert await bench.read(0x244) == 5

    # Saturation, from a preset value
    dut.stat_reg[16].value = 0xFFFFFFF5
    await FallingEdge(dut.clk)
    dut.ev_det_drop.value = 15
    await FallingEdge(dut.clk)
    dut.ev_det_drop.value = 0
    assert await bench.read(0x244) == 0xFFFFFFFF
    await bench.write(0x2FC, 0)
    assert await bench.read(0x244) == 0
