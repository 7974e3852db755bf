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
below are the budget at 16 lanes with the standard test channel of 8 cycles
each way. At 8 lanes a flit takes 4 cycles instead of 2, so the reserved-slot
wait and each serialization step grow by the extra flit time.

============================================  ==========  =========
Segment                                       16 lanes    8 lanes
============================================  ==========  =========
wait for the reserved slot                    8 or less   4 or less
packer commit to PHY                          8 or less   10 or less
channel, each way                             8           8
PHY to release buffer, two words of skew      10 or less  12 or less
nak out, bad CRC to nak leaving the PHY       6 or less   8 or less
replay restart, nak in to replayed beat out   6 or less   8 or less
one replay in all                             82          94
============================================  ==========  =========

The 8-lane column relies on a waiting deterministic message taking slot 14 of
the next sequenced flit, so the wait is one flit time rather than four.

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
response                320 slots       slot          4.5 slots a cycle
stream 0 to 3           32 messages     message       later work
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
replay RAM                              64 flits of 1,984 bits     single-port RAM
read reorder RAM                        64 tags of 256 bytes       single-port RAM
W store-and-forward buffer              4 bursts of 256 bytes      single-port RAM
master-side W buffer                    320 slots                  single-port RAM
response staging                        320 slots                  single-port RAM
R partial slots (master side)           64 x 128 bits              register file
AW and AR queues                        32 messages each           flops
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
