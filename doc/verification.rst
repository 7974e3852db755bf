Top-level verification
======================

The top-level testbench puts two complete adapters back to back, each with its
own clock and reset, and joins their lanes through a channel model written in
Python. Both hosts issue AXI traffic at the same time, the far memories answer
it, and one transaction-level reference model predicts every response, every
byte of read data, the final contents of both memories and a cycle window for
every delivery. The testbench and the model are written from the interface
specification, the flit format and the lane specification. They look at the
ports of ``abd_top`` only, so the same tests hold whatever the units do inside.

Testbench
---------

``dv/top/abd_tb_top.sv`` instantiates ``abd_top`` twice (``u_die_a`` and
``u_die_b``) and brings every port of both out under the prefix ``a_`` or
``b_``. The sideband bits are wired straight across, and two inputs
(``sb_cut_ab`` and ``sb_cut_ba``) hold a direction at its idle level so that a
test can lose sideband messages. Everything else is driven from Python.

==============================  ===============================================================================
File                            Contents
==============================  ===============================================================================
``dv/top/abd_tb_top.sv``        the two adapters and the sideband wiring
``dv/lib/abd_tb_env.py``        clocks, resets, the per-die loop, register access, traffic generators, watchdog
``dv/lib/abd_tb_channel.py``    lane channel and PHY ready gaps
``dv/lib/abd_tb_axi.py``        burst arithmetic, AXI host, out-of-order far memory
``dv/lib/abd_tb_model.py``      reference model, scoreboard, address book, cover points
``dv/lib/abd_tb_axi_ref.py``    second AXI model, far slave and host checks of the corner cases
``dv/lib/abd_tb_flit.py``       flit monitor on the transmit lanes
``dv/lib/abd_tb_apb.py``        APB driver of each die, shared by every register access
``dv/lib/abd_tb_run.py``        shared build and run helper for pytest
``dv/top/tb_*.py``              one cocotb test module per pytest function
``dv/top/test_*.py``            pytest functions
==============================  ===============================================================================

Each die has a single cocotb coroutine that runs on its clock and steps the
channel ports, the AXI host and the far memory in turn, because one wake-up per
cycle is much cheaper in cocotb than one per model. Signals are read raw and
written only when they change. With the full design the testbench runs 600 to
1,000 cycles of both dies a second, of which the Python side takes about 200 µs
a cycle.

Clocks and resets
~~~~~~~~~~~~~~~~~

The simulation precision is 1 fs. With a shared clock both dies run at
3,000,000 fs. With 100 ppm clocks die ``b`` runs at 3,000,300 fs. The two
resets are separate and synchronous. A test starts both dies from Verilator's
random initial state (``+verilator+rand+reset+2``) and holds both resets low
for 20 cycles.

Channel
~~~~~~~

Each direction is one ``LaneChannel``. A word that the sender's PHY takes at
time ``t`` (``phy_tx_ready`` high at a clock edge) is offered to the receiver
at its first clock edge at or after ``t + 8 * T`` (``T`` the sender's period)
and sampled at the edge after that, so the channel adds 8 to 9 cycles each
way. A receive cycle with no word due has ``phy_rx_valid`` low. With different
clocks the channel moves words between the two clock domains this way, and
the receiver sees gaps. It never sees more words than it can take, because each
PHY drops ``phy_tx_ready`` for one cycle in every 2,000 to 4,000, which is a
rate margin of at least 250 ppm. The queue depth is recorded and the 100 ppm
test checks it.

The impairments are:

* per-lane skew of 0 to 2 words (lane ``l`` carries the word sent
  ``skew[l]`` words before the one on a lane with no skew),
* lane reversal (transmit lane ``k`` arrives on receive lane ``17 - k``),
* bit errors at a rate per word, at chosen word numbers, and in bursts of
  consecutive words, each a single flipped bit on a random lane of 0 to 15,
* lane failure, stuck at zero, stuck at one, or random data.

At 16 lanes a flit is two words, so one error per 500 flits is a rate of one
per 1,000 words.

Flit monitor
~~~~~~~~~~~~

A ``FlitMonitor`` can sit on either direction, before the impairments. It
follows the transmitter as the lane specification describes it. It finds the
alignment markers, descrambles each data word with the PRBS31 keystream of its
frame position (checked against the table in the lane specification), takes
as the lane map the first choice of 16 lanes and order under which the beat
passes its CRC, and decodes the header of every flit at 16 lanes. An idle flit
passes under several maps, so the map is searched again whenever a beat fails.

After a lane map change a sparse first beat (a header and zero slots, for
example) can pass its CRC under the old map, because the lanes that the two
maps disagree on hold the same words. Its second beat then fails. So when a
second beat fails, the monitor searches for a map under which both beats pass
and takes the flit under that map. This pair search is on in every monitor.

A flit that no map fits fails the test at once (``UnfittedFlit``), unless a
reset of the sending die cut it. The transmit words are zero in every cycle
with ``rst_n`` low, so the PHY takes a zero word from the first clock edge at
which that die samples ``rst_n`` low. The lanes stay zero in RESET and
SBINIT, whose transmit mode is OFF, until the next marker. So a reset can cut
only the flit whose first beat went out before that edge, and its second beat
is then a zero word. The per-die loop tells the monitor of every edge with
``rst_n`` low before it hands over the word of that edge. The monitor lets a
flit go unfitted only when such an edge came after its first beat and its
second-beat word is zero on all 18 lanes, and it keeps that flit in
``reset_cuts``. Everything else fails: a damaged second beat, filler or a
marker in its place, or a zero word with no reset of the sender. A reset of
the far die gives no window, because the flush keeps the second beat the lane
is owed (replay specification, Acting on acks and naks). Every flit that no
map fits, cut or not, is also kept in ``dropped``. A test may take the
monitor off the channel for a while. It then sees a gap in the word numbers,
forgets its frame position and any waiting first beat, and starts again at
the next marker.

``test_selfcheck_flit_monitor_pair_search`` builds a sparse flit after a map
change and checks that the flit is found, and that it fails with the search
turned off or with a damaged second beat.
``test_selfcheck_flit_monitor_reset_window`` cuts one flit of a frame with
zero words. The cut passes when the reset is sampled at the edge of its
second beat. It fails with no reset, with the reset one edge later, with a
reset before its first beat, and when the second beat in reset is damaged,
filler or a marker. It also hides three words from the monitor, starting with
a second beat, and checks that the monitor waits for the next marker rather
than failing.

The monitor counts sequenced, null and
time flits, naks (changes of nak id) and rewinds (a sequenced flit whose number
does not follow the previous one). It can also damage a chosen flit, for
example the first copy of a sequenced flit, or its replay, by flipping one bit
in the header lane of its first beat. The monitor does not follow 8-lane
frames.

AXI host
~~~~~~~~

``AxiHost`` drives one adapter's AXI slave port. It issues requests in the
order they are queued, keeps at most 64 reads and 64 writes outstanding, sends
the W beats of each burst in AW order once its AW has been taken, and inserts
random valid gaps (a raised valid always stays until it is taken). B and R
ready are random, or held low to stall the host. Every B and every R beat is
handed to the scoreboard with the cycle it was taken in.

Far memory
~~~~~~~~~~

``FarMemory`` is the AXI slave on each adapter's master port. It keeps a
separate queue per ID for writes and reads, picks among the IDs whose head is
due at random, so different IDs complete out of order while one ID stays in
order, and interleaves the R beats of different IDs. Each request gets a random
latency (4 to 60 cycles by default, or a fixed one). Address ranges can be set
to answer SLVERR or DECERR, and such writes change nothing. The model checks
every AW and AR that arrives, every W beat's strobes (none outside the active
byte lanes of its beat) and WLAST. Some tests use cocotbext-axi ``AxiRam``
instead, which completes in order.

Registers
~~~~~~~~~

Each APB port has one ``ApbDriver`` (APB4, with PSTRB and PPROT), and every
register access of every top-level test goes through it. ``read`` and
``write`` queue a request for the driver's own coroutine, which starts it at
the next rising edge, or straight after the access before it, samples PREADY
on falling edges and wakes the caller at the falling edge that ends the
access. ``access`` drives the bus from the caller instead, with no idle cycle
before the setup phase, and gives the cycle of the access phase and
``PSLVERR``. It is what ``test_top_regs`` uses. Both hold one lock for the
whole transfer, so coroutines that share a die queue in the order they asked
and each gets its own response. Nothing waits for PREADY with a limit of its
own, so an access that is never answered keeps simulated time moving until
the test's cycle watchdog ends it. The queued timing is that of the
cocotbext-apb master the testbench used before. That master can hand one
caller's response to another when two coroutines read at once and then wait
forever without simulated time moving, so that no watchdog fires.

``test_selfcheck_apb_watchdog`` runs 120 accesses on each die from three
coroutines at once and checks every value read. It then holds die a in reset,
where PREADY is low, starts two accesses and expects the watchdog to fail the
test after exactly 3,000 cycles of simulated time, with the die loop running
all along, neither access ended and the second waiting behind the first.

Link up is taken from the STATUS register. The testbench reads the link state
from STATUS bits 3:0 and waits for ACTIVE (5) on both dies, polling every 256
cycles. The field positions, the ID value (0xABD20100) and the SCRATCH offset
come from the software register header, and they are set in one place
(``abd_tb_env.py``).

Reference model
---------------

The model works on whole transactions. It predicts the outcome of each request
in the cycle its AW or AR is taken.

* A burst whose length times size is over 256 bytes, or whose bytes cross a
  4 KB boundary, gets SLVERR from the near adapter, and nothing reaches the far
  memory. A read of this kind returns its full beat count with SLVERR.
* Any other burst reaches the far memory with the original ID and every AXI
  field unchanged, in issue order among requests of the same ID and channel.
  Its response is what the far memory answers (OKAY, or SLVERR or DECERR of an
  error range).
* Responses come back per ID in issue order, local errors included, so a local
  SLVERR waits behind earlier remote responses of its ID. Different IDs may
  come back in any order.
* A write changes the far memory at the bytes of its active lanes whose strobe
  is set. Beat addresses follow AXI for INCR, WRAP and FIXED, and a beat's
  active lanes run from its address up to the end of its size container.
* The read data of each beat, on its active lanes, are the far memory contents
  when the AR was taken. Every other lane is zero, and a refused read returns
  zero data.
* A B transfer never comes before the last W beat of its burst has been taken.

Each delivery must fall inside a window counted in the host's cycles from the
cycle its request was taken. A remote response cannot come earlier than twice
the channel latency (16 cycles), and a local error not before the next cycle.
The latest cycle is a per-test bound (6,000 cycles by default, more in the
tests with errors or held responses) plus 4 cycles for every beat of the same
channel that was outstanding at that host when the request was taken,
including its own. The second term covers the time the host itself needs to
take the beats ahead of it under random backpressure. The scoreboard fails at once on a response with no request
outstanding on its ID, a response code that is not predicted, a data byte that
differs, a wrong RLAST or a delivery outside its window. At the end of a test
it fails on any response still missing, any request that never reached the
far memory, and any byte of either memory that differs from the model.

To keep the outcome independent of arrival order, the generators pass every
request through an address book, and a request that it refuses is dropped and
another one drawn. A write may overlap outstanding writes of its
own ID only, and a read may not overlap any outstanding write. AXI orders
neither different IDs nor reads against writes, so these are exactly the cases
where the model would otherwise have to accept more than one answer.

Reset of one die alone
~~~~~~~~~~~~~~~~~~~~~~

When a test resets one die, every transaction outstanding at either host may
end in its predicted response or in SLVERR, because the specification of the
slave-side bridge completes with SLVERR every request whose response had not
been received at the flush. The bytes of every write then in flight become
unknown, since the write may or may not have reached the memory, and requests
in flight toward a far memory may never arrive. The reset die's host forgets
its own requests. Requests presented after the reset must wait for the new
link (ready low while the link is down) and then complete normally, and the
reset tests check that the write and read presented in the first cycle after
reset were taken more than 300 cycles later and ended OKAY.

Stream, deterministic and timing classes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The AXI and lane tests tie the stream, deterministic and timing inputs idle
and check in every cycle out of reset that ``m_stream_valid``,
``m_det_valid`` and ``tp_event`` stay low. ``dv/top/test_top_classes.py``
drives these ports. Its stream test sends 500 messages on every class both
ways with random valid gaps and ready backpressure beside AXI traffic, and
checks each message once and in order. Its deterministic test makes die a the
time master, waits for lock, sends 10,000 messages each way at the full
permitted rate and checks each release against the first cycle whose visible
time reaches the rounded launch time plus L. Its time test runs the clocks
100 ppm apart and compares the two dies' visible time after lock.

Reset checks
~~~~~~~~~~~~

From the second clock edge with ``rst_n`` low until reset ends, every ready and
valid output of that die and ``s_apb_pready`` must be low and ``phy_tx_data``
must be zero. The first edge is excluded because the outputs come from random
initial state until the synchronous reset has been sampled once.

Test plan
---------

Every test runs with every bound checker found in ``rtl/checkers`` at build
time and a cycle watchdog. The numbers are for the default run. Setting
``ABD_SOAK=1`` makes the random tests several times longer.

+------------------------+----------------------------------------------------+----------------------------------------+
| Test                   | Stimulus and checks                                | Cover points                           |
+========================+====================================================+========================================+
| test_top_reset_idle    | Both dies in reset for 40 cycles, then idle for    | outputs quiet in reset, APB strobes,   |
|                        | 3,000 cycles. Reset checks, idle later classes. On | PSLVERR                                |
|                        | both dies the ID register reads 0xABD20100,        |                                        |
|                        | SCRATCH takes a full and a partial-strobe write,   |                                        |
|                        | and an unmapped address answers PSLVERR.           |                                        |
+------------------------+----------------------------------------------------+----------------------------------------+
| test_top_link_basic    | Link up on both dies, then one 256-byte write and  | link up with a shared clock, and with  |
|                        | one read each way. A second case with 100 ppm      | 100 ppm clocks, skew and reversal      |
|                        | clocks, random skew on both directions and lane    |                                        |
|                        | reversal from a to b.                              |                                        |
+------------------------+----------------------------------------------------+----------------------------------------+
| test_top_axi_random    | 400 random requests from each host at once, IDs 0  | every burst type with every size both  |
|                        | to 7, every size from 1 to 64 bytes, INCR, WRAP    | ways (checked), 64 reads and 64 writes |
|                        | and FIXED, unaligned starts, bursts up to 256      | outstanding (checked), same-ID         |
|                        | bytes, partial strobes, 64-bit addresses, random   | requests outstanding, partial strobes, |
|                        | backpressure on every channel, out-of-order far    | unaligned starts                       |
|                        | memory. B and R ready are held low for 4,000       |                                        |
|                        | cycles to fill the tags.                           |                                        |
+------------------------+----------------------------------------------------+----------------------------------------+
| test_top_axi_ram       | 200 random requests each way against AxiRam.       | in-order memory                        |
+------------------------+----------------------------------------------------+----------------------------------------+
| test_top_axi_strobes   | One write at a time with chosen strobes (full, one | contiguous and non-contiguous strobes, |
|                        | hole, sparse, none) for 64-byte, narrow, unaligned | strobe slots, no strobe set, bursts    |
|                        | INCR, WRAP and FIXED bursts, each read back. Then  | back to back under backpressure        |
|                        | four rounds of all cases back to back, the last    |                                        |
|                        | two with gaps in W valid, B and R ready and the    |                                        |
|                        | far memory's ready.                                |                                        |
+------------------------+----------------------------------------------------+----------------------------------------+
| test_top_axi_same_id   | Eight writes of one ID to one line, repeated, then | same-ID writes to one address under a  |
|                        | reads of every line on four IDs, with background   | reordering far memory (design review   |
|                        | traffic on other IDs. Memory and read data match   | finding 2)                             |
|                        | the model.                                         |                                        |
+------------------------+----------------------------------------------------+----------------------------------------+
| test_top_axi_narrow    | Half the requests are 256-byte bursts of 1 to 8    | narrow 256-byte bursts of every type   |
|                        | byte beats, INCR, WRAP and FIXED.                  | (finding 3)                            |
+------------------------+----------------------------------------------------+----------------------------------------+
| test_top_axi_errors    | A quarter of the requests are over 256 bytes or    | local SLVERR of both kinds, far SLVERR |
|                        | cross 4 KB, mixed on four IDs with normal          | and DECERR, each in per-ID order       |
|                        | requests. Two far ranges answer SLVERR and DECERR. |                                        |
+------------------------+----------------------------------------------------+----------------------------------------+
| test_top_axi_bandwidth | 600 reads of 256 bytes from a, with a far memory   | sustained read rate                    |
|                        | latency chosen so that one read takes 180 cycles   |                                        |
|                        | (540 ns) from AR to the last R beat. The steady    |                                        |
|                        | rate goes to build/top_tb/bandwidth.txt.           |                                        |
+------------------------+----------------------------------------------------+----------------------------------------+
| test_top_crc_single    | Eight single damaged sequenced flits from a, 1,500 | one replay per error, a second replay  |
|                        | words apart, one of them flit 255 so that the      | when a replayed flit fails (finding    |
|                        | replay crosses the sequence wrap, and the replay   | 1), sequence wrap during a replay      |
|                        | of another damaged again, under AXI load. The flit |                                        |
|                        | monitor must count exactly 9 rewinds from a and 9  |                                        |
|                        | naks from b.                                       |                                        |
+------------------------+----------------------------------------------------+----------------------------------------+
| test_top_crc_rate      | Bit errors at one per 1,000 words both ways (one   | CRC errors in both directions under    |
|                        | per 500 flits) under random load.                  | load                                   |
+------------------------+----------------------------------------------------+----------------------------------------+
| test_top_crc_burst     | Twelve bursts of 2 to 20 damaged words,            | error bursts, naks lost with the flits |
|                        | alternating direction, under load.                 |                                        |
+------------------------+----------------------------------------------------+----------------------------------------+
| test_top_lost_acks     | Every word from b to a damaged for 40, 120 and 300 | lost acks and naks, replay timeout,    |
|                        | words, under load.                                 | marker errors                          |
+------------------------+----------------------------------------------------+----------------------------------------+
| test_top_reset_a       | Load both ways, the survivor's far memory and its  | reset of each die alone with buffers   |
| test_top_reset_b       | host B and R ready stalled for 3,000 cycles, then  | full and consumers stalled, accesses   |
|                        | one die reset alone for 24 cycles. In the first    | in the first cycle after reset         |
|                        | cycle after reset an AXI write, an AXI read and an | (finding 6)                            |
|                        | APB read on the reset die. Then the stalls end,    |                                        |
|                        | the link must come up again, everything drains and |                                        |
|                        | 60 more requests each way complete.                |                                        |
+------------------------+----------------------------------------------------+----------------------------------------+
| test_top_lane_repair   | Lane 5 from a stuck at zero, then lane 12 from b   | repair onto a spare in each direction, |
|                        | sending random data, 3,000 cycles apart, under     | stuck and random lanes                 |
|                        | load that continues 8,000 cycles past the last     |                                        |
|                        | failure. Both directions must end at 16 lanes in   |                                        |
|                        | ACTIVE. The longest pause in sequenced flits from  |                                        |
|                        | a is logged.                                       |                                        |
+------------------------+----------------------------------------------------+----------------------------------------+
| test_top_lane_degrade  | Lanes 2, 9 and 14 from a fail one after another    | degrade to 8 lanes with traffic        |
|                        | under load. STATUS must show a transmitting and b  |                                        |
|                        | receiving at 8 lanes, the other direction at 16.   |                                        |
+------------------------+----------------------------------------------------+----------------------------------------+
| test_top_clocks_ppm    | 300 random requests each way with 100 ppm clocks,  | clock crossing in the channel, no      |
|                        | random skew both ways and reversal from b. The     | overflow                               |
|                        | channel depth stays bounded.                       |                                        |
+------------------------+----------------------------------------------------+----------------------------------------+
| test_tb_selfcheck_*    | Host, far memory, model and scoreboard against an  | scoreboard catches a data error and a  |
|                        | ideal pair of adapters in Python, with no          | same-ID reorder, flit monitor decodes  |
|                        | simulator. Two cases plant faults that must be     | the lane format                        |
|                        | caught. The flit monitor decodes frames built by   |                                        |
|                        | an encoder written from the lane specification and | unfitted flit fails outside the reset  |
|                        | must fail on a cut flit outside the reset window.  | window, stuck APB access ends in the   |
|                        | ``test_selfcheck_apb_watchdog`` runs on the        | watchdog                               |
|                        | simulator (see Registers).                         |                                        |
+------------------------+----------------------------------------------------+----------------------------------------+

AXI corner cases
~~~~~~~~~~~~~~~~

``test_top_axi_corners`` runs the AXI corner cases of ``dv/top/tb_axi_corners.py``
against a second model, written from the slave-side and master-side bridge
specifications without the address book. Any request may overlap any other,
so the model keeps, for every far byte, the writes that may have been the last
to land there. Only writes whose B the host has seen count, and a write drops
out once another one follows it for sure (the other was issued after its B,
or has the same ID). A read may return a value of that set or of a write that
was open while the read was, and the final memories must hold such a value.
For example, a read issued after the B of a write to its bytes must return
that write's data, while a read issued beside it may return old or new data
byte by byte.

At each far port the model takes every AW and AR as the next one the host
issued on that channel, in acceptance order across all IDs, with every field
unchanged, and every W beat with the host's data and strobes on the active
lanes and no strobe outside them. The host must then get back what the far
memory answered, beat by beat: RRESP and BRESP (OKAY, EXOKAY, SLVERR, DECERR),
the data on the active lanes and zero elsewhere. A request that matches a row
of the refused-burst table gets SLVERR, zero data and its full beat count, and
never reaches the far memory. Responses of one ID come back in acceptance
order, a B never before the last W beat, and the first R beat of a read never
before the far memory has sent its last one.

The far slave (``FarSlave``) takes W beats before their AW, gives each request
a random latency, picks among IDs whose head is due, interleaves R beats of
different IDs, places random gaps before B and R valid, and puts random bytes
on the inactive lanes of R beats. It can answer SLVERR or DECERR to a share of
writes and from a random beat of a read onwards or on that beat alone, and
EXOKAY to locked requests. It fails the test when more than 64 reads or 64
writes are open on its port, or when W valid falls inside a burst while W
ready is high. The host (``CheckedHost``) fails the test when B or R changes
or drops while it waits, when a read's beats are split by another read, when W
ready is low more than one cycle after the AW of the waiting burst was taken,
and, with R ready held high, when R valid is low inside a read or R stays idle
for 1,000 cycles while a read at the head of its ID had all its data at the
far port.

======================================  ========================================================
Case of test_top_axi_corners            Stimulus and checks
======================================  ========================================================
wrap_every_length                       WRAP writes of every legal length and size, each from
                                        the first, the last and a random beat of its window,
                                        sparse strobes, then read back as WRAP and as INCR.
fixed_bursts                            FIXED writes of every size, of 1 to 16 beats for 1- and
                                        8-byte beats and of 1, 2, 3, 7 and 16 beats otherwise,
                                        from unaligned addresses with sparse strobes (the last
                                        strobed beat wins), read back as FIXED and as a line.
incr_long_and_page_end                  INCR of 256 bytes at every size (256 beats of one byte
                                        from five offsets), and bursts whose last byte is the
                                        last of a 4 KB page, aligned and unaligned, some with
                                        address bits above 32 set. None may be refused.
refused_rules                           Every row of the refused-burst table, reads and writes,
                                        shuffled among legal requests of the same four IDs,
                                        with a far latency of 100 to 600 cycles and host W valid
                                        and B and R ready held low at times.
narrow_sparse                           Narrow INCR, WRAP and FIXED from unaligned addresses,
                                        70% of beats with random strobes, reads and writes over
                                        one 16 KB range.
strobes_outside_lanes                   As narrow_sparse, with random strobes set on lanes
                                        outside each beat's active range, which must not reach
                                        the far memory.
many_ids_reordered                      1,000 requests each way on 40 IDs from 0 to 255, the host
                                        keeping up to 96 reads and 96 writes open so requests
                                        wait for tags, far latency 0 to 400 cycles, gaps on all
                                        five channels at both ends.
write_then_read                         A write with reads of its bytes on the same and another
                                        ID issued beside it, then two reads after its B, then two
                                        more writes of the same ID to the same bytes.
errors_mid_burst                        30% of reads end with SLVERR or DECERR from a random beat
                                        or on that beat alone, 20% of writes answer an error, and
                                        locked requests answer EXOKAY.
read_beats_together                     Reads of five shapes on 16 IDs with R ready held high.
stored_reads_back_to_back               64 reads a host of seven shapes (single beats, narrow,
                                        WRAP, FIXED) on eight IDs with R ready low until the far
                                        memory has sent every beat, then held high. The beats
                                        must leave with no idle cycle, three rounds.
traffic_across_retrain                  500 requests each way with three software retrains.
retrain_under_stalls                    Four retrains while the far memories stall for 200 to
                                        1,500 cycles and the hosts hold W valid and B and R
                                        ready low, often in the middle of a burst.
replays_under_load                      One bit error in 400 words each way under mixed load.
eight_lanes                             Three dead lanes from each die, so STATUS shows 8 lanes
                                        both ways, then mixed load.
die_reset_a, die_reset_b                One die reset alone for 24 cycles with about 90 requests
                                        open on each host. The reset die's host forgets its own,
                                        and their writes may still land. Every open request of
                                        the survivor ends as the far memory answered or with
                                        SLVERR (a read with all beats SLVERR and zero data), and
                                        its writes may or may not land, byte by byte. A flushed
                                        burst may reach the far memory with strobes cleared from
                                        one beat on. The new link then carries 150 requests
                                        each way normally.
refused_while_failed                    Sideband cut both ways, so training fails. Every request
                                        ends SLVERR and nothing reaches a far memory. The
                                        sideband is then restored and the new link carries 120
                                        requests normally.
stalls_both_ends                        As retrain_under_stalls without the retrains, 700
                                        requests each way.
w_ready_after_aw                        Single writes with W valid raised right after the AW
                                        handshake. W ready must be high from the second cycle
                                        after the handshake.
aw_without_data_sent                    Twelve AWs of 256-byte bursts with W held low. Between
                                        four (the burst buffers) and nine are taken.
aw_without_data_refused                 The same with 320-byte bursts, which need no buffer, so
                                        exactly nine are taken, one receiving W and eight queued.
======================================  ========================================================

Every case has a cycle watchdog of 60,000 to 200,000 cycles. The seeds are
fixed, and ``ABD_TB_SEED`` moves them as in the other tests.

Rate tests
~~~~~~~~~~

The rate tests saturate the link and measure what arrives. They run on the
lane testbench build and every one of them checks delivery as well as rate:
the AXI scoreboard, each stream message once and in order, and each
deterministic message once and in order.

Payload efficiency is counted by the flit monitor on each transmitter. Its
slot decoder follows the run map of every sequenced flit and counts the
payload slots that the packing specification names (AW and AR messages, W
data that is not strobe, R data, stream slots and the deterministic message
in slot 14). Replayed copies are skipped, and a W slot is counted once the AW
of its burst tells data from strobe slots. Payload is 16 bytes a slot over
128 raw bytes a cycle, measured over 20,000 cycles after 4,000 cycles of
warm-up. STAT_PAYLOAD and STAT_FLITS over the same window must agree with the
monitor's payload slots and first copies of sequenced flits to within 0.5%
(plus 30 slots or 4 flits), because the registers count at the packer and the
monitor at the PHY. The decoder also fails the test on a run map or response
stream that breaks the flit format.

Run type 3 is the whole response stream, and the decoder walks it as the
receiver does, with the follow count of each R descriptor. A descriptor where
R data is due, a follow count above 60 or a descriptor slot in a control run
fails the test. The decoder assumes that the link is not initialised again
during a measurement.

==========================  ===================================================
Test                        Stimulus and target
==========================  ===================================================
test_lanes_efficiency       ``mixed``: AXI reads and writes of random legal
                            sizes and burst types from both hosts, all four
                            stream classes and deterministic messages at full
                            rate both ways, die a the time master.
                            ``axi_256``: 256-byte INCR reads and writes at
                            random alignment both ways, nothing else. Payload
                            at least 88% of raw in each direction.
                            ``writes_one_way``, ``reads_one_way``: aligned
                            256-byte writes or reads from host a alone, the
                            loaded direction within one point of the port
                            ceiling (53.1% and 50.0% of raw).
test_top_read_bandwidth     256-byte reads from a, far memory latency set so
                            that one read takes 180 cycles (540 ns) from AR to
                            the last R beat on an idle link, 64 outstanding.
                            At least 21.3 GB/s at the host port, counted
                            between completions in steady state.
test_top_write_bandwidth    The same for 256-byte writes, AW to B.
test_top_stream_rate        One stream class at a time, saturated from both
                            dies, no PHY ready gaps. One message a cycle at the
                            far master port over 3,000 cycles.
test_top_stream_all         All four classes saturated from both dies until
                            3,000 messages a class have been taken. Nothing
                            lost or reordered, aggregate rate logged.
==========================  ===================================================

Results go to ``build/rate/*.txt``.

Link events and resets
----------------------

These tests place a link event inside a transaction. The testbench decodes
the flit stream at each transmitter and fires the event right after the first
new flit that leaves an R descriptor's data owed, or that carries an AW whose
W data has not all been sent. The marker requests use their own IDs and
addresses, so the window always belongs to them.

===================================  ============================================================
Test                                 Stimulus and checks
===================================  ============================================================
test_top_window_link_kept            Lane repair, degrade to 8 lanes, a retrain forced by the
                                     replay limit and a software retrain, each with host a and
                                     host b, the read window one way and the write window the
                                     other. Nothing lost, duplicated or reordered per ID, data
                                     and memories as the model predicts, markers OKAY, exact
                                     retrain and repair counts, 8 lanes both ways after degrade.
test_top_window_link_lost            A die reset right after an R descriptor, or while R or W
                                     data is still owed, and a second lane dying during a repair
                                     so the retrain times out (host a and host b). Each read is
                                     all OKAY or all SLVERR with zero data, each write lands
                                     whole or not at all, and the slot streams start again on
                                     the new link.
test_top_reset_classes               Each die reset alone while AXI, all four stream classes,
                                     the deterministic class and seven timers run both ways.
                                     Streams and timer pulses are checked against the rules of
                                     a one-die reset, and every port is used right after.
test_top_reset_short                 Die a reset for 1, 2 and 3 cycles on an idle link, and a
                                     reset of 16 (die a) or 20 cycles (die b) that starts at the
                                     edge after one where a read request waits in the die's AR
                                     queue, under read-heavy traffic. Die b reset for one cycle
                                     four times while it reads 256-byte bursts from die a, each
                                     time at the edge after a delivered flit that leaves 8 or
                                     more R data slots owed. No checker fires, the link comes
                                     back and random traffic both ways then drains and matches
                                     the model.
test_top_reset_det                   Die b reset for 4 cycles from the cycle in which a held
                                     deterministic message of a is due (aimed from the model's
                                     release edge, four times), and five resets of 1 to 8
                                     cycles of either die at random points while both send at
                                     the full rate. Every valid and ready output of the reset
                                     die and ``m_det_late`` are low in each reset cycle, the
                                     first included, and the releases are an ordered
                                     subsequence of what the far die sent.
test_top_sideband_ppm                SB_BIT_TIME written 2 on both dies in RESET, die b's clock
                                     100 ppm fast, then 150 remote reads of the far SCRATCH
                                     from each die. Every read returns the far value and
                                     STAT_SB_ERR stays 0 on both dies.
test_top_cover_states                Response staging above 200 slots at the slave side, and a
                                     flit lost again in its replay (a second nak for the same
                                     number), three times.
test_top_retrain_limit               One lane of one transmitter damaged in the second beat of
                                     every sequenced flit, so markers, the lane test and the
                                     acks in the header half stay good, under AXI and stream
                                     load both ways, with a replay timeout of 160 and a replay
                                     limit of 2. The damaging die counts exactly 3 retrains and
                                     12 replays, then takes the link down (STAT_LINK_FAIL 1, IRQ
                                     bits 1 and 9), the far die counts 3 retrains and no link
                                     failure, and both train from SBINIT. Every request
                                     outstanding across the loss ends, bounded only by the
                                     watchdog. The fault is then healed and the new link is held
                                     to the model, streams in order and complete. Further cases
                                     keep the fault through two losses, damage every flit of the
                                     lane (both dies count, either or both take the link down),
                                     retrain from software ahead of the replay limit (the fourth
                                     request counted as refused), set the retrain limit to 0 (no
                                     retrain before the loss), and fail a lane into the damaging
                                     die after its third retrain (it still repairs, then loses
                                     the link at its next request).
test_top_soak                        Every class at once on both dies: random AXI from both hosts
                                     (IDs 0 to 7, every size), the four stream classes, the
                                     deterministic class at its full rate and time sync. A seeded
                                     schedule of 14 link events, every kind at least once and one
                                     at a time: a single bit error, a burst of 2 to 16 damaged
                                     words, 320 to 420 damaged words so the far sender times out,
                                     a mapped lane failing (stuck at 0, stuck at 1 or noisy), a
                                     software retrain, and a software retrain that loses one
                                     sideband frame. Seed 703 fails three lanes from one die, so
                                     that direction ends at 8 lanes. See below.
===================================  ============================================================

In ``test_top_soak`` the statistics of both dies are read before and after
every event, and each window must match its event. A single bit error gives
at most one CRC error and exactly one nak per CRC error and no timeout. Every
error event counts at least one CRC or marker error, and never more than the
words damaged, and no retrain. The long bursts give the far sender at least
one replay timeout. Every lane, retrain and sideband event counts one retrain
on each die, and a lane event one repair on its receiver only. Training
failures, refused retrains and response errors stay at 0 throughout, a
replay is never counted without a nak or a timeout behind it, and nothing at
all is counted while the classes drain at the end. The AXI model, the stream
ports and the deterministic model check every delivery as in the tests
above. A deterministic message may be late only with ``m_det_late`` set, and
``STAT_DET_LATE`` must equal the late releases seen. At the end every model is
empty, the retrain and repair totals match the schedule, both dies report
time locked and ``tp_locked`` never fell after lock, the visible times of the
two dies are equal (the clock is shared) after every event, and the width
bits in STATUS follow the lanes lost in each direction. The watchdog is
110,000 cycles. A case takes about 63 s on one core (seed 702, 43,500 cycles).

All three seeds pass. Seed 701 has a software retrain whose map request
reaches b in the last cycle of a sync interval, and seed 703 runs the
direction from a at 8 lanes after the third lane failure and then loses a's
time flits in a burst long enough for a replay timeout. Both found faults of
the time unit, which are rows T1 and T2 of the design review.

The case ``read_reset_requester`` covers the review row F2 at the top level,
and the link-kept cases cover row F5.

Far-side faults and refused requests
------------------------------------

These tests check what the adapter does when the far die breaks a rule or
software asks for something the link refuses. They use the ports and
registers only, with one exception. A far die built to the specification
never sends an R descriptor with a wrong follow count, so the
malformed-descriptor tests force the response offer at the input port of the
far die's packer (``am_rsp_slots`` of ``abd_packer``). ``dv/top/abd_tb_top.vlt``
makes that port forceable in the two-adapter build. The test reads the offer,
the count, the R data flags and ``pk_rsp_take`` at the falling edge of the far
clock and changes the follow count of one R descriptor (bits 121:116) until
the packer has taken it. Its entries and its data slots are left alone. Note
that the force is released at the next falling edge. A release written in the
rising-edge callback takes effect before the edge samples the port, and the
descriptor then goes out unchanged.

=====================================  ===============================================================
Test                                   Stimulus and checks
=====================================  ===============================================================
test_top_rsp_malformed                 Reads (70%) and writes from a to b, random traffic from b to a.
                                       The follow count of one R descriptor taken by b's packer is
                                       lowered by 1 (``rsp_follow_short``) or raised by 2
                                       (``rsp_follow_long``), and both hosts stop issuing. The link
                                       is then taken down, so every request of either host
                                       outstanding or issued before the new link may end SLVERR. A
                                       read of a is all OKAY with the data b's memory held or all
                                       SLVERR with zero data, and every request is answered once
                                       within 30,000 cycles. Both dies must report the link down
                                       within 5,000 cycles and up again within 40,000. STAT_RSP_ERR
                                       rises by one on a and not on b, IRQ_STATUS bit 8 is set on a
                                       only and clears on a write of 1, and both dies show the
                                       link-lost and link-up bits. The new link then carries 150
                                       requests each way normally, and STAT_RSP_ERR of a has risen
                                       by one in all.
test_top_remote_clear_across_sbinit    The sideband from b to a is cut and eleven lanes from a fail,
                                       so b's retrain finds 7 good lanes and fails training. b still
                                       serves the register window in FAILED, and right after it
                                       enters FAILED a writes STAT_CLEAR on b through the window. b
                                       runs it and every reply is lost. One later frame to b is
                                       damaged, which b counts in STAT_SB_ERR. The fourth send of the
                                       request is on the line when b leaves FAILED for SBINIT, 1,024
                                       bit times later. Then the lanes heal and the cut ends. a's
                                       access must still be open when b enters SBINIT and must end
                                       with done and err, REMOTE_RDATA unchanged. b's counters fall
                                       exactly once, b sends no register reply other than a refusal
                                       between its SBINIT and the new link, and once the link is
                                       back b's STAT_SB_ERR reads the same non-zero value through
                                       the window and on b's own APB.
test_top_retrain_outside_active        CTRL[1] written on a while it trains (SBINIT to DESKEW), then
                                       on both dies while they are in RETRAIN, once after a retrain
                                       requested by a and once by b, under AXI traffic. The die's
                                       state is read before and after each write, and a write whose
                                       state changed in between fails the test. STAT_RETRAIN_DROP
                                       rises by one for every such write and STAT_RETRAIN by exactly
                                       one on each die for each requested retrain, counted 4,000
                                       cycles after both dies are ACTIVE again.
test_top_lone_second_beat              Under AXI traffic both ways, the monitor on a's lanes sends
                                       filler for the second beat of a sequenced flit and for the
                                       first beat of the next sequenced flit of the same frame, whose
                                       second beat goes out as sent. This is done four times. b's
                                       STAT_BEAT_DROP rises by exactly four and a's not at all, b
                                       counts no CRC error, and a's replay after each pair starts
                                       with the first of the two flits, so b never took that flit
                                       with the second beat of the next one. The scoreboard and the
                                       memory checks must pass as well.
=====================================  ===============================================================

In ``test_top_remote_clear_across_sbinit`` b leaves SBINIT only once an SBINIT
request from a has arrived, and a sends one only after it has ended the access
itself. The sideband delivers a's frames in order, so every resend reaches b
while b is still in SBINIT and is dropped there. The test therefore checks
the outcome around the far SBINIT, and it cannot make a resend arrive in b's
new session. That case, where the session stamps of the register window
matter, can be produced only by a unit testbench that drives the session of a
die directly.

Register map and interrupts
---------------------------

``test_top_regs`` checks the register block from the APB ports of both dies
against a table of its own (``TABLE`` in ``dv/top/tb_regs.py``), written from
the register map with the offset, access type, reset value and readable bits
of every register. It uses the shared APB driver, which gives the cycle of
every access phase and ``PSLVERR``, and fails on any wait state, because the
slave has none. Every case has a cycle watchdog, and
every mismatch is collected and reported at the end. An interrupt change on
``irq`` is checked to the cycle, two cycles after the access phase that
enables, masks or clears it. Sources raised by an event inside the die are
checked through ``IRQ_STATUS`` and against the counter that counts the same
event.

=====================================  ===============================================================
Test                                   Stimulus and checks
=====================================  ===============================================================
test_top_regs[regs_map]                Every register of both dies read after reset against the
                                       table. Die b is then held in reset. On a, every RW field takes
                                       all ones, zeros, two patterns, each byte alone and a write with
                                       no strobe, and reads back exactly its bits. RO, WO and CMD
                                       registers ignore writes without an error and CMD registers read
                                       0. Every unmapped word and every unaligned address of a mapped
                                       register answers ``PSLVERR`` with data 0 and changes nothing.
                                       ``PPROT`` is ignored. DET_L refuses a shadow below 32 only with
                                       byte 0 strobed, and a commit needs its byte. Event timers: arm,
                                       cancel, arm with cancel, the index byte alone, a target in the
                                       past firing on ``tp_event`` 4 cycles after the access phase,
                                       and arms on the timing port shown in EVT_STATUS. Time set, step, set with step and a step without its
                                       byte, each exact to the cycle, the TIME_NOW_HI snapshot, no
                                       effect when not the master, and TIME_INC. STAT_RETRAIN_DROP
                                       counts every CTRL[1] pulse outside ACTIVE. a then fails
                                       training: STATUS, STAT_TRAIN_FAIL, IRQ_STATUS bit 2 alone, and
                                       ``irq`` with bit 2 masked and enabled. STAT_CLEAR zeroes every
                                       counter and not STAT_DET_SLACK. A remote read waits unsent
                                       until b leaves reset and the session opens, then ends with
                                       b's ID.
test_top_regs[irq_link_events]         Link up is the only source after bring-up, and reads do not
                                       clear it. Enable, mask and W1C (with and without its byte) move
                                       ``irq`` to the cycle. With every source enabled under AXI load
                                       both ways: a lane from a stuck (retrain on both dies, repair on
                                       b only), a software retrain from b (retrain on both, no repair,
                                       no refusal) and 350 damaged words from b (CRC errors at a, a
                                       replay timeout). Each source with a counter is set exactly when
                                       its counter rose, ``irq`` follows IRQ_STATUS, and the link bits
                                       stay clear. Then b is reset alone: a shows link lost and link
                                       up, b shows link up only, and b's ``irq`` stays low.
test_top_regs[irq_det_late]            Die a the time master, TIME_OFFSET 0 on both dies once locked,
                                       L committed at 32 and messages from a at every chance, then
                                       three bursts of damaged words from a. ``irq`` of b rises two
                                       cycles after the first late release of each burst. b's
                                       STAT_DET_LATE equals the ``m_det_late`` flags seen and is above
                                       0, bit 5 and ``irq`` on b only, STAT_DET_SLACK below 32 on b
                                       and 0xFFFF on a. STAT_CLEAR zeroes STAT_DET_LATE and leaves the
                                       slack.
test_top_regs[irq_no_progress]         Retrain limit 0 on a, saturated stream traffic from a, then a
                                       software retrain on a. The link is taken down: bit 9, link lost
                                       and link up on a, no bit 9 on b, STAT_LINK_FAIL 1 and
                                       STAT_RETRAIN_DROP 1 on a with no retrain. Bit 9 is cleared only
                                       with byte 1 strobed.
test_top_regs[irq_clear_race]          Twelve remote reads from a, each while a clears IRQ_STATUS bit
                                       7 every other cycle, the start shifted by one cycle every other
                                       time. ``irq`` must pulse exactly once, two cycles long when the
                                       event fell in a clear's access phase and one cycle otherwise.
                                       Both cases must occur.
test_top_regs[counters_clear]          On an idle link every counter stays 0 after STAT_CLEAR. Ten
                                       64-byte writes from a give STAT_PAYLOAD 50 on a and 0 on b,
                                       four 256-byte reads give 4 on a and 64 on b, and 25 stream
                                       messages give 100 on a. A write to a counter is ignored. A
                                       STAT_CLEAR with no byte strobed is logged.
test_top_regs[counter_clear_exact]     Stream traffic from a in bursts, no PHY ready gaps, and 150
                                       rounds of STAT_CLEAR and a read of STAT_FLITS. One fixed lag
                                       from a flit's first beat at the PHY to its count must explain
                                       every read, so a clear keeps the events of its own cycle and a
                                       read returns every event before its access phase.
test_top_regs[remote_window]           Remote writes and reads of b's registers from a: flags, IRQ
                                       bit 7 on a alone, REMOTE_RDATA kept on every error and on a
                                       write. The far die gets an error for an unmapped word, an
                                       unaligned address, its own window and DET_L below 32, and a
                                       far write to a RO register is ignored without one. A far W1C
                                       and a far commit act as with all strobes, and a far read of
                                       TIME_NOW_LO replaces the stored high half. With the sideband
                                       cut while busy: ``PSLVERR`` on REMOTE_ADDR and REMOTE_WDATA
                                       writes (also with no strobe) and on go, none on a write without
                                       go, then the resent write lands. The next go clears done.
test_top_regs[status_and_reset]        Training with a reversed direction, a dead lane and a noisy
                                       lane: STATUS, TX_MAP, RX_MAP and LANE_ERR exactly. Reads of
                                       command registers and IRQ_STATUS have no side effect, and
                                       CTRL[1] without its byte starts nothing. Every RW field of b
                                       is moved from its reset value, with a commit, a pending timer,
                                       a stored time half and a remote access open, and b is reset
                                       alone. From the first cycle after reset every register reads
                                       its reset value, and the open access never ends.
test_top_regs[far_apb_order]           A far-die write or read of b's SCRATCH against a b APB write
                                       or read, with the APB access phase swept over 17 cycles around
                                       the end of the request frame on ``sb_tx``. For write and
                                       write, read and write, and write and read, the far access must
                                       come after the APB access up to one boundary, the same for the
                                       three kinds.
test_top_regs[timer_step_and_port]     Die a the time master with b in reset. A step forward over a
                                       pending target fires the timer 5 cycles after the step's
                                       access phase, and a step back never fires it again. A
                                       timing-port arm of a past target fires 4 cycles after its
                                       transfer, and one cycle later when a register pulse comes in
                                       the cycle after the transfer.
test_top_regs[time_snapshot_carry]     Die a the time master, its time set 40 cycles short of a carry
                                       into the high half. TIME_NOW_LO read 2 and 1 cycles before the
                                       carry, in its cycle and one after, each followed by
                                       TIME_NOW_HI, gives exactly the time of the low read's cycle.
test_top_regs_timer_races              Die a the time master with b in reset, so its visible time is
                                       known to the cycle. Timer 4 is armed for cycle X and fires in
                                       X+2, and a cancel, an arm to a far target, or a timing-port arm
                                       acts in X+1, X+2 or X+3. One in X+1 must stop the firing, and
                                       one in X+2 or X+3 must not.
=====================================  ===============================================================

The whole file takes about a minute with two workers, and no case takes more
than 30 s. The twelve cases of ``test_top_regs`` pass, and the first ten were
also run with ``ABD_TB_SEED`` 1 and 2. ``test_top_regs_timer_races`` was
first written to the old sentence of the time unit specification, which let
an arm or cancel in the firing cycle itself win, and failed, because the
design decides the firing a cycle earlier, as the time unit's own unit test
models it. The sentence now gives the decision cycle, and the case checks
that. The register table and the time specification were also corrected or
completed where these cases found them silent: the DET_L reset value
(``00006060``), a STAT_CLEAR with no byte strobed (it clears), REMOTE_CTRL
bit 1 (reads 0), go without its byte strobed (no busy error), and TIME_INC
(not 0, a new value shows four cycles after ``cfg_time_inc`` changes).
TIME_INC 0 stops the simulation in the time
checker, so the walk writes 0x100 in its place. Counter saturation at
0xFFFFFFFF is out of reach at the top level. The response-error source
(bit 8) is raised only by ``test_top_rsp_malformed``, which needs a force
inside the far die.

Running
-------

``cd dv && python -m pytest -n 8 top`` runs the top-level tests. Tests that
build the same top from the same sources and options share one model under
``build/models``, and ``build/top_tb`` points at it. The first test to start
builds it under a lock, and the others wait for it. ``ABD_TB_NO_CHECKERS=1`` builds ``build/top_tb_nochk`` without
the bound checkers, which helps to tell a checker failure from a scoreboard
failure. ``ABD_TB_SEED=n`` moves every seed of a test away from its fixed
default. Each test module leaves its results in
``build/top_tb/results_<module>.xml``.

The marks of ``test_lanes_efficiency[axi_256]``, ``test_top_det_handover_8``
and the packer unit cases ``eight_lanes_late_slots``,
``three_runs_every_flit`` and ``credit_return_reaches_closing_decision``
accept only ``FigureShortfall`` (``dv/lib/abd_tb_figure.py``), which the
comparison of the named figure raises once every functional check of the test
has passed, so a lost response, a hang or a credit underflow fails these tests
as it fails any other. The marks are strict, and a test that meets its figure
fails as an unexpected pass (in a packer unit case cocotb reports it as passed
where an error was expected).

Under pytest-xdist the tests are handed out longest first, so that the run
ends near the time of its longest test. ``dv/conftest.py`` sorts them by a
small table of expected wall times (a test not listed counts as one minute)
and sets ``--maxschedchunk 1``, which makes the load scheduler give every
worker two tests at the start and one more whenever a test ends. The first
two tests of each worker are one of the ``n`` longest and one of the next
``n`` in reverse order, ``n`` being the number of workers, so that no worker
starts with two long ones. A test whose run time moves by more than a minute
should have its row in the table changed.

Coverage
--------

``make test`` builds every unit and top-level testbench with Verilator line,
branch and cover-property counters (``--coverage-line --coverage-user``), and
each simulator run writes its own data file to ``build/coverage/data``. The
runner records every run in ``build/coverage/runs`` before it starts, so a run
that dies before writing its data is noticed. ``make coverage`` runs
``make test`` first when ``build/coverage/complete`` is missing, then
``dv/coverage/check_coverage.py`` merges the data with ``verilator_coverage``
into ``build/coverage/merged.dat`` (and ``merged.info`` for lcov viewers) and
writes the report per RTL file to ``build/coverage/report.txt``.

The files counted are those of ``rtl/abd.f``. A line is covered when any
point on it has counted. Verilator places a branch point on every arm of an
``if``, a ``case`` and a ``?:``, and each arm counts on its own. Both totals
must reach 90%. Every exclusion is a line of ``dv/coverage/exclusions.txt``
with its reason:

==============================  ==============================================
Excluded                        Reason
==============================  ==============================================
``rtl/checkers/``               bound checkers, simulation only
``rtl/common/abd_ram_1r1w.v``   RAM simulation model, a fakeram macro in ASAP7
``rtl/common/abd_ram_sp.v``     RAM simulation model, a fakeram macro in ASAP7
``rtl/abd_top.v``               instances and wiring only, no points
``rtl/link/abd_link.v``         instances and wiring only, no points
==============================  ==============================================

The test plan's cover points are listed by name in
``dv/coverage/cover_points.txt``. A testbench logs a point with
``abd_tb_cover.cover(name)``, and every key of the reference model's coverage
counter is logged as it first counts (for example ``axi_size_8_burst_wrap``).
Only simulator runs under ``make test`` log, into ``build/coverage/points``.
The target fails on a missing or unreadable data file, a shipped file that no
test reached, a total below 90%, or a listed cover point that no test logged,
and it lists what failed. The SVA cover properties of the checkers are counted
and the ones never hit are listed.

Results of the ``make test`` run in ``.ci/run`` on a fresh clone (243 passed,
3 expected failures, 222 data files, 16 minutes on 8 cores next to three
layout runs):

================  ===============  ===============
Unit folder       Lines            Branches
================  ===============  ===============
``rtl/axi``       100.0%           99.5%
``rtl/common``    100.0%           100.0%
``rtl/flit``      94.5%            99.5%
``rtl/lane``      100.0%           96.0%
``rtl/link``      99.4%            94.4%
``rtl/regs``      100.0%           98.8%
``rtl/stream``    100.0%           99.6%
``rtl/time``      98.5%            95.1%
Total             98.2% (4,404 of  97.6% (6,697 of
                  4,483)           6,860)
================  ===============  ===============

The top files of the packer and of the split AXI parts hold only instances
and wiring, so Verilator places no point in them, and they are excluded with
that reason like ``abd_top.v``.

All 63 test plan cover points were hit. 56 of the 59 SVA cover property
instances were hit; the three never hit are listed in the README known issues,
and the target reports them without failing. The branch count of
``rtl/lane`` grew from 438 to 2,082 points when the lane units were split
into per-lane modules, because Verilator counts branches per instance.

Status
------

Every top-level test passed on the tree with the one-run packer except the
efficiency cases. With the two-run packer of this tree only the efficiency
cases below have been run. ``mixed`` and the one-way cases pass, and
``axi_256`` is kept as an expected failure with its figures (README known
issues).

With the unfitted-flit check and the shared APB driver, every test file under
``dv/top`` was run once with ``python -m pytest -n 2 top`` on the shared
machine, in 19 minutes. 176 tests passed and 7 were expected failures: the
three listed in the README and the four die reset cases of
``test_top_window_link_lost``. ``test_top_retrain_limit[software_retrain_b]``
failed in that run on a flit cut at link loss, and it is now an expected
failure as well. Its file was then run again alone (5 passed, 1 expected
failure). In all five cases the die that loses the link without a reset of
its own puts a zero word on its lanes in place of a second beat, at frame
words 201, 255, 135, 253 and 47 (README known issues).
After main's AXI master and slave splits were merged, the same run of every
file under ``dv/top`` gave 176 passed and 8 expected failures, in 24 minutes,
and the five cases above failed on the same frame words.
The lane transmitter now holds ``OFF`` until the end of a flit slot that
carries a flit (Lanes and deskew, Transmitter), and the five cases pass and
are no longer marked. They were run alone after that change, together with
``test_lanes_repair``, ``test_lanes_degrade`` and ``test_lanes_retrain``. The
lane unit test ``lane_off_between_beats`` fails on the earlier transmitter.
It also resets the lane units while zero words raise marker errors, which
showed ``ev_marker_err`` high in reset. The deskew unit now gates it with
``rst_n``.

An earlier run, in which every access used the caller-driven timing of
``access``, failed ``test_top_cover_states[second_nak]``: b sent one nak for
the flit lost twice and a replayed once on a timeout. That case depends on
the cycle of its register reads, so ``read`` and ``write`` keep the timing of
the former master, and with it the case passes.

=====================================  ==================  ==============================
Test                                   Target              Measured
=====================================  ==================  ==============================
test_lanes_efficiency[mixed]           88% of raw          90.6% (a to b), 90.6% (b to a)
test_lanes_efficiency[axi_256]         88% of raw          82.6% (a to b), 84.4% (b to a)
test_lanes_efficiency[writes_one_way]  53.1% of raw,       53.1% (a to b)
                                       within one point
test_lanes_efficiency[reads_one_way]   50.0% of raw,       50.0% (b to a)
                                       within one point
=====================================  ==================  ==============================

``test_top_read_bandwidth`` reaches 21.33 GB/s (64.0 bytes a cycle) and
``test_top_write_bandwidth`` 21.33 GB/s (63.99 bytes a cycle) over a
steady-state window of 51,275 cycles. Each stream class alone moves 1.000
message a cycle and ``test_top_stream_all`` 0.456 messages a cycle a class.

``test_top_axi_corners`` first passed 21 of its 23 cases. In
``aw_without_data_refused`` each die took nine AWs with no W data where the
slave-side bridge specification allowed eight, and in ``w_ready_after_aw`` W
ready was low in the cycle after the AW handshake. Both come from the job
queue that every AW passes before its W beats are taken (one job receiving W
and eight queued), which the specification did not describe. The
specification now gives both, and the two cases check them. All 23 cases take 3 to 5 minutes with two workers. A case takes
4 to 74 s on the shared machine, and up to 130 s while other jobs hold
most of the memory. Twelve cases that depend on their seed also
passed with ``ABD_TB_SEED`` set to 1 to 12 (``errors_mid_burst`` with seeds 1
and 2 once its count of EXOKAY responses included B). Host W stalls were
added later, and with them ``stalls_both_ends``, ``retrain_under_stalls``
and ``refused_rules`` passed with seeds 1 to 4. The two die reset cases
passed with seeds 1 to 8.

The four far-side fault tests (five cases) pass. They were written before
the fixes they check, and on the tree before them three of them failed as
the table gives.

=========================================  ==================================================
Test                                       First failure before the fix
=========================================  ==================================================
test_top_rsp_malformed[rsp_follow_short]   STAT_RSP_ERR and IRQ_STATUS bit 8 were right,
                                           but a read of a taken after the bad descriptor
                                           reached b's memory
test_top_rsp_malformed[rsp_follow_long]    a 39-beat read of a ended OKAY, and its beat 32
                                           carried data that b's memory did not hold
test_top_retrain_outside_active            STAT_RETRAIN_DROP stayed 0 on both dies, while
                                           STAT_RETRAIN rose by one per requested retrain
test_top_lone_second_beat                  a 30-beat write from a landed at b with wrong
                                           data, so b took a flit made of the beats of two
                                           flits
=========================================  ==================================================

With the link taken down on a response error, ``test_top_rsp_malformed``
also checks that both dies lose the link and train again, that both raise the
link-lost and link-up interrupts and that the new link answers traffic both
ways normally. ``test_top_remote_clear_across_sbinit`` passes with and
without the session rule. In its run a's fourth send of the request started
84 cycles before b entered SBINIT, b cleared its counters once, and the
access ended with done and err 310 cycles after b's SBINIT.

The flit monitor and the statistics registers agree on the payload to within
30 slots in 134,000. ``test_top_stream_all`` passes: 3,000 messages a class in
each direction arrive once and in order.
``doc/verification_link.rst`` lists the lane, training and repair tests.
``doc/verification_formal.rst`` describes the formal proofs (``make formal``)
and the bound checkers that carry their properties into simulation.

The testbench found one fault of its own: the far memory dropped W beats
that arrived before their AW, which AXI allows. It now holds WREADY until the
AW has arrived, and the ``ABD_SOAK=1`` run of ``test_top_axi_random`` passes.
The soak versions of ``test_top_axi_narrow``, ``test_top_crc_rate``,
``test_top_clocks_ppm`` and ``test_top_axi_ram`` pass too. Soak runs are not
part of ``make test``.

The deterministic class, time sync and event timers are covered by the
tests of ``doc/verification_det.rst``, and link loss during stream and
deterministic traffic by ``test_top_reset_classes``. Not covered yet: 8-lane
frames in the flit monitor.
