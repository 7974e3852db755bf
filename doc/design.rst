Abha-D2D microarchitecture
==========================

The adapter is a short stack. On the send side the AXI slave-side bridge, the
AXI master-side bridge and (later) the stream and deterministic sources offer
slots to the packer, which builds one flit every two cycles at 16 lanes. The
replay unit numbers each sequenced flit, keeps a copy in its 64-flit RAM,
fills in the current ack and nak, adds the two CRCs and hands the flit to the
lane transmit unit as two 128-byte beats. The lane unit maps the beat onto the
good physical lanes, scrambles each lane and inserts alignment markers.

On the receive side the deskew unit lines up the 18 lane FIFOs on their
markers, the lane receive unit descrambles and unmaps them back into beats,
and rxcheck checks both CRCs and the sequence number before it hands the 15
slots of an accepted flit to the consumers on one shared bus. Nothing on the
receive path can stall: every slot that arrives has a buffer waiting for it,
held by a credit or, for read data, by the tag of the read that asked for it.

The link management unit trains the lanes over the sideband, picks the lane
map, and runs retrain and repair without touching the flit layer. The
registers unit is the APB view of all of it.

.. code-block:: text

      AXI slave     AXI master          APB
          |             |                |
     +----v----+   +----v----+      +----v----+
     |axi_slave|   |axi_master|     |  regs   |
     +----+----+   +----+----+      +---------+
          | AW AR W     | B R
     +----v-------------v----+   +--------+
     |        packer         |<--| credit |<-- receive buffers
     +----------+------------+   +--------+
                |  flits
     +----------v------------+         +---------+
     |        replay         |<--ack---| rxcheck |--> slot bus
     +----------+------------+         +----^----+
                |  beats                    |  beats
     +----------v------------+   +----------+-----+
     |       lane_tx         |   | deskew, lane_rx|
     +----------+------------+   +----------^-----+
                |                           |
           phy_tx_data                 phy_rx_data
                      link (ltsm, sideband) controls both

Unit interfaces
---------------

.. include:: design/interfaces.rst
   :start-line: 3

Latency budget
--------------

The deterministic class needs L = 96 cycles to cover one replay. The segments
below are the budget with the standard test channel of 8 cycles each way. At 8
lanes a flit takes 4 cycles instead of 2, so the reserved-slot wait and each
serialization step grow by the extra flit time.

A message that meets one replay goes through these segments: the wait for a
slot, the packer to the PHY, the channel, the far receive path up to the CRC
check, the nak out, the channel back, the near receive path, the replay
restart, the channel again and the far receive path to the release buffer.
The total is therefore the first two rows, three channels, three receive paths
and the two replay rows.

============================================  ==========  =========
Segment                                       16 lanes    8 lanes
============================================  ==========  =========
wait for the reserved slot                    8 or less   4 or less
packer commit to PHY                          7 or less   9 or less
channel, each way                             8           8
PHY to release buffer, two words of skew      10 or less  12 or less
nak out, bad CRC to nak leaving the PHY       6 or less   8 or less
replay restart, nak in to replayed beat out   6 or less   8 or less
one replay in all                             81          89
============================================  ==========  =========

The 8-lane column relies on a waiting deterministic message taking slot 14 of
the next sequenced flit, so the wait is one flit time rather than four. The
packer row is one cycle shorter than before because the replay unit now puts a
new flit on its output two cycles after the hand-over instead of three.

The two replay rows are measured by ``dv/unit/replay/test_replay.py`` with a
model of the flit slots of lane transmit (``nak_offsets_16``,
``nak_offsets_8``). At 16 lanes the nak leaves the PHY 4 to 6 cycles after the
bad beat and the replayed beat 5 or 6 cycles after the nak's first beat
reaches rxcheck. At 8 lanes both take 5 to 8 cycles, because lane transmit
starts a flit only every fourth cycle and a replayed flit that is ready two
cycles after the nak can wait up to three more for its slot. An alignment
marker word in the window adds one cycle to either segment, once in every 257
words at the default marker period. That leaves 15 cycles of margin at 16
lanes and 7 at 8 lanes.

Credit round trip
-----------------

A credit goes round in this order: the receiver frees an entry, the credit
unit queues the return, the packer places it in the next sequenced flit, the
flit crosses the channel, rxcheck accepts it and the sender's counter grows.
With the standard channel that is about 55 cycles, plus the wait for a return
field when several classes have credits waiting. Every buffer is sized for at
least 70 cycles at its class's peak rate.

======================  ==============  ============  ====================
Class                   Buffer          Unit          Peak rate
======================  ==============  ============  ====================
request AW              32 messages     message       1 per 4 cycles
request AR              32 messages     message       1 per 8 cycles
data                    320 slots       slot          4.5 slots a cycle
response                448 slots       slot          4.5 slots a cycle
stream 0 to 3           128 messages    message       1 a cycle
======================  ==============  ============  ====================

Efficiency accounting
---------------------

Payload counts the slot bytes that carry AXI commands, W and R data, stream
messages and deterministic messages. Descriptor, strobe and idle slots,
headers, CRCs, null and time flits, markers and PHY gaps count against it.
Raw is 128 bytes a cycle at 16 lanes, so the ceiling is 240/256 = 93.75%.

Memories
--------

======================================  =========================  ==============
Memory                                  Size per adapter           Kind
======================================  =========================  ==============
replay RAM                              64 flits of 2,048 bits     single-port RAM
read reorder RAM                        64 tags of 256 bytes       two-port register files
W store-and-forward buffer              4 bursts of 256 bytes      register file
master-side W buffer                    320 slots                  16 single-port banks
stream receive buffers                  4 classes of 128 messages  two-port register files
response staging                        448 slots                  8 register-file banks
R partial slots (master side)           64 x 128 bits              register file
AW and AR queues (master side)          32 messages each           register files
replay deadlines                        64 x 32 bits               flops
======================================  =========================  ==============

Units
-----

.. include:: design/lanes.rst
.. include:: design/link.rst
.. include:: design/packer.rst
.. include:: design/replay.rst
.. include:: design/protocol_model.rst
.. include:: design/axi_slave.rst
.. include:: design/axi_master.rst
.. include:: design/stream.rst
.. include:: design/deterministic.rst
.. include:: design/time.rst
.. include:: design/synthesis.rst
