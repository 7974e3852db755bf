Registers
=========

The adapter has one 32-bit register block on an APB4 slave port with a 12-bit
byte address. Every register is one aligned word. The far die reaches the same
registers through the sideband, and software on this die reaches the far die's
registers through the remote window. The C header ``sw/abd_regs.h`` lists the
same offsets, fields and reset values.

APB access
----------

The slave has no wait states. ``s_apb_pready`` is high whenever ``rst_n`` is
high and low while it is low, so a transfer whose setup phase falls in the
first cycle after reset completes normally. A write takes effect at the end of
its access phase, and a read returns the value the register holds during the
access phase. ``s_apb_pstrb`` selects the bytes that a write changes, and bytes
with a low strobe keep their value. Command bits (the pulses in the table
below) act only when their byte is strobed. ``s_apb_pprot`` is ignored.

``s_apb_pslverr`` is raised in the access phase, and the access then has no
effect and reads as 0, in these cases:

* the address is not in the map, including any address whose two low bits are
  not zero;
* a write to ``DET_L`` with byte 0 strobed and a value below 32;
* a write to ``REMOTE_CTRL`` with byte 0 strobed and ``go`` set while the
  window is busy;
* a write to ``REMOTE_ADDR`` or ``REMOTE_WDATA`` while the window is busy.

Writes to read-only registers and read-only fields are ignored without an
error. Reads never have side effects, except for ``TIME_NOW_LO`` as described
below.

Register map
------------

Access types are RW (read and write), RO (read only), WO (writes act, reads
return 0), W1C (write 1 to clear) and CMD (fields that act as one-cycle pulses
when written with 1). Reset values are in hexadecimal.

======  ==================  ======  ==========  ===========================================
Offset  Name                Access  Reset       Fields
======  ==================  ======  ==========  ===========================================
0x000   ID                  RO      ABD20100    block identifier and version
0x004   CTRL                RW/CMD  00000000    [0] time master (RW), [1] retrain request
                                                (CMD)
0x008   STATUS              RO      --          [3:0] ltsm state, [4] link up, [5] training
                                                failed, [6] transmit at 8 lanes, [7]
                                                receive at 8 lanes, [8] transmit reversed,
                                                [9] receive reversed, [10] time locked
0x00C   TX_MAP              RO      --          [17:0] physical lanes used to transmit
0x010   RX_MAP              RO      --          [17:0] physical lanes used to receive
0x014   DET_L               RW      00006060    [7:0] L shadow (RW, 32 to 255), [15:8]
                                                committed L of the send queue (RO)
0x018   DET_COMMIT          CMD     00000000    [0] commit the L shadow
0x01C   ARB_WEIGHT          RW      01111111    [27:0] seven 4-bit packer weights
0x020   MARKER_PERIOD       RW      00000100    [15:2] marker period in words, [1:0] read
                                                as 0
0x024   SB_BIT_TIME         RW      00000004    [7:0] sideband bit time in cycles, values
                                                below 3 act as 3
0x028   REPLAY_TIMEOUT      RW      00000100    [15:0] replay timeout in cycles, values
                                                below 128 act as 128
0x02C   REPLAY_LIMIT        RW      00000308    [7:0] replays without progress before a
                                                retrain, [11:8] retrains without progress
                                                before the link is taken down
0x030   SYNC_INTERVAL       RW      00000100    [15:0] time-sync interval in cycles, 1 to
                                                127 act as 128
0x034   SERVO_GAIN          RW      00000042    [7:0] servo gains
0x038   SERVO_STEP          RW      00000000    [31:0] servo step threshold
0x03C   LANE_FAIL_LIMIT     RW      00000003    [3:0] bad markers in a row that fail a lane
0x040   IRQ_STATUS          W1C     00000000    [10:0] interrupt sources, see below
0x044   IRQ_ENABLE          RW      00000000    [10:0] enable per source
0x048   TIME_INC            RW      03000000    [31:0] time increment per cycle, not 0
0x04C   TIME_CTRL           CMD     00000000    [0] set, [1] step
0x050   TIME_VALUE_LO       RW      00000000    [31:0] value for set and step, low half
0x054   TIME_VALUE_HI       RW      00000000    [31:0] value for set and step, high half
0x058   TIME_NOW_LO         RO      --          [31:0] visible time, low half
0x05C   TIME_NOW_HI         RO      00000000    [31:0] high half captured by the last read
                                                of TIME_NOW_LO
0x060   TIME_OFFSET         RO      --          [31:0] offset measured by the time unit
0x070   EVT_CTRL            RW/CMD  00000000    [2:0] timer index (RW), [8] arm (CMD),
                                                [9] cancel (CMD)
0x074   EVT_STATUS          RO      --          [7:0] timers pending
0x080   EVT_TIME_LO         RW      00000000    [31:0] event time, low half
0x084   EVT_TIME_HI         RW      00000000    [31:0] event time, high half
0x090   SCRATCH             RW      00000000    [31:0] no function
0x200   STAT_CRC_ERR        RO      00000000    flits received with a bad CRC
0x204   STAT_NAK_SENT       RO      00000000    naks started
0x208   STAT_REPLAY         RO      00000000    replays started
0x20C   STAT_TIMEOUT        RO      00000000    replay timeouts
0x210   STAT_RETRAIN        RO      00000000    retrains
0x214   STAT_REPAIR         RO      00000000    lane repairs
0x218   STAT_SB_ERR         RO      00000000    sideband messages dropped for a bad CRC
0x21C   STAT_DET_LATE       RO      00000000    deterministic messages delivered late
0x220   STAT_DET_SLACK      RO      --          [15:0] smallest deterministic slack seen
0x224   STAT_FLITS          RO      00000000    flits sent
0x228   STAT_PAYLOAD        RO      00000000    payload slots sent
0x22C   STAT_MARKER_ERR     RO      00000000    bad alignment markers
0x230   STAT_TRAIN_FAIL     RO      00000000    training failures
0x234   STAT_RSP_ERR        RO      00000000    entries into the response error state
0x238   STAT_BEAT_DROP      RO      00000000    second beats dropped by the lane receiver
0x23C   STAT_RETRAIN_DROP   RO      00000000    retrain requests refused outside ACTIVE
0x240   STAT_LINK_FAIL      RO      00000000    links taken down because retrains made no
                                                progress
0x244   STAT_DET_DROP       RO      00000000    deterministic messages counted as dropped
0x2FC   STAT_CLEAR          WO      00000000    any write clears every counter
0x300   REMOTE_ADDR         RW      00000000    [11:0] far-die register address
0x304   REMOTE_WDATA        RW      00000000    [31:0] data for a remote write
0x308   REMOTE_CTRL         CMD/RO  00000000    [0] go (CMD), [1] write (CMD, reads
                                                0), [2] busy, [3] done, [4] err
0x30C   REMOTE_RDATA        RO      00000000    [31:0] data of the last good remote read
0x400   LANE_ERR[0..17]     RO      --          [15:0] PRBS error count of lane ``n`` at
                                                ``0x400 + 4*n``
======  ==================  ======  ==========  ===========================================

Fields not listed read as 0. Registers with reset "--" show a status input and
have no reset of their own.

Configuration outputs
---------------------

Every RW configuration field drives its ``cfg_*`` port directly from the
register, so a write is seen on the port in the cycle after the access phase.
``REPLAY_LIMIT[11:8]`` drives ``cfg_retrain_limit``. ``cfg_det_l`` is the L
shadow. The deterministic send queue takes it only on
``cfg_det_l_commit``, and ``DET_L[15:8]`` shows its committed L from the cycle
after the pulse. That is the L of every message the die accepts from then on,
and it has no effect on the messages the die receives (deterministic class
specification, section Committed L).

``REPLAY_TIMEOUT`` is the one field whose port can differ from the register.
The register takes and reads back any value, but ``cfg_replay_timeout`` never
goes below 128. A value of 0 to 127 drives 128 and any other value drives
itself, from the cycle after the access phase as for every field. The replay
timer can therefore not be turned off from the register map, and a sender
whose acks are all lost replays at least every 128 cycles (replay
specification, Acting on acks and naks). The floor is twice a link round
trip of 64 cycles, so a floored timer does not expire on a healthy link with
that round trip at 8 or 16 lanes. For example a write of 0
reads back as 0 and gives a timeout of 128 cycles, and a write of 0 with only
byte 1 strobed over a value of ``0x0150`` reads back ``0x0050`` and drives
128.

The two fields of ``REPLAY_LIMIT`` have no floor, and 0 is a valid setting of
each. A replay limit of 0 asks for a retrain at every nak or timer replay, and
a retrain limit of 0 takes the link down at the first retrain cause while
flits are outstanding (replay specification, Acting on acks and naks).

Command fields produce a pulse of one cycle on their port, in the cycle after
the access phase:

==================  =====================  =====================================
Field               Port                   Notes
==================  =====================  =====================================
CTRL[1]             ``cfg_retrain_req``    starts a retrain from ACTIVE, and is
                                           counted in STAT_RETRAIN_DROP when
                                           it does not
DET_COMMIT[0]       ``cfg_det_l_commit``
TIME_CTRL[0]        ``cfg_time_set``       ``cfg_time_value`` holds the new time
TIME_CTRL[1]        ``cfg_time_step``      ``cfg_time_value`` holds the signed step;
                                           ignored when bit 0 is written with it
EVT_CTRL[8]         ``cfg_evt_wr``         arms timer ``EVT_CTRL[2:0]`` at
                                           ``EVT_TIME``; ignored when bit 9 is
                                           written with it
EVT_CTRL[9]         ``cfg_evt_cancel``     cancels timer ``EVT_CTRL[2:0]``
==================  =====================  =====================================

``cfg_time_value`` is ``{TIME_VALUE_HI, TIME_VALUE_LO}`` and ``cfg_evt_time``
is ``{EVT_TIME_HI, EVT_TIME_LO}``. ``cfg_evt_idx`` is ``EVT_CTRL[2:0]``, which
a write to ``EVT_CTRL`` updates together with its pulse, so the index on the
port always belongs to the pulse.

Time snapshot
-------------

A read of ``TIME_NOW_LO`` returns ``tm_time[31:0]`` and stores
``tm_time[63:32]`` of the same cycle, which the next read of ``TIME_NOW_HI``
returns. Software reads the low half first. APB and the far die share the
stored half, so a far-die read of ``TIME_NOW_LO`` between the two local reads
replaces it.

Statistics counters
-------------------

Each counter adds its event input every cycle (``ev_payload_slots`` adds 0 to
15, ``ev_det_drop`` 0 to 15, the others 0 or 1) and saturates at ``0xFFFFFFFF``. A write of any value
to ``STAT_CLEAR``, with any strobes or none, sets every counter to the count of the events of that same
cycle, so no event is lost to a clear. ``STAT_DET_SLACK`` is a status input
and is not cleared. An event pulsed in cycle ``e`` is in the counter from cycle
``e+1``, so a read returns every event pulsed before its access phase. Each counter counts exactly this:

==================  ==========================================================
Counter             One count for each
==================  ==========================================================
STAT_CRC_ERR        flit received with a bad CRC in either half, one per flit
                    (a first beat followed by a second); beats dropped for a
                    missing first or second half count nothing
STAT_NAK_SENT       nak started by the local receiver, that is each toggle of
                    the nak id it sends, including a second nak for the same
                    number
STAT_REPLAY         replay started by the local sender: a new nak, a replay
                    timer expiry or a return from a retrain, each with flits
                    outstanding
STAT_TIMEOUT        replay started by the replay timer; a timer expiry in the
                    cycle of a new nak counts as the nak only
STAT_RETRAIN        entry into RETRAIN
STAT_REPAIR         return to ACTIVE after a retrain that changed the die's
                    own receive map
STAT_SB_ERR         sideband frame dropped
STAT_DET_LATE       deterministic message delivered with ``m_det_late`` set
STAT_DET_DROP       deterministic message dropped by this die and counted by
                    ``ev_det_drop`` (Deterministic class, Link loss)
STAT_FLITS          sequenced flit whose first beat lane transmit took, first
                    sends and replays alike; null and time flits are not
                    counted
STAT_PAYLOAD        payload slot of a sequenced flit handed from the packer to
                    the replay unit: AW or AR message, W data that is not
                    strobe, R data, stream slot or deterministic message;
                    counted once at hand-over, never for a replay
STAT_MARKER_ERR     marker position with a bad marker on the deskew output
STAT_TRAIN_FAIL     entry into FAILED
STAT_RSP_ERR        entry into the response error state of the AXI slave
                    side, that is the first R descriptor since reset or
                    the last flush whose follow count does not match its
                    data (AXI slave specification, Malformed R
                    descriptors). Later malformed descriptors are not
                    parsed and not counted.
                    The link is then lost and trains again from SBINIT
                    (link specification, Link loss, far reset and
                    failure), which counts in neither STAT_RETRAIN nor
                    STAT_TRAIN_FAIL
STAT_BEAT_DROP      second beat that the lane receiver drops because the
                    first beat of its flit slot was filler (lanes
                    specification)
STAT_RETRAIN_DROP   ``CTRL[1]`` retrain request that the link refuses. The
                    state in the cycle of the ``cfg_retrain_req`` pulse, one
                    cycle after the access phase, decides: the write counts
                    when the ltsm is not in ACTIVE then, or leaves ACTIVE for
                    RESET in that cycle (link specification, Retrain and
                    repair)
STAT_LINK_FAIL      ``ev_link_fail`` of the link unit, a link taken down
                    because a retrain cause met ``rp_no_progress`` (link
                    specification, Link loss, far reset and failure). It
                    counts also when a far SBINIT request or ``as_rsp_err``
                    takes the link down in the same cycle. The loss counts
                    in neither STAT_RETRAIN nor STAT_TRAIN_FAIL
==================  ==========================================================

``STAT_DET_SLACK`` reads the smallest slack of the deterministic class, as
that specification defines it, and ``0xFFFF`` before the first arrival.

Interrupts
----------

======  ==================  =================================================
Bit     Source              Set by
======  ==================  =================================================
0       link up             ``ls_link_up`` rising
1       link lost           ``ls_link_up`` falling
2       training failure    ``ev_train_fail``
3       retrain             ``ev_retrain``
4       replay timeout      ``ev_timeout``
5       deterministic late  ``ev_det_late``
6       lane repair         ``ev_repair``
7       remote done         the remote window finishing an access
8       response error      ``ev_rsp_err``, a response stream the AXI slave
                            side cannot parse
9       no progress         ``ev_link_fail``, the link taken down because its
                            retrains made no progress
10      deterministic drop  ``ev_det_drop`` not 0
======  ==================  =================================================

A source sets its ``IRQ_STATUS`` bit in the cycle after its event. Writing 1
to a bit clears it, and an event in the same cycle as the clear leaves the bit
set. ``irq`` is high from the cycle after any bit of
``IRQ_STATUS & IRQ_ENABLE`` is set until the cycle after none is. The link-up
edge detector starts from "down" at reset, so a link that is already up when
reset ends raises bit 0 once.

Remote window
-------------

Software sets ``REMOTE_ADDR`` (and ``REMOTE_WDATA`` for a write) and writes
``REMOTE_CTRL`` with ``go`` and ``write``. This clears ``done`` and ``err``,
sets ``busy`` and raises ``rg_rw_req_valid`` with ``rg_rw_req_write``,
``rg_rw_req_addr`` and ``rg_rw_req_wdata`` from the registers. The request
holds until ``sb_rw_req_ready``. The first ``sb_rw_rsp_valid`` after that ends
the access: ``busy`` falls, ``done`` rises, ``err`` takes ``sb_rw_rsp_err``,
and ``IRQ_STATUS[7]`` is set. For a read without error ``REMOTE_RDATA`` takes
``sb_rw_rsp_rdata``, otherwise it keeps its value. A response that arrives
while no request is waiting for one is ignored. The request fields come
straight from the registers, so writes to ``REMOTE_ADDR`` and
``REMOTE_WDATA`` while ``busy`` is set are refused with ``PSLVERR``.

Far-die access
--------------

``sb_ra_req_valid`` is a one-cycle request from the far die. The block holds
it and runs it as one register access in the next cycle in which no APB access
phase is running, then raises ``rg_ra_rsp_valid`` for exactly one cycle in the
cycle after the access, with the read data in ``rg_ra_rsp_rdata`` (0 for a
write) and ``rg_ra_rsp_err``. The answer therefore comes 2 or 3 cycles after
the request. A far-die access has the same effects and errors as an APB access
with all byte strobes set, and in addition it gets ``err`` for the remote
window registers (0x300 to 0x30F), so the far die cannot start an access back
to itself. The sideband sends at most one request at a time, so a second
request never arrives before the first is answered.

Only one access runs in a cycle. When an APB access phase and a held far-die
request meet, APB runs first and the far die in the next cycle. For one
register this means that a far-die write received in the cycle of an APB
write, or in the APB setup phase just before it, lands after the APB write and
its value stays. A far-die read in that position sees the APB write. A far-die
request received two cycles before the APB access phase runs before it.

Reset
-----

While ``rst_n`` is low the outputs ``s_apb_pready``, ``rg_rw_req_valid`` and
``rg_ra_rsp_valid`` are low and all command pulses are low. After reset every
register holds its reset value, an open remote access or far-die request is
forgotten, and the far die's sideband times it out.
