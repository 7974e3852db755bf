Stream bridge
=============

The stream bridge is four copies of one send path and one receive path, one
per class, plus a flit register that all four receive paths read. The send
path holds a head message and one behind it and shows the head to the packer
a few slots at a time. The receive path writes the slots of its class
straight into eight slot banks and reads whole messages out of them into the
master port. Nothing is shared between classes except the flit register, so a
stalled class cannot hold up another one.

.. code-block:: text

   s_stream_* --> head + next (2 msgs) --> offset shift --> st_tx_count / st_tx_slots --> packer

   rx flit bus --> flit register --> half select --> compress --> rotate --> 8 slot banks
                   (shared)          slots 0-7,      (3 stages)   by slot     64 x 128 each
                                     then 8-14                    pointer          |
                                                                                  read register
                                                                                   |
                                                                              m_stream_*

==============================  ==============================================
File                            Contents
==============================  ==============================================
``rtl/stream/abd_stream.v``     flit register, half select, flush timing, four class slices
``rtl/stream/abd_stream_tx.v``  send buffer and head offer of one class
``rtl/stream/abd_stream_rx.v``  compress, slot banks, output stage and credits of one class
==============================  ==============================================

Send path
---------

Each class has a head register and a next register. The head is offered with
a 2-bit offset that counts the slots already taken. The count is 4 minus the
offset, and the offered slots are the head shifted down by the offset, so
slot 0 of the offer is always the next slot to go. A take that reaches the
end of the message pops the head and clears the offset. Any other take is
added to the offset. The offer comes from flops only, so it never depends on
``pk_st_take`` in the same cycle.

``s_stream_ready`` is high while the next register is empty. With a full take
in every cycle the head pops in the cycle a new message arrives, so the head
is reloaded straight from the port and the next register stays empty, which
gives one message a cycle. A pause in take fills the next register and drops
``s_stream_ready`` for as long as the pause lasts. A deeper buffer would not
raise the rate, because the head never leaves faster than one message a
cycle. The credit round trip of the link does not reach the send path,
because the packer takes slots into its own buffer without regard to credit.

On ``ls_flush`` the offset goes back to zero and nothing pops, even if the
packer takes the last slot in that cycle, because the packer throws away what
it took. The head is then sent again from its first slot.

Receive path
------------

A flit carries up to 15 slots of one class every two cycles, which is 7.5
slots a cycle, and a master port takes 4 slots a cycle. The incoming flit is
registered once for all four classes, and we unpack it in two halves: slots 0
to 7 in the next cycle and slots 8 to 14 in the one after. This needs flits
at least two cycles apart, and a checker assertion watches it.

Each class numbers its slots from the link with a slot pointer. Slot ``n``
lives in bank ``n mod 8``, row ``(n / 8) mod 64``, so message ``m`` is banks
0 to 3 or 4 to 7 of row ``m / 2``. A half carries at most eight slots of a
class, and eight consecutive slot numbers always fall in eight different
banks, so the writes of a half never meet. Each bank is a 1R1W register file,
so the read of a message never waits for a write either.

To get the slots of one class from the half into the banks we first compress
them to the bottom. Slot ``i`` of the half must move down by the number of
slots of other classes below it, and three shift stages move it by 1, 2 and
4 according to the bits of that distance. The order of the slots is kept, so
no two slots ever meet in a stage. Then a rotation by the low three bits of
the slot pointer lines the compressed slots up with their banks. For example,
with the pointer at 13 and class slots in half positions 2, 3 and 6, the
three slots are compressed to positions 0 to 2 and rotated by 5 into banks 5,
6 and 7, rows 1, 1 and 1.

A message becomes readable when its fourth slot has been written, which the
message pointer (the slot pointer without its two low bits) shows from the
next cycle. A flush only moves the slot pointer back to the last message
boundary, so the slots of a partial message are simply overwritten later.

========  ==========================================================  =====
Stage     Work                                                        Cycle
========  ==========================================================  =====
register  flit register loaded                                        t
write     half select, compress, rotate, bank write                   t+1
read      bank read into the read register                            t+2
deliver   ``m_stream_valid``                                          t+3
========  ==========================================================  =====

The table is for a message completed in slots 0 to 7. One completed in the
upper half is a cycle later.

The read register of the banks is the output stage of the master port. A
message is read whenever one is stored and the output stage is empty or
being taken, so ``m_stream_ready`` reaches the bank read enable through one
gate, and ``m_stream_data`` is the read register of the bank half that was
read. This gives one message a cycle without a prefetch FIFO.

``used_reg`` counts complete messages from the write to the master port and
is ``st_rcv_used``. ``st_rcv_free`` is the master port handshake itself, so
a credit is ready to go back in the cycle the message leaves.

Flush
-----

``clear_partial`` moves every class's slot pointer back to its message
boundary after the half that is joined in the same cycle. It is asserted in
the ``ls_flush`` cycle when no half of an earlier flit is still to come, or
else in the cycle of the last half of the last flit that arrived up to the
flush cycle. Nothing else in the receive path reacts to a flush.

Memories
--------

===============  ===============  ========  ========  ============================
Array            Per class        Total     Kind      Note
===============  ===============  ========  ========  ============================
slot banks       8 x 64 x 128     262,144   1R1W RAM  ``abd_ram_1r1w``
head and next    2 x 512          4,096     flops
flit register    none             1,980     flops     shared, slots and types
===============  ===============  ========  ========  ============================

Each bank is 8,192 bits and goes through the 1R1W wrapper, which tiles it
onto two ``fakeregfile_64x64`` macros, 64 macros for the unit. The bank
depth follows ``ABD_STQ_MSGS``, which must be a power of two.

Verification
------------

The unit testbench (``dv/unit/stream/test_stream.py``) drives all four slave
ports and takes from the packer side, drives the receive bus with random
flits of up to three runs over all slot classes, and checks every message of
every class in order against the model in ``stream_model.py``. The far sender
in the testbench spends one credit per message at its first slot and gets it
back on ``st_rcv_free``, at once or after a set round trip. Every cycle checks
``st_tx_count``, the offered slots, ``st_rcv_free`` and ``st_rcv_used``
exactly. The checker ``abd_stream_chk.sv`` is bound in.

===============================  ===========================================================  ======
Test                             What it covers                                               Result
===============================  ===========================================================  ======
``random_traffic``               all classes both ways, random take and backpressure          pass
``full_load``                    every slave port at full rate, a flit every two cycles       pass
``eight_lanes``                  a flit every four cycles at most, with flushes               pass
``stalled_master_fills_buffer``  one class stalled to 128 messages, the others flowing        pass
``flush_under_traffic``          40 flushes at random cycles, partial messages dropped        pass
``flush_beside_flit``            flush on a flit cycle and on the cycle after                 pass
``reset_under_traffic``          reset in traffic, ports and a flit in the next cycle         pass
``send_full_rate``               one message a cycle at every slave port with full take       pass
``receive_full_rate``            full flits of one class, one message a cycle delivered       pass
``credit_round_trip_rate``       each class alone, far source at one message a cycle,         pass
                                 credits back after 90 cycles, one message a cycle delivered
``latency``                      3 and 4 cycles receive latency, 1 cycle send offer           pass
===============================  ===========================================================  ======

Measured on Verilator 5.052 with ``--assert``: one message a cycle at every
slave port with a full take, one message a cycle at a master port fed with a
flit of 15 slots of its class every two cycles, one message a cycle for each
class alone through a 90-cycle credit round trip, and an idle receive latency
of 3 or 4 cycles.

Synthesis
---------

The unit was synthesized alone with the project's ORFS configuration
(``make -C syn synth-unit UNIT=abd_stream``): Yosys and ABC onto the ASAP7
RVT cells at the slow corner, with the slot banks mapped to their macros, and
timed before placement at 3.0 ns with ``syn/sta.tcl``, data pins only.

==============================  ==================  ==================
Figure                          Before              After
==============================  ==================  ==================
cells, macros included          131,289             84,830
flip-flops                      21,126              6,208
macros                          64 (16x512 banks)   64 (64x128 banks)
cell area, um2                  32,777              24,463
worst setup slack               +1,002.6 ps         +1,027.1 ps
failing endpoints               0                   0
==============================  ==================  ==================

The earlier design had 32 messages a class, and the later one 128, so the
macro count stays the same for four times the buffer. Most of the old logic
was the join of each class, an any-to-any select of eight half slots and
three left slots into eleven positions, and the flops of the send FIFOs,
bank write registers and prefetch FIFOs. The compress and rotate network is
about 5,800 two-input multiplexers a class, which ASAP7 builds from an AND2
and an AO21 each, and that is most of the 84,830 cells. The worst path is the
port-to-port handshake from ``m_stream_ready`` to ``st_rcv_free``, and the
worst register-to-register path has about 1.5 ns of slack. Layout has not
been run.
