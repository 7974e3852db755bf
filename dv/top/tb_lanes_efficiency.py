"""Payload efficiency of a saturated link, from the flit monitors and the statistics registers."""
from collections import Counter
from statistics import median

import cocotb

import tb_classes
from abd_tb_env import SIDES, watchdog
from abd_tb_link_use import (BUFFER_UNITS, CLASS_DATA, CLASS_RESPONSE, IDLE_CAUSES, R_STATES, SOURCES, TRACKED,
                             W_STATES, SourceProbe, empty_causes, idle_slot_causes, part_filled, reserved_missed)
from abd_tb_rate import (PORT_BYTES_PER_CYCLE, RAW_BYTES_PER_CYCLE, AxiLoad, DetLoad, StreamLoad,
                         efficiency_report, lock_time, pair, payload_monitors, read_payload_stats, step_loads,
                         write_result)
from abd_tb_slots import SLOT_BYTES
from tb_lanes_common import LinkEnv

TARGET = 0.88
WARM_UP = 4000
WINDOW = 20000

# One host port moves 4 of the 8 raw slots a cycle, and a write adds an AW slot per 16 data slots
PORT_SLOTS = PORT_BYTES_PER_CYCLE // SLOT_BYTES
RAW_SLOTS = RAW_BYTES_PER_CYCLE // SLOT_BYTES
BURST_SLOTS = 256 // SLOT_BYTES
WRITE_CEILING = (PORT_SLOTS + PORT_SLOTS / BURST_SLOTS) / RAW_SLOTS
READ_CEILING = PORT_SLOTS / RAW_SLOTS
CEILING_TOLERANCE = 0.01

# The monitor counts at the PHY and the registers at the packer, a few flits apart at the edges
STAT_TOLERANCE = 0.005

SHARE_ORDER = ("seq", "replay", "time", "marker", "null", "filler", "undecoded", "stall")


def other_side(side):
    return "b" if side == "a" else "a"


def direction(side):
    return f"{side} to {other_side(side)}"


def percent(part, whole):
    return f"{100.0 * part / max(1, whole):.1f}%"


def flit_time_lines(side, monitor, probe, first, last):
    """Shares of the cycles by use, and why the empty flit times were empty."""
    words, cycles = monitor.shares(first, last)
    shares = ", ".join(f"{kind} {percent(words[kind], cycles)}" for kind in SHARE_ORDER if words[kind])
    lines = [f"{direction(side)} cycles: {shares} of {cycles}"]
    use = monitor.slot14_use(first, last)
    lost = use["reserved empty"] * SLOT_BYTES / (RAW_BYTES_PER_CYCLE * cycles)
    lines.append(f"{direction(side)} reserved slots sent empty: {use['reserved empty']} of {use['reserved']} "
                 f"reserved flits ({lost:.2%} of raw), deterministic messages {use['det reserved']} in "
                 f"reserved flits and {use['det other']} in others")
    causes, sources, cases = empty_causes(monitor, probe, first, last)
    empty = sum(causes.values())
    lines.append(f"{direction(side)} empty flit times: {empty}"
                 + "".join(f", {cause} {count}" for cause, count in causes.most_common())
                 + (f" (waiting: {', '.join(f'{n} {c}' for n, c in sources.most_common())})" if sources else ""))
    flits, slots, waited, waiting = part_filled(monitor, probe, first, last)
    lines.append(f"{direction(side)} flits with idle run slots: {flits} ({slots} slots), {waited} of them handed "
                 f"over while a source waited with credit"
                 + (f" ({', '.join(f'{n} {c}' for n, c in waiting.most_common())})" if waiting else ""))
    offers = probe.source_shares(first, last)
    lines.append(f"{direction(side)} sources offering with credit, without: "
                 + ", ".join(f"{name} {offers[name][0]:.0%} {offers[name][1]:.0%}" for name in SOURCES
                             if offers[name][0] or offers[name][1]))
    return lines, causes, cases


def points(slots, cycles):
    return f"{100.0 * slots * SLOT_BYTES / (RAW_BYTES_PER_CYCLE * cycles):.2f}"


def idle_lines(side, monitor, probe, first, last):
    """Idle slots by cause, descriptor slots and the AXI ports that feed this direction."""
    cycles = last - first + 1
    slots, flits, rows = idle_slot_causes(monitor, probe, first, last)
    lines = [f"{direction(side)} idle slots at the closing decision: {sum(slots.values())} "
             f"({points(sum(slots.values()), cycles)} points of raw)"
             + "".join(f", {cause} {slots[cause]} in {flits[cause]} flits ({points(slots[cause], cycles)})"
                       for cause in IDLE_CAUSES if slots[cause])]
    overhead = monitor.slots.overhead_between(first, last)
    lines.append(f"{direction(side)} descriptor and strobe slots: "
                 + ", ".join(f"{kind} {overhead[kind]} ({points(overhead[kind], cycles)})"
                             for kind in ("rdesc", "bdesc", "wstrobe")))
    w_ports = Counter(probe.track[c][2] for c in range(first, last + 1) if c in probe.track)
    r_ports = Counter(probe.track[c][3] for c in range(first, last + 1) if c in probe.track)
    lines.append(f"{side} host W port: " + ", ".join(f"{W_STATES[k]} {percent(n, cycles)}"
                                                   for k, n in sorted(w_ports.items())))
    lines.append(f"{side} far memory R port: " + ", ".join(f"{R_STATES[k]} {percent(n, cycles)}"
                                                         for k, n in sorted(r_ports.items())))
    trace = [f"{direction(side)}, one row a flit: PHY cycle, flit, closing decision, runs (type:length), "
             f"placed {'/'.join(TRACKED)}, idle, buffered at the decision, credit and cause of an idle slot"]
    for cycle, index, decided, runs, placed, idle, left, credit, cause in rows:
        trace.append(f"{cycle} {index} {decided} {','.join(f'{kind}:{length}' for kind, length in runs) or '-'} "
                     f"{'/'.join(map(str, placed))} {idle} {'/'.join(map(str, left))} "
                     f"{'/'.join(map(str, credit)) if credit else '-'} {cause or ''}")
    return lines, trace


def credit_lines(side, probes, first, last):
    """Credit loop of the data and response classes that this direction uses."""
    lines = []
    far = probes[other_side(side)]
    for credit_class, label in ((CLASS_DATA, "data"), (CLASS_RESPONSE, "response")):
        trips = probes[side].credit_round_trip(credit_class, first, last)
        if not trips:
            continue
        held = [units for cycle, units in far.held[credit_class] if first <= cycle <= last]
        full = sum(1 for units in held if units >= BUFFER_UNITS[credit_class] - 8)
        lines.append(f"{direction(side)} {label} credit loop: {min(trips)} to {max(trips)} cycles, median "
                     f"{median(trips):.0f}, far buffer holds {sum(held) / max(1, len(held)):.0f} of "
                     f"{BUFFER_UNITS[credit_class]} on average, {max(held)} at most, within 8 of full in "
                     f"{percent(full, len(held))} of cycles")
    return lines


async def efficiency(dut, name, seed, hosts, classes=False, checked=SIDES, ceiling=None):
    """Saturate the link from ``hosts`` (side to AXI kind and read share) and measure each direction.

    The ``checked`` directions must reach the target, or come within one point of
    ``ceiling`` when one is given.
    """
    if classes:
        tb_classes.quiet_except("m_stream_valid", "m_det_valid")
    env = LinkEnv(dut, seed=seed, max_latency=30000)
    for side in SIDES:
        env.channel[side].random_skew()
    monitors = payload_monitors(env)
    cocotb.start_soon(watchdog(env, 200000))
    await env.start()
    probes = {side: SourceProbe(env, side) for side in SIDES}
    for probe in probes.values():
        cocotb.start_soon(probe.run())
    for side in SIDES:
        far = env.far[side]
        far.ready_chance = 1.0
        far.latency = (2, 10)
    if classes:
        await env.apb["a"].write(tb_classes.R_CTRL, tb_classes.CTRL_TIME_MASTER)
    await env.wait_active(30000)
    if classes:
        await lock_time(env)

    # Saturating load on every chosen source
    axi = {side: AxiLoad(env, side, seed + i, kind=kind, reads=reads)
           for i, (side, (kind, reads)) in enumerate(hosts.items())}
    tasks = [cocotb.start_soon(load.run()) for load in axi.values()]
    streams = dets = None
    if classes:
        streams = pair({side: StreamLoad(env, side, range(4), seed * 3 + i) for i, side in enumerate(SIDES)})
        dets = pair({side: DetLoad(env, side, seed * 5 + i) for i, side in enumerate(SIDES)})
        for side in SIDES:
            cocotb.start_soon(step_loads(env, side, [streams[side], dets[side]]))
    await env.wait_cycles(WARM_UP)

    start = {side: await read_payload_stats(env, side) for side in SIDES}
    await env.wait_cycles(WINDOW)
    end = {side: await read_payload_stats(env, side) for side in SIDES}

    # Stop, drain and check everything
    for load in axi.values():
        load.running = False
    for task in tasks:
        await task
    if classes:
        for side in SIDES:
            streams[side].sending = False
            dets[side].sending = False
    await env.drain(80000)
    if classes:
        limit = env.cycles["a"] + 20000
        while any(streams[s].outstanding() or dets[s].outstanding() for s in SIDES):
            if env.cycles["a"] > limit:
                env._fail(f"stream or deterministic messages not delivered: "
                          f"{[(streams[s].outstanding(), dets[s].outstanding()) for s in SIDES]}")
            await env.wait_cycles(32)
    for probe in probes.values():
        probe.running = False
    env.log.info(env.summary())

    lines = []
    short = []
    problems = []
    packer_cases = []
    for side in SIDES:
        decoder = monitors[side].slots
        first = start[side]["after"]
        last = end[side]["before"]
        report = efficiency_report(decoder, (start[side], end[side]), first, last)
        busy = 2 * report["flits"] / report["cycles"]
        lines.append(f"{direction(side)}: payload {report['share']:.1%} of raw over "
                     f"{report['cycles']} cycles ({report['payload']} slots in {report['flits']} flits, "
                     f"{report['payload'] / max(1, report['flits']):.2f} a flit, flits in {busy:.1%} of "
                     f"cycles), registers {report['reg_share']:.1%} ({report['reg_payload']} slots, "
                     f"STAT_FLITS {report['reg_flits']})")
        lines.append(f"{side} slots: {decoder.summary()}")
        use, causes, cases = flit_time_lines(side, monitors[side], probes[side], first, last)
        lines += use
        idle, trace = idle_lines(side, monitors[side], probes[side], first, last)
        lines += idle
        write_result(f"flits_{name}_{side}", "\n".join(trace))
        waits = reserved_missed(monitors[side], probes[side], first, last)
        lines.append(f"{direction(side)} reserved slots sent empty while a deterministic message waited: "
                     f"{len(waits)}" + (f", accepted {min(waits)} to {max(waits)} cycles before the hand-over"
                                        if waits else ""))
        lines += credit_lines(side, probes, first, last)
        packer_cases += [(side, case) for case in cases]
        if classes:
            stream = streams[side]
            lines.append(f"{side} sent {stream.sent} stream messages, {dets[side].sent} deterministic, "
                         f"{dets[other_side(side)].late} released late")
        accepted = len(probes[side].det_accepts)
        carried = sum(det for _, _, _, det in monitors[side].slot14)
        if accepted != carried:
            problems.append(f"{side}: {accepted} deterministic messages accepted by the packer, {carried} carried")
        if waits:
            problems.append(f"{side}: {len(waits)} reserved slots sent empty while a deterministic message waited")
        if decoder.errors:
            problems.append(f"{side}: flit decode: {'; '.join(decoder.errors[:4])}")
        if abs(report["payload"] - report["reg_payload"]) > STAT_TOLERANCE * report["payload"] + 30:
            problems.append(f"{side}: monitor counts {report['payload']} payload slots, STAT_PAYLOAD "
                            f"{report['reg_payload']}")
        if abs(report["flits"] - report["reg_flits"]) > STAT_TOLERANCE * report["flits"] + 4:
            problems.append(f"{side}: monitor counts {report['flits']} sequenced flits, STAT_FLITS "
                            f"{report['reg_flits']}")
        if report["cycles"] < WINDOW:
            problems.append(f"{side}: window of {report['cycles']} cycles, shorter than {WINDOW}")
        share = report["share"]
        missed = share < TARGET if ceiling is None else abs(share - ceiling) > CEILING_TOLERANCE
        if side in checked and missed:
            short.append(f"{direction(side)} {share:.1%}")
    for side, (cycle, decided, delay, names) in packer_cases:
        lines.append(f"{direction(side)} empty flit time at cycle {cycle}, hand-over due near {decided} "
                     f"({delay} cycles earlier), waiting with credit: {', '.join(names)}")
    result = "\n".join(lines)
    env.log.info("%s\n%s", name, result)
    write_result(f"efficiency_{name}", result)
    if problems:
        env._fail("; ".join(problems))
    if short and ceiling is None:
        env._short(f"payload below {TARGET:.0%} of raw: {', '.join(short)}")
    if short:
        env._short(f"payload not within one point of the one-port ceiling of {ceiling:.1%}: "
                   f"{', '.join(short)}")


@cocotb.test()
async def mixed(dut):
    """AXI of random sizes both ways, all four stream classes and deterministic messages."""
    await efficiency(dut, "mixed", 361, {"a": ("random", 0.5), "b": ("random", 0.5)}, classes=True)


@cocotb.test()
async def axi_256(dut):
    """AXI reads and writes of 256 bytes at random alignment both ways, nothing else."""
    await efficiency(dut, "axi_256", 363, {"a": ("unaligned", 0.5), "b": ("unaligned", 0.5)})


@cocotb.test()
async def writes_one_way(dut):
    """Aligned 256-byte writes from host a alone, measured a to b."""
    await efficiency(dut, "writes_one_way", 365, {"a": ("aligned", 0.0)},
                     checked=("a",), ceiling=WRITE_CEILING)


@cocotb.test()
async def reads_one_way(dut):
    """Aligned 256-byte reads from host a alone, measured b to a where the data goes."""
    await efficiency(dut, "reads_one_way", 367, {"a": ("aligned", 1.0)},
                     checked=("b",), ceiling=READ_CEILING)
