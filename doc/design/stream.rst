Stream bridge
=============

The stream bridge is four copies of one send path and one receive path, one
per class, plus a little shared logic that splits each received flit in two
halves. The send path is a small flop FIFO whose head message is shown to the
packer a few slots at a time. The receive path joins slots into messages,
writes whole messages into two RAM banks and prefetches them into a short
FIFO in front of the master port. Nothing is shared between classes except
the receive bus, so a stalled class cannot hold up another one.

.. code-block:: text

   s_stream_* --> send FIFO (4 msgs) --> head offset --> st_tx_count / st_tx_slots --> packer

   rx flit bus --> half select --> join (left + 8 slots) --> bank write regs --> bank 0 / bank 1
                   slots 0-7,      up to 2 msgs a cycle      by msg parity       16 x 512 each
                   then 8-14                                                          |
                                                                 prefetch FIFO (3) <--+
                                                                        |
                                                                  m_stream_*

==============================  ==============================================
File                            Contents
==============================  ==============================================
``rtl/stream/abd_stream.v``     half select, flush timing, four class slices
``rtl/stream/abd_stream_tx.v``  send FIFO and head offer of one class
``rtl/stream/abd_stream_rx.v``  join, banks, prefetch and credits of one class
==============================  ==============================================

Send path
---------

Each class has an ``abd_fifo`` of 4 messages. The head is offered with a
2-bit offset that counts the slots already taken. The count is 4 minus the
offset, and the offered slots are the head shifted down by the offset, so
slot 0 of the offer is always the next slot to go. A take that reaches the
end of the message pops the FIFO and clears the offset. Any other take is
added to the offset. The offer comes from flops only, so it never depends on
``pk_st_take`` in the same cycle.

Two entries are enough for one message a cycle with a full take, because
``abd_fifo`` does not accept a push while full even when it pops. We use four
so that a producer can push two more messages through a short pause in take
(the packer's 16-slot buffer full for a plan or two) without seeing
``s_stream_ready`` fall. More would not raise the rate. The offer never spans
two messages, so a class never sends faster than its port rate to catch up.
The credit round trip of the link does not reach the send FIFO, because the
packer takes slots into its own buffer without regard to credit.

On ``ls_flush`` the offset goes back to zero and nothing pops, even if the
packer takes the last slot in that cycle, because the packer throws away what
it took. The head is then sent again from its first slot.

Receive path
------------

A flit carries up to 15 slots of one class every two cycles, which is 7.5
slots a cycle, and a master port takes 4 slots a cycle. Two RAM banks per
class, written by message parity, give two message writes a cycle plus one
read, so we unpack a flit in two halves: slots 0 to 7 in the cycle it
arrives and slots 8 to 14 in the next cycle, from a register that holds them.
A half plus the up to three slots left from before is at most 11 slots, which
completes at most two messages. Two consecutive messages always have
different parity, so the two writes never meet on a bank. This needs flits
at least two cycles apart, and a checker assertion watches it.

========  ================================================================  =====
Stage     Work                                                              Cycle
========  ================================================================  =====
join      select the half, compact the class's slots behind the left slots  t
write     bank write registers into bank 0 and bank 1, commit pointer       t+1
read      read the next committed message into the bank read register       t+2
prefetch  push into the prefetch FIFO                                       t+3
deliver   ``m_stream_valid``                                                t+4
========  ================================================================  =====

The table is for a message completed in slots 0 to 7. One completed in the
upper half is a cycle later. The join is a prefix count over the 8 slot
masks, offset by the left count, and an AND-OR for each of the 11 joined
positions. The left slots for the next half are chosen from joined positions
0, 4 or 8 by the number of messages completed.

The read side keeps a read pointer, one bit for a read in flight and the
prefetch FIFO of three messages. It issues a read whenever the RAM holds a
committed message and the FIFO count plus the read in flight is below three.
That bound keeps one message a cycle going with a read latency of one cycle,
without a path from ``m_stream_ready`` to the RAM. A read never goes to an
entry written in the same cycle, because the commit pointer lags the write by
a cycle.

``used_reg`` counts complete messages from the join to the master port and
is ``st_rcv_used``. ``st_rcv_free`` is the master port handshake itself, so
a credit is ready to go back in the cycle the message leaves.

Flush
-----

``clear_partial`` zeroes the left count of every class. It is asserted in
the ``ls_flush`` cycle, unless a flit arrives in that cycle, and then in the
next cycle after its upper half is joined. In both cases the slots of the
last flit are all joined first, and any message they complete is kept.
Nothing else in the receive path reacts to a flush.

Memories
--------

===============  ============  ======  ========  =======================
Array            Per class     Total   Kind      Note
===============  ============  ======  ========  =======================
message banks    2 x 16 x 512  65,536  1R1W RAM  ``abd_ram_1r1w``
bank write regs  2 x 512       4,096   flops     plus addresses
send FIFO        4 x 512       8,192   flops     ``abd_fifo``
prefetch FIFO    3 x 512       6,144   flops     ``abd_fifo``
left slots       3 x 128       1,536   flops
upper half       none          924     flops     shared, slots and types
===============  ============  ======  ========  =======================

Each bank is 8,192 bits, so it goes through the RAM wrapper. The 1R1W
wrapper is used because the write of one message and the read of another
meet in the same cycle on one bank. On ASAP7 a 16x512 bank tiles onto
fakeregfile macros that are deeper than 16, so most of their rows are
unused. We accept that waste, because sharing macros between classes would
make the classes wait for each other. The bank depth follows
``ABD_STQ_MSGS``, which must be a power of two.

Verification
------------

The unit testbench (``dv/unit/stream/test_stream.py``) drives all four slave
ports and takes from the packer side, drives the receive bus with random
flits of up to three runs over all slot classes, and checks every message of
every class in order against the model in ``stream_model.py``. The far sender
in the testbench spends one credit per message at its first slot and gets it
back on ``st_rcv_free`` in the next cycle, so the buffers run right up to 32
messages. Every cycle checks ``st_tx_count``, the offered slots,
``st_rcv_free`` and ``st_rcv_used`` exactly. The checker
``abd_stream_chk.sv`` is bound in.

===============================  ======================================================  ======
Test                             What it covers                                          Result
===============================  ======================================================  ======
``random_traffic``               all classes both ways, random take and backpressure     pass
``full_load``                    every slave port at full rate, a flit every two cycles  pass
``eight_lanes``                  a flit every four cycles at most, with flushes          pass
``stalled_master_fills_buffer``  one class stalled to 32 messages, the others flowing    pass
``flush_under_traffic``          40 flushes at random cycles, partial messages dropped   pass
``flush_beside_flit``            flush on a flit cycle and on the cycle after            pass
``reset_under_traffic``          reset in traffic, ports and a flit in the next cycle    pass
``send_full_rate``               one message a cycle at every slave port with full take  pass
``receive_full_rate``            full flits of one class, one message a cycle delivered  pass
``latency``                      4 and 5 cycles receive latency, 1 cycle send offer      pass
===============================  ======================================================  ======

Measured on Verilator: one message a cycle at every slave port with a full
take, one message a cycle at a master port fed with a flit of 15 slots of its
class every two cycles, and an idle receive latency of 4 or 5 cycles.

Synthesis
---------

The unit was synthesized alone with Yosys and ABC onto the ASAP7 slow-corner
cells, with the eight message banks as black boxes, and timed with OpenSTA
at 3.0 ns without placement or buffer repair. It maps to about 128,000
cells, 21,000 of them flops, and about two thirds of the logic is the join
of the four classes. The longest path runs from ``upper_valid_reg`` through
the half select and the join into the bank write registers. Its logic after
the select net takes about 1.2 ns, but that net drives about 2,700 loads and
shows as a negative slack until a buffer tree is built, so the unit still
needs a timing run with repair before its 333 MHz can be called met.
