Stream bridge
=============

The stream bridge carries four classes of 64-byte messages between the two
dies. On the send side each class has a slave port and a send buffer of two
messages that offers its head message to the packer as four slots. On the
receive side the slots of each class are taken from the receive flit bus and
held in a receive buffer of 128 messages that drains through the class's
master port. Each class has its own credits, one unit per message, so the
classes never wait for each other. Stream runs and the slot layout are those
of the flit format specification (Header and Packed bursts).

Ports
-----

====================  ===  ======  ===========================================
Port                  Dir  Bits    Meaning
====================  ===  ======  ===========================================
``s_stream_valid``    in   4       class ``c`` offers a message (bit ``c``)
``s_stream_ready``    out  4       class ``c`` takes it
``s_stream_data``     in   2048    message of class ``c`` in bits ``512c+511:512c``
``m_stream_valid``    out  4       class ``c`` delivers a message
``m_stream_ready``    in   4       the consumer of class ``c`` takes it
``m_stream_data``     out  2048    message of class ``c`` in bits ``512c+511:512c``
``ls_flush``          in   1       link lost, one-cycle pulse
``st_tx_count``       out  12      slots offered to the packer, 3 bits a class
``st_tx_slots``       out  2048    offered slots, 512 bits a class
``pk_st_take``        in   12      slots the packer takes, 3 bits a class
``rx_flit_valid``     in   1       an accepted sequenced flit is on the bus
``rx_flit_slots``     in   1920    its 15 slots
``rx_flit_types``     in   60      a 4-bit slot class per slot
``st_rcv_free``       out  16      messages freed this cycle, 4 bits a class
``st_rcv_used``       out  40      messages held, 10 bits a class
====================  ===  ======  ===========================================

Messages
--------

A message is 64 bytes, byte ``k`` in bits ``8k+7:8k`` of its port. On the
link it takes four slots of its class, and slot ``j`` holds bytes ``16j`` to
``16j+15``, so slot ``j`` is message bits ``128j+127:128j``. The bridge never
looks inside a message.

Send side
---------

A slave port takes a message in every cycle where ``s_stream_valid`` and
``s_stream_ready`` are both high. ``s_stream_ready`` is high while the send
buffer of the class, which holds 2 messages, has room. It does not depend on
``s_stream_valid`` or on ``pk_st_take``.

The head message of the buffer is offered to the packer. ``st_tx_count`` gives
the slots of the head message that are still to be sent (1 to 4, or 0 when
the buffer is empty), and the first of them is in bits 127:0 of the class's
``st_tx_slots``. The packer takes the first ``pk_st_take`` of them in that
cycle. When the head has 4 slots left and the packer takes 2, the next cycle
offers 2 slots, message slots 2 and 3. The offer never spans two messages,
and it depends only on state, never on ``pk_st_take`` in the same cycle. A
message is removed from the buffer in the cycle its last slot is taken, and
the next message is offered from the following cycle.

With a full take in every cycle a class accepts one message a cycle at its
slave port, which is the port rate. A message accepted in cycle ``t`` is
offered from cycle ``t+1`` when the buffer was empty. Messages of a class are
offered in the order they were accepted. When the packer skips a take, the
buffer fills and ``s_stream_ready`` is low in the next cycle.

Receive side
------------

In every ``rx_flit_valid`` cycle the bridge takes the slots classed
``ST0`` to ``ST3`` (slot classes 8 to 11) and appends them, in slot order,
to the message being built for their class. Every fourth slot of a class
completes a message. A message may straddle runs and flits, and a flit may
carry up to 15 slots of one class. The bridge cannot stall the bus. Two
``rx_flit_valid`` cycles must be at least two cycles apart, which holds at 16
and at 8 lanes because a flit takes two or four cycles.

A complete message is stored in the receive buffer of its class and is
delivered on ``m_stream_*`` in the order in which its class's messages were
completed. ``m_stream_valid`` stays high and ``m_stream_data`` stays the same
until ``m_stream_ready`` takes the message. A master port can take a message
in every cycle. A stalled master port stops only its own class, and the
other classes and the receive bus go on as before.

With an empty buffer and ``m_stream_ready`` high, a message is presented on
``m_stream_valid`` 3 cycles after the ``rx_flit_valid`` cycle of the flit that
completes it when its last slot is one of slots 0 to 7, and 4 cycles after
when its last slot is one of slots 8 to 14. A later message of the same class
is never presented before an earlier one.

Credits
-------

Each receive buffer holds 128 messages, which is the credit size of the
stream classes (``ABD_STQ_MSGS``). The far sender is charged one unit when it
places the first slot of a message, so the messages complete or in assembly
in one class never exceed 128, and the bridge relies on that.

The size follows from the credit round trip. A class running at its port
rate needs a credit for every cycle between a unit being freed here and the
message that uses it again arriving here. From the packing specification and
the latency budget of the design, with the 8-cycle channel:

======================================================  ============
Step                                                    Cycles
======================================================  ============
message taken, return offered by the credit unit        1
wait for a sequenced flit carrying the return           up to 3
replay unit and lane transmit to the PHY                up to 8
channel                                                 8
PHY to rxcheck, two words of skew                       up to 10
far send counter updated, first slot placed in a flit   up to 4
far packer to PHY, channel, PHY to rxcheck              up to 26
flit to the message counted here                        up to 3
======================================================  ============

That is about 63 cycles, and up to about 20 more when every class and the AXI
response and data classes wait for return fields (one return per flit, for
the class with most units waiting). At one message a cycle a class therefore
needs about 85 credits, and 128 leaves room for slower channels. The unit
test ``credit_round_trip_rate`` runs each class alone through a 90-cycle
round trip and measures one message a cycle.

``st_rcv_free`` of class ``c`` is 1 in every cycle where class ``c``'s master
port takes a message and 0 otherwise. ``st_rcv_used`` of class ``c`` is the
number of complete messages of the class that have not been taken at the
master port, counted at the start of the cycle. A message taken in cycle
``t`` is still counted in ``t`` and no longer in ``t+1``. A message counts
from the second cycle after the ``rx_flit_valid`` cycle that completes it
when its last slot is one of slots 0 to 7, and from the third cycle after
otherwise. A message still in assembly is not counted. After ``ls_flush`` no
partial message remains, so at the next link initialisation the credit unit
returns exactly the free entries.

Classes meeting
---------------

The four classes share only the receive flit bus, and nothing of one class
waits for another. When one flit carries slots of several classes, every
class takes its own slots in the same cycles, with the same latency as if
the others were absent. Messages of different classes have no order between
them, either at the packer or at the master ports. The packer may take from
all four classes in one cycle, and each class's offer then advances on its
own.

Link flush
----------

``ls_flush`` is a one-cycle pulse when the link is lost. On the receive side
it discards, in every class, the slots of the message that is not yet
complete once every flit delivered up to and including the ``ls_flush``
cycle has been unpacked. A flit on the bus in the ``ls_flush`` cycle is
therefore unpacked in full before the partial message is dropped. Complete
messages already in the buffers are kept and are delivered as usual. The
first slot of a class after ``ls_flush`` starts a new message.

On the send side ``ls_flush`` keeps every message in the send buffers. A head
message that the packer had partly taken is offered again from its first
slot, and a take in the ``ls_flush`` cycle is ignored because the packer
drops it. Messages that have left the send buffer are in the packer, the replay
buffer or on the link, and the flush of those units drops them.

At the stream ports a flush therefore loses exactly the messages that had
left the far die's send buffer, with all four slots taken by its packer, and
had not been completed in this die's receive buffer when this die's flush
took effect. Every other message is delivered once. The lost messages are a
contiguous run in each class, so what is delivered of a class is still in
order, with one gap at most. A message is never delivered twice, because a
message whose slots were only partly taken is resent whole and the partial
copy at the receiver is dropped.

The bridge relies on the flit layer for two rules around a flush. No slot of
a flit sent before the link was lost reaches the bus after ``ls_flush``, and
the far sender starts every class at a message boundary after the link comes
back.

Reset
-----

``rst_n`` is synchronous and active low. While it is low ``s_stream_ready``,
``m_stream_valid``, ``st_tx_count`` and ``st_rcv_free`` are 0 and the bridge
ignores ``rx_flit_valid``, ``pk_st_take`` and ``m_stream_ready``. A reset
empties the send buffers and the receive buffers, so every message they held
is lost. The bridge has one clock and one reset, so there is no reset of a
single clock domain to describe. In the first cycle after reset the slave
ports are ready and a flit on the bus is unpacked.
