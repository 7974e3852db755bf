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

Payload efficiency is taken from the statistics registers of the sending die
over a window of 20,000 cycles after 4,000 cycles of warm-up, as
``16 * STAT_PAYLOAD / (128 * cycles)``. We also report the share of cycles
that carry sequenced flits (``2 * STAT_FLITS / cycles``) and the payload slots
per flit, which tell a half-empty link from one filled with overhead.

Marker errors are made by a hook on the transmit side of the channel. It flips
one random bit of one mapped lane in every fourth marker, so no lane ever sees
two bad markers in a row, and records each hit.

Sideband faults hold one sideband direction at its idle level. A lost message
is cut from the cycle after its start bit appears to past its stop bit, and a corrupted one has 24 of
its data bits forced high. A corrupted frame only counts as damaged when the
line was low at least once under the cut, and the receiving die must then
count it in STAT_SB_ERR.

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
| test_lanes_efficiency       | Reads and writes of four 64-byte beats from a random byte   |
|                             | address (193 to 256 bytes each), half and half on 16 IDs,   |
|                             | from both hosts with no gaps and a far memory answering in  |
|                             | 2 to 10 cycles. Payload must be at least 88% of raw each    |
|                             | way. The mix is AXI only because the stream and             |
|                             | deterministic classes are not built yet.                    |
+-----------------------------+-------------------------------------------------------------+

Results
-------

The figures come from runs of ``python -m pytest -n 2 top/test_top_lanes.py``
in ``dv`` on the working tree of the day, where 17 tests passed and the two
listed below failed.

+---------------------------------------+----------------------------------+--------------------------+
| Quantity                              | Result                           | Measured by              |
+=======================================+==================================+==========================+
| Training, reset to both dies ACTIVE   | 3,429 cycles with and without    | test_lanes_train,        |
|                                       | dead lanes, either clock         | test_lanes_dead          |
+---------------------------------------+----------------------------------+--------------------------+
| Training with one lost or corrupted   | 4,248 to 4,962 cycles, and 4,668 | test_lanes_sideband      |
| sideband message                      | with one of each                 |                          |
+---------------------------------------+----------------------------------+--------------------------+
| Lane failure to detection             | 552 to 681 cycles                | test_lanes_repair        |
+---------------------------------------+----------------------------------+--------------------------+
| Detection to both dies ACTIVE         | 1,221 to 1,234 cycles            | test_lanes_repair,       |
|                                       |                                  | test_lanes_degrade       |
+---------------------------------------+----------------------------------+--------------------------+
| Detection to traffic resumed          | 1,232 to 1,496 cycles (limit     | test_lanes_repair        |
|                                       | 2,000)                           |                          |
+---------------------------------------+----------------------------------+--------------------------+
| Software retrain, CTRL write to both  | 1,231 to 1,258 cycles            | test_lanes_retrain       |
| dies ACTIVE                           |                                  |                          |
+---------------------------------------+----------------------------------+--------------------------+
| Bad markers counted, retrains,        | 64 of 64 each way, none, none    | test_lanes_marker_errors |
| replays                               |                                  |                          |
+---------------------------------------+----------------------------------+--------------------------+
| Payload efficiency, AXI only          | 44.1% a to b, 46.9% b to a       | test_lanes_efficiency    |
|                                       | (target 88%)                     |                          |
+---------------------------------------+----------------------------------+--------------------------+

Every sideband fault only delayed training, and no run counted a training
failure. A lost SBINIT request cost 819 cycles, and a lost test request 1,533.
Losing an SBINIT reply that echoes ``heard`` = 0 cost nothing, as expected,
because such a reply answers no request.

Known failures
--------------

``test_lanes_efficiency`` fails and is marked as an expected failure. The link
carries sequenced flits in about 98% of its cycles, but each carries only
about 7.4 of its 15 slots, so the loss is not overhead in the flit or lane
format. Each host holds its reads at the limit of 64 tags (63.9 outstanding on
average) but only 13 to 16 writes, and the read round trip grows to about 335
cycles under this load against about 77 unloaded. That limits each direction
to about 45 bytes a cycle of payload. The measurement will mean more once the
stream and deterministic classes of the target mix exist.

``test_lanes_retrain`` fails on the tree that carries the time unit and is
marked as an expected failure. The packer checker's time-flit acknowledge
assertion (``a_tm_ack``) fires on die a about 120 cycles after the second
retrain, started from b, has returned to ACTIVE. The same test passed before
the time unit was wired in, and with the CTRL writes left out it runs to its
end without the assertion.

Not covered
-----------

Traffic resumption is not measured at 8 lanes, because the flit monitor does
not follow 8-lane frames, so the degrade test checks only the time to both
dies ACTIVE. Sideband faults are placed by frame number during the first
training and not during a retrain, and register reads over the remote window
are not tested here.
