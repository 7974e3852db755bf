Unit interfaces
===============

The units talk over the buses below. The port lists are in the RTL; this page
gives the rules that a port list cannot show. Every bus is synchronous to
``clk``. A ``valid``/``ready`` pair transfers on a cycle where both are high,
and ``valid`` never waits for ``ready``. A ``count``/``take`` pair offers up to
four slots (slot 0 of the offer in bits 127:0) and the consumer takes the
first ``take`` of them in that cycle, ``take <= count``. ``count`` and the
offered slots never depend on ``take`` in the same cycle. The W port
(``as_w_*``) and the response port (``am_rsp_*``) are wide: they offer up to
eight slots a cycle (``count`` and ``take`` of 4 bits, 1024 bits of slots and
one flag a slot), so that one 64-byte beat a cycle can pass with its
descriptors and catch up after a stall. The stream ports offer four.

Beats and flits
---------------

A flit has 248 content bytes, header first (content bits 63:0), then slot
``s`` at content bits ``64 + 128*s``. The content is cut into two halves of
124 bytes. Beat ``h`` carries content bytes ``124*h`` to ``124*h + 123`` in
its bytes 0 to 123 and the CRC-32 of those 124 bytes, as ``zlib.crc32``
computes it, in bytes 124 to 127 with the least significant byte first. Byte
``k`` of a beat is beat bits ``8*k+7:8*k``. Beat bits ``64*i+63:64*i`` go on
logical lane ``i`` at 16 lanes. At 8 lanes, beat bits 511:0 go out first on
logical lanes 0 to 7 and bits 1023:512 one word later.

The packer hands the replay unit one whole flit (``pk_flit_data``, 1984
bits) with the header complete except for the sequence number, ack, nak, nak
id and late bit, which the replay unit fills in (it ORs its own late decision
into the late bit). ``pk_flit_kind`` is ``SEQ`` or ``TIME``; the packer never
offers a sequenced flit while ``rp_full`` is high. ``rp_flit_ready`` is a
register output: it is decided a cycle ahead from the replay unit's own state,
with no path from the ack inputs or the lane ready in the same cycle. Null flits are made by the
replay unit whenever the lane is ready and it has nothing else to send, so in
``DATA`` mode ``rp_beat_valid`` is always high. ``rp_beat_first`` marks the
first beat of each flit and ``rp_beat_time`` every beat of a time flit.

``pk_flit_deadline`` is the full release deadline of the deterministic message
in the flit (when the header's present bit is set), in units of 1/16 ns
(``tm_mono[43:12]``), compared as a signed 32-bit difference. Its low 16 bits
are the release field of the header (``dt_release``), which the sending die
computes with its own committed L, so the receiver never needs its own L to
release a message.

Lanes
-----

The lane transmit unit inserts an alignment marker word on every lane once
every ``cfg_marker_period`` data words (16 in ``ALIGN`` mode), and only
between flits, so the first beat after every marker is the first beat of a
flit. The marker period is a multiple of four. ``phy_tx_ready`` low holds
everything. ``lt_time_stamp`` is ``tm_mono`` in the cycle where the PHY took
the first word of a time flit (word on ``phy_tx_data`` with ``phy_tx_ready``
high).

Deskew delivers all 18 lanes of one aligned word per ``dk_valid`` cycle;
``dk_marker[l]`` flags a marker word on physical lane ``l`` (in ``DATA`` and
``ALIGN`` modes, on every mapped lane at once). ``dk_stamp`` is ``tm_mono`` in
the cycle where that word was present with ``phy_rx_valid`` on the earliest
mapped lane. The lane receive unit drops markers, descrambles, unmaps and (at
8 lanes) gathers two words into a beat. ``lr_beat_first`` marks the first beat
of a flit and ``lr_beat_stamp`` carries the stamp of the first word of the
beat.

The receiver always unmaps in ascending order of its good physical lanes. The
transmitter applies reversal: logical lane ``i`` goes out on the ``i``-th good
lane of ``ls_tx_map`` counted from lane 0, or from lane 17 when
``ls_tx_reverse`` is set. ``ls_tx_map`` is in the transmitter's own physical
numbering.

Link control
------------

==================  ===========================================================
``ls_active``       Flits flow. Low in every training state and in RETRAIN.
``ls_link_up``      High from the first ACTIVE after a full training until the
                    link is lost. Stays high through RETRAIN.
``ls_link_init``    One-cycle pulse on entering ACTIVE after a full training.
                    Sequence numbers restart at 0 and credits are set up.
``ls_flush``        One-cycle pulse when the link is lost (reset of the far
                    die, training from the start). Replay state, send credits,
                    partly unpacked messages and the deterministic path are
                    flushed.
``ls_failed``       Training has failed and the ltsm is in its back-off.
``ls_retrain``      In RETRAIN: the flit layer keeps all state and waits.
==================  ===========================================================

Receive flit bus
----------------

``rx_flit_valid`` is high for one cycle per accepted sequenced flit, with the
15 slots on ``rx_flit_slots`` and a 4-bit slot class per slot on
``rx_flit_types`` (``ABD_SC_*``). Control slots are classed by their own type
field. Response run slots are classed as ``BDESC``, ``RDESC`` or ``RDATA`` by
the response stream parse of the flit format page, which rxcheck carries from
flit to flit. Write run slots are all ``WDATA``, and the master side tells
strobe slots from data by the AW. Slots outside the run map, and slot 14 when it holds a deterministic
message or is reserved, are ``IDLE`` (``DET`` for the message). Consumers
take their own classes in slot order and have no way to stall the bus.

Credits
-------

``cr_avail`` holds the send credits of each class (``ABD_CC_*`` order). The
packer reports the units that a flit uses on ``pk_cr_use`` in the cycle the
flit is handed to the replay unit, and it never uses more than ``cr_avail``.
A message class (AW, AR, stream) is charged one unit per message when its
first slot is placed; the data and response classes are charged one unit per
slot. ``rcv_free`` reports units freed in each receive buffer in that cycle
and ``rcv_used`` the units held. On ``ls_link_init`` the send counters are
zero and the pending returns of each class become the buffer size less
``rcv_used``. ``cr_ret_*`` offers one return (at most 31 units) for the class
with the most units waiting. ``pk_cr_ret_take`` is high in the cycle the
packer hands over a sequenced flit that carries that return.

Per-flit limits that the receive side relies on: at most 2 AW and 2 AR
messages in a flit.

Time
----

``tm_mono`` is the monotonic time base, 48 bits of ns and 16 bits of
fraction. It advances by the servo-trimmed increment and is stepped only
before lock. Launch times and deadlines use it. ``tm_time`` is the visible
time (``tm_mono`` plus the offset set or stepped by software), which is what
the timing port, events and registers show. The launch field is the launch
instant rounded up to 1/16 ns, bits 15:0 of that count. The time flit payload
(256 bits, slots 0 and 1 of a time flit) is defined by the time unit.
``tm_tx_req`` rises only while ``ls_active`` is high and then stays high until
``pk_tm_ack``, through a retrain too, because the packer may already hold the
time flit in its output register and hand it over once the link is active again.
