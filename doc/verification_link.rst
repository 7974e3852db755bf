Link-level verification
=======================

These tests check the link layer of two complete adapters from the outside.
They use the two-adapter testbench and reference model of the document
Top-level verification, and they watch only the ports of
``abd_top``: the lanes, the two sideband lines, APB and AXI. Every test runs
AXI traffic from both hosts against the reference model wherever the link is
up, so a training, repair or retrain step that loses, duplicates or reorders a
transaction of one ID fails the scoreboard. Training results are read back from
the STATUS, TX_MAP and RX_MAP registers and compared with the lane map rule of
Link training and sideband (section Training).

Expected lane maps
------------------

The channel kills a lane on the receive side of a direction, so a dead lane is
given in the receiver's numbering. The testbench computes the expected maps
from the dead lanes alone. The receiver takes the lowest-numbered good receive
lanes, 16 of them when at least 16 are good and 8 otherwise, and the far
transmitter's map holds the same lanes in its own numbering (receive lane
``l`` is transmit lane ``17 - l`` on a reversed link). For example, with
receive lanes 0, 10 and 17 dead on a reversed link, RX_MAP must read
``0x001FE`` and the far die's TX_MAP ``0x1FE00``, with both width bits set.

How the figures are taken
-------------------------

Training time is counted from the end of reset to the first round of STATUS
reads, one every 16 cycles, in which both dies report ACTIVE.

For a repair we enable only the retrain interrupt and take the rise of
``irq`` on the die whose receiver lost the lane. The failure was detected
three cycles before that rise (event, status bit, ``irq``). Traffic has
resumed in a direction at the first sequenced flit after the longest pause in
sequenced flits that starts within 3,000 cycles of detection. The flit monitor
finds these flits on the transmit lanes, so this figure exists at 16 lanes
only. The die that lost the lane stops at once, and the far die only when the
map request reaches it, which is why the pause and not the first flit is
used.

Marker errors are made by a hook on the transmit side of the channel. It flips
one random bit of one mapped lane in every fourth marker, so no lane ever sees
two bad markers in a row, and records each hit.

Sideband faults hold one sideband direction at its idle level. A lost message
is cut from the cycle after its start bit appears to past its stop bit, and a corrupted one has 24 of
its data bits forced high. A corrupted frame only counts as damaged when the
line was low at least once under the cut, and the receiving die must then
count it in STAT_SB_ERR.

Payload efficiency is counted by the flit monitor on each transmitter over
20,000 cycles after 4,000 cycles of warm-up, as payload slots times 16 bytes
over 128 raw bytes a cycle, and STAT_PAYLOAD and STAT_FLITS must agree with it
as the document Top-level verification (section Rate tests) requires. The
monitor also files every cycle of the window by what the lanes carried: a new
sequenced flit, a replayed one, a time flit, a marker word, a null flit or
filler, or nothing because the PHY was not ready. A flit time is two cycles
and a marker word one.

Slot 14 is counted from the headers of the new sequenced flits of the window.
A reserved flit is one whose sequence number is a multiple of four, and its
reserved slot went out empty when its ``det`` bit is 0. Each such slot costs
16 bytes of raw, so 1,000 of them in 20,000 cycles cost 0.625 points. We also
count the deterministic messages that went into reserved flits and into other
flits.

A reserved slot may only go out empty when no deterministic message waits in
the packer, because a waiting message takes slot 14 of the oldest flit not yet
handed over that has it free (Flit packing and credits, section Slot 14). The
testbench records every cycle in which ``dt_valid`` and ``pk_dt_ready`` are
both high. Messages are carried in the order they were accepted, so a reserved
flit that went out empty breaks the rule when more messages were accepted
before its hand-over cycle than the flits up to it carry. Any such flit fails
the test. So that the count cannot slip, the messages accepted over the whole
run must also equal the sequenced flits with ``det`` set.

For every empty flit time (null flit or filler) we look inside ``abd_top`` at
the packer's source ports and the credit unit in the two cycles in which its
flit would have been handed over. That is the PHY cycle less the hand-over
delay of the last new sequenced flit before it, which the testbench matches by
sequence number with ``pk_flit_valid`` and ``rp_flit_ready`` (3 or 4 cycles
in the runs below). A source waits with credit when it offers a slot
(``as_aw_valid``, ``as_ar_valid``, ``as_w_count``, ``am_rsp_count``,
``st_tx_count`` or ``dt_valid``) and its class has at least one unit in
``cr_avail``. Each empty flit time is then put down to the first of these
that holds in both cycles:

#. ``rp_full`` was high, so the replay buffer held the flit back.
#. A source waited with credit. This is a case for the packer.
#. A source offered slots but its class had no credit.
#. No source offered a slot at its port. Slots may still have sat in the
   packer's input buffers, which the ports do not show.

For each new sequenced flit whose run map leaves slots idle we also check
whether a source waited with credit in the three cycles up to its hand-over.
The flit was planned before that, so such a flit only points at a possible
case for the packer.

That check sees the port offers only, so we also follow each flit to its
closing decision. At 16 lanes a flit closes at the decision in the cycle the
flit ahead of it is handed over, and that decision sees the slots taken up to
the cycle before (Flit packing and credits, section Arbitration). The
testbench counts the slots taken from each source (``pk_aw_ready``,
``pk_ar_ready``, ``pk_w_take``, ``pk_rsp_take``) and the slots placed in each
flit (``pk_cr_use`` at its hand-over), so the slots still buffered at the
closing decision are the slots taken less those placed up to and including
the flit. The usable credit is ``cr_avail`` of the cycle before less the
flits not yet shown in it, as the section Credits gives it. The idle slots of
each flit, control padding included, are then put down to the first of these
that applies to some buffered source:

#. A run of it was allowed and not placed. This is a case for the packer.
#. It could only have been a third run, and its slots or its credit could not
   fill the flit.
#. It is source 0 and the flit already has a control run.
#. The flit already has three runs.
#. It is the source of the flit's last run, so it could only have grown that
   run.
#. Its class had no credit left after the planned flits.

A flit with nothing buffered at its closing decision is put down to slots
taken in that decision's own cycle, one cycle too late, or to no slot at all.
The test also reports the descriptor and strobe slots of the window and, per
cycle, the state of each host's W port and each far memory's R port. Every
row goes to ``build/rate/flits_<case>_<die>.txt``. Stream and deterministic
slots are not followed, and the judgement holds at 16 lanes only.

The credit loop of the data and response classes is the time from the use of
a unit to the return that gives the same buffer space back, that is the
return that brings the count of returned units to the count of used units
plus the units of the far buffer (320 data, 448 response). The far die's
``rcv_used`` shows how full that buffer was.

Payload ceiling
---------------

Even with every source saturated, not every cycle of the lanes can carry
payload. At 16 lanes with the reset value of MARKER_PERIOD (256 words), a
frame is one marker word and 256 data words, that is 128 flit times in 257
cycles. Each die sends a time flit every SYNC_INTERVAL cycles (256 at reset),
which takes 1.004 flit times a frame and leaves 126.996 for sequenced flits. A
sequenced flit has 15 slots, less slot 14 in every fourth flit unless a
deterministic message takes it. Raw is 8 slot widths (128 bytes) a cycle, or
2,056 a frame. The pages Lanes and deskew (section Frames), Time unit,
Registers and Flit format (section Header) give these rules.

=======================================  ==============================  ============
Traffic                                  Slots a frame                   Raw share
=======================================  ==============================  ============
deterministic message in every flit      126.996 x 15 = 1,904.9          92.65%
no deterministic traffic                 126.996 x 14.75 = 1,873.2       91.11%
=======================================  ==============================  ============

Descriptor and strobe slots take room without being payload. In the
``axi_256`` case each direction carries, for each write and each read of the
near host and each read and write of the far host, one AW, ``n`` W data
slots, one AR, ``n`` R data slots, a share of an R descriptor and a share of a
B descriptor. A burst of four 64-byte beats from byte address ``A`` has
``T = 256 - (A mod 64)`` packed bytes and ``n = ceil(T/16)`` data slots, which
is 13 to 16, or 14.5 on average at random alignment. So 31 payload
slots go with the descriptors of one read and one write. The flit format
allows 12 entries in an R descriptor (three bursts of four beats) and 15 in a
B descriptor, so at best the descriptors cost 1/3 + 1/15 = 0.4 slots, and the
ceiling is 91.11% x 31 / 31.4 = 89.95%. That is above 88%, so ``axi_256``
keeps the 88% target of the requirements.

The margin is small in practice. The AXI master side seals an R descriptor
once 16 data slots follow it (AXI master side, section Responses), which is
about 14.5/16 = 0.91 descriptors a read. Even with 15 entries in every B
descriptor that gives 91.11% x 31 / 31.97 = 88.3%, so the case passes only
when nearly every flit time carries a nearly full flit.

One host alone cannot fill a direction, because its AXI port moves one
64-byte beat a cycle (512-bit data, AXI slave side, section Measured
performance), which is 4 of the 8 raw slots. The one-way cases are therefore
checked against the port ceiling and not against 88%. An aligned 256-byte
burst has ``T = 256`` packed bytes and 16 data slots (Flit format, section
Packed bursts), and takes 4 cycles at the port. Writes from one host carry 16
W data slots and one AW control slot per burst and no strobe slot, because
every strobe is set. That is 17 payload slots in 4 cycles, 4.25 of 8 slots or
53.1% of raw. Reads from one host come back as the 16 R data slots of each
burst from the far master port in the same 4 cycles, 4 of 8 slots or 50.0%.
The R descriptor is not payload, and the AR travels the other way. A one-way
case passes when its loaded direction is within one point of its ceiling,
which shows that one credit class alone keeps its port rate over the credit
loop. The data class needs 4 units a cycle and the response class 4.25 (16 R
data slots and a descriptor a read), so their 320 and 448 units cover a
credit loop of 80 and 105 cycles.

Tests
-----

All tests are in ``dv/top/test_top_lanes.py``, with their cocotb modules in
``dv/top/tb_lanes_*.py``. Each runs from Verilator's random initial state with
fixed seeds, every bound checker and a cycle watchdog. Lane skew is random, up
to two words on every lane of both directions, except where noted.

+-----------------------------+-------------------------------------------------------------+
| Test                        | Stimulus and checks                                         |
+=============================+=============================================================+
| test_lanes_train            | Training with a shared clock and a to b reversed, and with  |
|                             | 100 ppm clocks and b to a reversed. Maps, widths and        |
|                             | reversal bits of both directions, then 250 requests each    |
|                             | way under backpressure, no retrain.                         |
+-----------------------------+-------------------------------------------------------------+
| test_lanes_dead             | Training with 1, 2 or 3 dead lanes (stuck at 0, stuck at 1  |
|                             | or random data, at random positions), in one direction or   |
|                             | both, with and without reversal. 16 lanes for one or two,   |
|                             | 8 for three, maps as above, then 150 requests each way.     |
+-----------------------------+-------------------------------------------------------------+
| test_lanes_sideband         | No fault, a lost SBINIT request from a, a lost test request |
|                             | from b, a corrupted SBINIT reply from a, and a corrupted    |
|                             | SBINIT request from b with a lost map reply from a.         |
|                             | Training completes with no training failure, a corrupted    |
|                             | frame is counted in STAT_SB_ERR, then 60 requests each way. |
+-----------------------------+-------------------------------------------------------------+
| test_lanes_repair           | Under load, a mapped lane fails in ACTIVE, once in each     |
|                             | direction or twice in one direction, 3,000 cycles apart.    |
|                             | STAT_REPAIR rises on the receiver, maps move to the spare,  |
|                             | traffic resumes both ways within 2,000 cycles of detection, |
|                             | nothing is lost.                                            |
+-----------------------------+-------------------------------------------------------------+
| test_lanes_degrade          | Three mapped lanes of a to b fail one after another under   |
|                             | load. Two repairs, then 8 lanes a to b and 16 b to a,       |
|                             | nothing is lost.                                            |
+-----------------------------+-------------------------------------------------------------+
| test_lanes_marker_errors    | 64 bad markers each way, about one per 1,000 cycles, under  |
|                             | load for about 70,000 cycles. STAT_MARKER_ERR counts every  |
|                             | one, no retrain or repair, at most one replay per bad       |
|                             | marker, maps and STATUS unchanged.                          |
+-----------------------------+-------------------------------------------------------------+
| test_lanes_retrain          | Five software retrains through CTRL under load, from a,     |
|                             | from b and from both dies in the same cycle. STAT_RETRAIN   |
|                             | rises by five on both dies, no repair, maps unchanged,      |
|                             | nothing is lost.                                            |
+-----------------------------+-------------------------------------------------------------+
| test_lanes_efficiency       | Four cases, each with a far memory answering in 2 to 10     |
|                             | cycles and no errors. ``mixed``: AXI reads and writes of    |
|                             | random legal sizes and burst types from both hosts, all     |
|                             | four stream classes and deterministic messages at full rate |
|                             | both ways, die a the time master. ``axi_256``: reads and    |
|                             | writes of four 64-byte beats from a random byte address     |
|                             | (193 to 256 bytes each), half and half on 16 IDs, from both |
|                             | hosts. ``writes_one_way`` and ``reads_one_way``: aligned    |
|                             | 256-byte writes or reads from host a alone. ``mixed`` and   |
|                             | ``axi_256`` need payload of at least 88% of raw each way.   |
|                             | The one-way cases need the loaded direction (b to a for the |
|                             | reads) within one point of the port ceiling, 53.1% for      |
|                             | writes and 50.0% for reads. Every case reports the reserved |
|                             | slots sent empty and fails on one sent empty while a        |
|                             | deterministic message waited.                               |
+-----------------------------+-------------------------------------------------------------+

Results
-------

The figures in the first table come from one run of ``python3 -m pytest -n 2
top/test_top_lanes.py -k "not efficiency"`` in ``dv``, in which all 18 tests
passed. The two training rows come from a later run of ``-k "train or
sideband"`` with the sideband break after reset, which made every training
294 cycles longer, and the efficiency figures come from the runs named with
them.

+---------------------------------------+----------------------------------+--------------------------+
| Quantity                              | Result                           | Measured by              |
+=======================================+==================================+==========================+
| Training, reset to both dies ACTIVE   | 3,723 cycles                     | test_lanes_train         |
+---------------------------------------+----------------------------------+--------------------------+
| Training with one lost or corrupted   | 4,542 to 5,256 cycles            | test_lanes_sideband      |
| sideband message                      |                                  |                          |
+---------------------------------------+----------------------------------+--------------------------+
| Lane failure to detection             | 552 to 681 cycles                | test_lanes_repair        |
+---------------------------------------+----------------------------------+--------------------------+
| Detection to both dies ACTIVE         | 1,221 to 1,234 cycles            | test_lanes_repair,       |
|                                       |                                  | test_lanes_degrade       |
+---------------------------------------+----------------------------------+--------------------------+
| Detection to traffic resumed          | 1,232 to 1,519 cycles (limit     | test_lanes_repair        |
|                                       | 2,000)                           |                          |
+---------------------------------------+----------------------------------+--------------------------+
| Software retrain, CTRL write to both  | 1,231 to 1,258 cycles            | test_lanes_retrain       |
| dies ACTIVE                           |                                  |                          |
+---------------------------------------+----------------------------------+--------------------------+
| Bad markers counted, retrains,        | 64 of 64 each way, none, none    | test_lanes_marker_errors |
| replays                               |                                  |                          |
+---------------------------------------+----------------------------------+--------------------------+

Every sideband fault only delayed training, and no run counted a training
failure. A lost SBINIT request cost 819 cycles, and a lost test request 1,533.
Losing an SBINIT reply that echoes ``heard`` = 0 cost nothing, as expected,
because such a reply answers no request.

Payload efficiency
~~~~~~~~~~~~~~~~~~

These figures come from one run of ``python3 -m pytest
top/test_top_lanes.py -k test_lanes_efficiency`` in ``dv``, built without
coverage counters, which change the run time and nothing else. The packer of this tree
places up to two runs a decision (Flit packing and credits, section
Arbitration). ``mixed`` and both one-way cases passed, and ``axi_256`` missed
88% and is kept as an expected failure. The shares are of the sending die's
cycles in the window of 20,006 cycles, and no cycle of any case was lost to a
PHY stall or a replay. The last column gives the reserved slots sent empty out
of the reserved flits of the window. The four cases took 3 minutes one after another with the model
already built, and the first case after an RTL change waits 5 to 8 minutes
more for the Verilator build.

==================  =========  =======  =========  =====  ======  =====  ============  ===============
Case                Direction  Payload  Sequenced  Time   Marker  Empty  Slots a flit  Reserved empty
==================  =========  =======  =========  =====  ======  =====  ============  ===============
``mixed``           a to b     90.6%    98.8%      0.8%   0.4%    0.0%   14.67         3 of 2,470
``mixed``           b to a     90.6%    98.8%      0.8%   0.4%    0.0%   14.67         0 of 2,471
``axi_256``         a to b     82.6%    98.8%      0.8%   0.4%    0.0%   13.38         2,470 of 2,470
``axi_256``         b to a     84.4%    98.7%      0.8%   0.4%    0.1%   13.68         2,469 of 2,469
``writes_one_way``  a to b     53.1%    98.8%      0.8%   0.4%    0.0%   8.60          2,471 of 2,471
``reads_one_way``   b to a     50.0%    98.8%      0.8%   0.4%    0.0%   8.10          2,471 of 2,471
==================  =========  =======  =========  =====  ======  =====  ============  ===============

STAT_PAYLOAD and STAT_FLITS agreed with the monitor in every case, within 37
slots and 2 flits. A flit left in nearly every flit time. ``mixed`` had no
empty flit time, and ``axi_256`` had 4 a to b and 7 b to a, all of them while
the response source waited with credit. What ``axi_256`` loses is idle run
slots in the flits that did leave: 7,987 slots in 1,099 flits a to b (5.0
points of raw) and 5,045 in 741 flits b to a (3.2 points). Of those flits,
613 and 349 were handed over while the response source waited with credit. With the descriptors, which cost about 2.8 points by the arithmetic
of the section Payload ceiling, that accounts for most of the gap to the
91.1% of full flits. In ``mixed`` the idle run slots were 164 in 24 flits a
to b and 171 in 21 flits b to a. Credit held back no flit in any case.

The figures from here to the end of the ``axi_256`` analysis come from the
tree before the response pool went from 320 to 448 units, and the last
paragraph gives what changed. Followed to their closing decisions, the idle
slots of ``axi_256`` fall as below, in points of raw. The descriptor rows come
from the same window.

======================================  ======  ======
Cause                                   a to b  b to a
======================================  ======  ======
run allowed and not placed              0.47    0.23
third run, source short of slots        1.00    0.62
third run, source short of credit       0.31    0.11
control run already in the flit         0.34    0.31
three runs already                      0.16    0.05
source of the last run                  0.22    0.07
no response credit after planned flits  1.54    0.69
slots taken one cycle late              1.43    1.16
nothing buffered                        0.28    0.26
idle slots in all                       5.74    3.50
R descriptors                           2.72    2.73
B descriptors                           0.63    0.62
======================================  ======  ======

The response source rarely found ``cr_avail`` at zero, but the flit ahead and
the flit being built often used what it showed. Its credit loop had a median
of 81 and 76 cycles, against 56 and 57 for the data class, while 320 units
cover 75 cycles at 4.25 slots a cycle. The difference is about the time R
data waited in the far staging buffer, which held 106 and 86 slots on average
while the far host took one beat a cycle. The far memories' R ports were held by the adapter
in 10.1% and 10.4% of the cycles. Host a's W port carried a beat in 79.2% of
the cycles and had no write queued in 9.4%, 7.3% of them with 64 reads
outstanding. The load generator keeps 140 requests in total, so waiting reads
then take every place in it (host b 84.2%, 6.5% and 5.1%).

In the window a to b carried 4,358 R descriptors for 4,493 reads (0.97 a
read, 14.95 data slots each) and 1,001 B descriptors for 4,209 writes (4.2
entries each), and b to a 4,369 for 4,481 and 985 for 3,961. With those rates
even full flits give at most 91.11% x 31 / (31 + 0.97 + 0.24) = 87.7%, which
is below 88%. Of the 88.3% that the section Payload ceiling allows, the
descriptors the master side sent cost 0.6 points.

Of the flits whose run was allowed and not placed, 85 of 92 a to b and 35 of
48 b to a would have been short of response credit had the return of the
cycle before been left out. No flit handed over two cycles after the one
ahead placed more response slots than that one-cycle-older credit allows.
Of such flits that left slots idle and response slots buffered while a return
had come in the cycle before, 134 a to b and 40 b to a stopped exactly where
the older credit ran out, and 26 and 17 short of both. So a returned unit
reaches a flit one cycle later than the sections Arbitration and Credits
together give. The ports cannot tell whether the credit is a cycle old or the
closing decision a cycle early with slots placed in the cycle they are taken.
The packer unit case ``credit_return_reaches_closing_decision`` (in
``test_packer_review``) shows the same on the packer alone and is kept as an
expected failure. With a flit every second cycle and the response class at
zero, units that ``cr_avail`` first shows in the cycle before a closing
decision were handed over after 5 cycles in 20 of 20 trials, where the rules
give 3, and units it first shows in a closing decision's cycle after 4 cycles
in 8 trials and 6 in 12, where the rules give 4.

The cause is a second register on ``cr_avail`` in the planner, which makes
the credit of a decision two cycles old, and the packing specification now
states that rule (section Credits, with the trial that removed it under
Known limits). With the response pool at 448 units the payload of
``axi_256`` is 82.6% and 84.4%, and the far staging buffer then holds about
200 slots on average, so the response loop grows to a median of 117 and 109
cycles.

In ``mixed`` the deterministic source sent a message about every 8 cycles each
way, close to one for each reserved flit. Of the 2,500 messages a to b in the
window, 2,467 went into reserved flits and 33 into other flits, and 3 of the
2,470 reserved slots went out empty. The figures b to a are 2,471, 30 and
none. No reserved slot went out empty while a message waited in the packer.
The other cases carry no deterministic messages, so every reserved slot went
out empty there, as the ceiling above assumes.

The one-way cases sit on the port ceiling of the section Payload ceiling.
``writes_one_way`` carried 85,025 payload slots a to b in 20,006 cycles, and
``reads_one_way`` 80,025 b to a, with a flit in every flit time and about 8.1
to 8.6 slots in each. The credit loops below show that the buffers were never
the limit.

=====================  =========  ==============================  ==================
Case                   Class      Credit loop                     Far buffer at most
=====================  =========  ==============================  ==================
``writes_one_way``     data       64 to 74 cycles, median 69      96 of 320
``reads_one_way``      response   46 to 54 cycles, median 51      31 of 448
``axi_256``, a to b    data       51 to 73 cycles, median 57      52 of 320
``axi_256``, a to b    response   45 to 133 cycles, median 117    291 of 448
``mixed``, a to b      data       244 to 531 cycles, median 299   240 of 320
``mixed``, a to b      response   45 to 110 cycles, median 53     25 of 448
=====================  =========  ==============================  ==================

In ``mixed`` the data loop is long, because a W data unit stays in the far W
buffer until its whole burst has arrived and its beats have gone out on the
far AXI port (AXI master side, section Write beats). We have not traced why
that takes about 300 cycles. The buffer never came within 8 units of full.

The packer before this one placed one run a decision. On it the same runs
gave ``mixed`` 83.3% and 83.5% and ``axi_256`` 77.6% and 80.4%, with 6.0 to
7.4% of the cycles in empty flit times while sources waited with credit. In
``mixed`` 840 of the 2,304 reserved slots a to b and 854 of 2,309 b to a went
out empty, none while a message waited, because a message that found no flit
with slot 14 free took the flit being built and the reserved flit behind it
then left before the next message came. The one-way cases gave the same
figures on both packers.

Bounded waits and far repairs
-----------------------------

These tests check two rules that keep the link from waiting for ever or
dropping a repair. A sender whose acks are all lost must still replay, because
``REPLAY_TIMEOUT`` values below 128 act as 128 (Registers, section
Configuration outputs), and so it goes through the rounds of replays and
retrains that end in a link loss (Replay and receive check, section Acting on
acks and naks). By the same section a timeout lowered below the running count
expires at once. A map request from the far die that changes our transmit map
is a far lane failure and must repair even while our ``rp_no_progress`` is
high, and one that keeps the map must take the link down at that level (Link
training and sideband, section Link loss, far reset and failure). The tests
are in ``dv/top/test_top_link_rules.py`` with their cocotb module
``dv/top/tb_link_rules.py``. They run the load of ``test_top_retrain_limit``
(AXI from both hosts on IDs 0 to 7 and all four stream classes both ways,
backpressure on every port) and take its rules for what a link loss may do to
that traffic. Every run has a cycle watchdog.

To lose acks without losing flits, the flit monitor of one transmitter holds
the ack fields. It keeps the ack, nak and nak id of the first flit it decodes
after the fault starts and writes them into every later flit of any kind,
with the CRC of the first half computed again. The far sender then never sees
its oldest flit acknowledged and never sees a new nak, while our receiver
still gets every flit whole, so only one sender stalls. A second monitor on
the stalled die's own lanes notes each rewind of the sequence numbers, which
is where a replay reaches the lanes. Both monitors follow 16-lane frames only.
``test_selfcheck_ack_hold`` checks the hold on encoded frames in Python.

==============================  ==============================================================
Test                            Stimulus and checks
==============================  ==============================================================
``acks_lost_a``,                ``REPLAY_TIMEOUT`` is written 0 on both dies under load and
``acks_lost_b``                 must read back 0, and 2,000 cycles of load must then give no
                                replay timeout. Every ack toward the named die is then held.
                                With the floor of 128 and the other fields at reset (replay
                                limit 8, retrain limit 3) that die must read STAT_REPLAY,
                                STAT_TIMEOUT and STAT_RETRAIN as 9, 9, 1 in its first
                                retrain, 18, 17, 2 in the second and 27, 25, 3 in the third,
                                and 36, 33, 3 with STAT_LINK_FAIL 1 once its link is down,
                                with no CRC error, nak, training failure or refused retrain.
                                The loss must come within 28,800 cycles of the hold, that is
                                4,224 cycles of rounds and three retrains that each end
                                within their timeout of 2,048 bit times. The far die counts
                                3 retrains, or 4 with one training failure when its deskew
                                fails the lanes before the SBINIT request arrives, and no
                                link failure. It may count replay timeouts, because it stays
                                ACTIVE without acks until each map request reaches it.
                                IRQ_STATUS must have bits 0, 1, 3, 4 and 9 on the stalled die
                                and bits 0, 1 and 3 but not 9 on the other. On the lanes each
                                round shows 8 replays. The ninth, which asks for the retrain,
                                never gets a beat out, because the link stops in the next
                                cycle. Replays are 128 cycles apart within 5 cycles, except
                                that the first gap after a retrain can be up to 17 cycles
                                shorter, because the return replay waits for the end of an
                                ``ALIGN`` frame. Every request outstanding across the loss
                                must end, then the new link is held to the models.
``timeout_lowered_a``           ``REPLAY_TIMEOUT`` is 4,000 on a when every ack toward a is
                                held. No replay may reach the lanes in the next 600 cycles.
                                Then 10 is written, which drives the floor of 128 that the
                                timer has already passed, so it must expire at once. Within
                                64 cycles of the write exactly one timeout must be counted
                                and one replay seen on the lanes, no later than 12 cycles
                                after the write. The acks are then released, and 2,000
                                cycles later neither die may have counted a retrain or a
                                link failure, with the models allowing no flush.
``far_repair_b``,               Replay timeout 160 and replay limit 255, so the replay unit
``far_repair_a``                asks for no retrain during the test, and LANE_FAIL_LIMIT 1
                                on the far die. One lane of the named die's transmitter is
                                damaged in the second beat of every sequenced flit, as in
                                ``test_top_retrain_limit``, and three software retrains on
                                that die with flits outstanding raise its level. Receive
                                lane 9 of the far die is then held at 0. Both dies must
                                return to ACTIVE with the link up throughout (STATUS of both
                                read about every 20 cycles), the far RX_MAP and our TX_MAP
                                must read ``0x1FDFF``, STAT_REPAIR must rise on the far die
                                alone, STAT_RETRAIN by one on each die, and STAT_LINK_FAIL,
                                STAT_TRAIN_FAIL and STAT_RETRAIN_DROP must not move.
                                IRQ_STATUS must show bit 3 on both dies, bit 6 on the far die
                                alone, and neither bit 1 nor bit 9. The data fault is then
                                removed, and every request outstanding before the lane
                                failed must end OKAY, with the models allowing no flush and
                                no missing stream message. Three software retrains raise the
                                level again, and a software retrain on the far die, whose map
                                request repeats our transmit map, must take our link down:
                                STAT_LINK_FAIL 1 and IRQ_STATUS bit 9 here, no retrain
                                counted here, one retrain and no refusal on the far die.
                                Both faults are cleared, and the new link is held to the
                                models.
==============================  ==============================================================

The new link is held to the models for 6,000 cycles after a settling time of
500 cycles. On it no retrain, CRC error, link failure or training failure may
be counted, every AXI response and stream message is checked, at least 50 of
each must arrive on each die, and at the end every model is empty.

Results
~~~~~~~

The results come from runs of ``python3 -m pytest -n 2
top/test_top_link_rules.py`` in ``dv``, on the tree before the new rules and
on the same tree with the RTL of the new rules merged. A case runs in 10 to
19 seconds on one core once the testbench is built. On the tree with the
rules the five cases also passed with ``ABD_TB_SEED`` set to 1 to 7.

=====================  ============================================  =================================================
Case                   Tree before the rules                         Tree with the rules
=====================  ============================================  =================================================
``acks_lost_a``        fails, no replay and no retrain, the link     passes, link down 7,909 cycles after the hold,
                       still up 28,800 cycles after the hold         up again 4,234 cycles later
``acks_lost_b``        fails as above                                passes, link down 7,902 cycles after the hold
``timeout_lowered_a``  fails, a replay every 10 cycles, 7 in the     passes, one replay 6 cycles after the write
                       64 cycles after the write
``far_repair_b``       fails, b takes the link down at a's map       passes, both dies ACTIVE 1,390 cycles after the
                       request, b's requests end with SLVERR         lane failed, 69 held requests end OKAY
``far_repair_a``       fails as above, with the dies swapped         passes, 1,375 cycles, 72 held requests end OKAY
=====================  ============================================  =================================================

With the rules, the counts at each retrain and at the loss were exactly those
given above, and every gap between timer replays on the lanes was 126 to 129
cycles. The first gap after a retrain was 114 to 128 cycles. The first replay
reached the lanes 148 cycles after the hold started, which includes the acks
already on their way. The 53 and 56 requests outstanding across the loss all
ended with SLVERR within 1,530 cycles of it. In the far repairs the link
stayed up, and the far retrain that kept the map took the link down 332 cycles
after the software request. On the tree before the rules a diagnostic run of
``far_repair_b`` read STAT_LINK_FAIL 1 and IRQ_STATUS bits 1, 4 and 9 on b
3,000 cycles after the lane failure, and no repair on a.

The flit monitor now fails a test on any flit whose second beat is missing,
unless a reset of the sending die cut it. On the tree with that monitor and
the deterministic loss count, ``acks_lost_b`` and ``far_repair_b`` fail at
their link loss for that reason alone (section Known failures). In a
diagnostic run that only logged such flits, both passed every other check,
with one cut flit each. The other three cases pass there. With the lane
transmitter's hold of ``OFF`` all five pass (section Known failures).

Known failures
--------------

``test_lanes_efficiency[axi_256]`` reaches 82.6% and 84.4% of raw against
88% and is kept as an expected failure. Its flits leave in nearly every flit
time but carry 5.1 and 3.3 points of raw in idle slots at the closing
decision, of which 1.5 and 0.7 are for want of response credit, 1.5 and 1.4
for want of slots and 2.0 and 1.2 under the packing rules. The response loop of this
traffic grows with the response pool (packing specification, Credit loops).
The descriptors the AXI master side sent cap the case at 87.7% even with full
flits (section Payload efficiency).

``test_top_link_rules[acks_lost_b]`` and ``test_top_link_rules[far_repair_b]``
were expected failures while a die that lost the link put a zero word in
place of the second beat of the flit in flight, in mid-frame (a to b at frame
word 47 in ``acks_lost_b``, b to a at frame word 177 in ``far_repair_b``). The
lane transmitter now holds ``OFF`` until the end of a slot that carries a flit
(Lanes and deskew, Transmitter), and both cases pass and are no longer marked.
The five cases of the file were run alone after that change and passed.

Not covered
-----------

Traffic resumption is not measured at 8 lanes, because the flit monitor does
not follow 8-lane frames, so the degrade test checks only the time to both
dies ACTIVE. Sideband faults are placed by frame number during the first
training and not during a retrain, and register reads over the remote window
are not tested here.

The bounded-wait tests leave out several cases of the same rules. A map
request that reaches a die in RESET, SBINIT or FAILED is tested only in the
link unit testbench, because between two adapters it needs a far map request
to be resent across our SBINIT. A far lane failure that meets a replay or
software request in the same cycle, repairs in a row at the level up to the
bound of 10 in one direction, and the floor against a longer channel or at
8 lanes are not tested at the top level. The ack hold follows 16-lane frames only.
