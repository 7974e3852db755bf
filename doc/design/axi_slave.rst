AXI slave-side bridge design
============================

The bridge is four blocks under ``abd_axi_slave``. The write buffer
(``abd_axi_slave_wbuf``) packs W data and feeds the AW and W ports of the
packer. The staging buffer (``abd_axi_slave_stage``) takes response slots off
the receive flit bus. The reorder engine (``abd_axi_slave_reorder``) owns the
read tags, unpacks descriptors, stores R data and drives AXI R. The top level
does request acceptance, the AR queue, the write tags and the B channel. Both
tag spaces use the same tag table (``abd_axi_slave_tags``).

Tags and per-ID order
---------------------

The tag table hands out the lowest free tag with a 64-bit priority encoder.
On allocation it compares the new ID against every outstanding tail tag (64
comparators on flops) and, if one matches, links the new tag behind it with a
next pointer. A tag with no predecessor is the head of its ID. When the
response of a tag leaves, its successor becomes head. A response can only
start from a head tag whose response is ready, and among those we pick round
robin from the tag after the last one served. That is all the reorder logic
needs for AXI order, because the far side completes one ID in order and the
link never reorders. Only one tag is released in a cycle, so its successor is
read through one 64-way multiplexer of the next pointers and made head,
instead of every tag decoding its own next pointer.

A tag that is refused (bad burst or failed link) is allocated like any other
and marked ready with an error at once, so its SLVERR waits behind earlier
tags of the same ID without any special path.

Write path
----------

Accepted AWs become jobs in an 8-entry queue, and every job that will be sent
reserves one of four burst buffers in a ring. The packing stage takes one W
beat a cycle with no stall: it shifts the beat down by its first active lane,
masks it to the active byte count and appends it to a 128-byte accumulator at
the current fill level. When the accumulator passes 128 bytes, the full row
goes straight into the buffer RAM and the remainder moves down. The tail of a
burst is written in the next cycle from the accumulator, while the first beat
of the next burst is already being appended. That beat can never complete a
row, so the RAM is never asked for two writes in a cycle, and the
accumulator is masked by the fill level instead of being cleared.

On the way, each beat's active strobes are OR-ed into a 256-bit packed
strobe vector, and the first and last strobed byte and a broken flag are kept
(a beat's run must start at its first byte and join the previous run). At
the last beat this gives the AW summary and the number of data and strobe
slots.

The buffer RAM is one 1R1W register file of eight 128-byte rows, two per
buffer. At one beat a cycle a row is written every other cycle, and the W
sender reads a row whenever its 16-slot output queue has room for eight more
slots. A buffer's rows are read only after its AW message has been taken,
which is at least two cycles after its last beat and one cycle after its
tail row is written, so a read and a write in one cycle are always on
different rows and neither ever waits.

The AW sender offers the AW message of the oldest packed buffer. After the
packer takes it, the W sender reads the buffer's one or two rows into the
output queue and then adds the strobe slots from flops. A row is written
into the queue through a rotation by the write pointer, so that slot ``k``
of the row lands at queue entry ``wr + k``, and the offer is the queue
rotated down by the read pointer, eight slots wide. A buffer is free again
once its last row has been read.

Response path
-------------

The staging buffer is a ring of 320 slots in 16 register-file banks of 20
rows. An incoming flit is registered, and in the next cycle its response
slots are compressed to the bottom and rotated to the write bank. Slot ``i``
moves down by the number of other slots below it, which four shift stages do
one bit at a time without two slots ever meeting, and the rotation by the
write bank then puts compressed slot ``k`` into bank ``wbank + k``. So a whole
flit lands in one cycle whatever its layout, through about a third of the
logic of a 15-to-16 crossbar. The response slots of the registered flit
already count in ``as_rcv_used``. The class of every stored slot is also kept
in flops, and the classes at the head are read per bank and rotated to the
head bank. The dispatcher looks at the next eight classes and reads the
longest run of them that fits the queues, with at most one descriptor in it,
into a B descriptor queue and an R descriptor queue of two slots each and an
R data queue of 16. The head slots are read from the banks and rotated down
by the head bank, and the data slots behind the descriptor move down one
place to close its hole, so the data queue is written, like the W queue,
through a rotation by its write pointer. A slot's credit is returned on
``as_rcv_free`` in the cycle it is read.

One descriptor a cycle is enough, because each descriptor slot takes at
least one cycle of unpacking. B entries are unpacked one a cycle by the top
level, straight into the write tags, and R entries one a cycle by the
descriptor engine of the reorder block, so writes never slow reads down.

The descriptor engine reads the R entry's tag burst state (first lane, size,
burst type, beats so far and packed bytes so far), computes the beat's byte
count, and pushes an expect record (tag, first slot, slot count, last, drop
count) for the R data slots that the beat completes. Because the R data of a
descriptor follows it in the response stream, the expect queue only has to
cover one descriptor and holds 16 records. RRESP is gathered 32 beats to a
row per tag and written to a response RAM when the row is full or the beat
is the last.

The engine also keeps the follow count that the descriptor still owes. An
entry's slot count is cut to what is owed, and the last entry's record
carries whatever is still owed as its drop count. So the records of a
descriptor always add up to its follow count, which is exactly the number of
R data slots that the parse in rxcheck puts behind it, and a far side that
miscounts cannot shift the data of later descriptors or leave a record
waiting for slots that never come. A record is pushed when it has slots, a
drop count or the last flag. The read of a cut entry, and of the last entry
of a descriptor with a drop count, gets its error flag, and ``as_rsp_err``
pulses once, from a flop, in the cycle after the descriptor leaves. For example, two entries of four slots each
under a follow count of 6 push records of 4 and 2 slots and flag the second
read, and a follow count of 10 pushes 4 and 4 slots, a drop count of 2 on the
second record, and flags the second read.

The data engine takes the head record and writes its slots, at most five, in
one cycle into the reorder RAM at the tag and packed slot index, once the
data queue offers them. So it moves one beat a cycle, which matches the
descriptor engine and the R port. A drop count is taken from the data queue
after the writes, up to eight slots a cycle, and the slots are discarded.
When a record with the last flag is done, the tag is complete.

The reorder RAM is eight 1R1W register-file banks, bank ``k`` holding the
packed slots ``k`` and ``k + 8`` of every tag. A record never touches more
than five consecutive slots and a beat read never more than five, so each
touches distinct banks, and because every bank has its own read and write
port, beat reads and data writes never wait for each other. The response RAM
is 1R1W as well.

The R output engine takes a ready head tag and reads each beat's window of
up to five slots. The eight bank outputs form a 128-byte ring in which the
beat starts at byte ``16 * slot + offset``, so one rotation of the ring by
that start less the beat's first lane puts every byte on its lane, and the
next stage masks the other lanes. These are two pipeline stages after the RAM
read. A 4-entry queue decouples the pipeline from ``s_axi_rready``, and a
beat is only issued when the queue has room for everything in flight, which
with the host ready is every cycle.
The engine picks the next tag in the cycle the last beat of the current one
issues. A tag is only eligible as the head of its ID, and the head moves on
only when the previous tag is released, so the tag table also offers the
successor of the tag being served, and a run of reads on one ID leaves
without a gap.

Latency
-------

==========================================================  ================
Step                                                        Cycles
==========================================================  ================
AR accepted to ``as_ar_valid``                              1
last W beat accepted to ``as_aw_valid``                     1
AW taken to the first W slot offered                        3
flit on the bus to its slots leaving the staging buffer     2 when empty
tag complete to ``s_axi_rvalid`` of its first beat          5
B entry unpacked to ``s_axi_bvalid``                        2
==========================================================  ================

Rates
-----

=============================  ============================================
Port or stage                  Peak rate
=============================  ============================================
W beats from the host          one beat a cycle
W slots to the packer          8 a cycle
Staging buffer in              15 slots a cycle
Staging buffer out             8 slots a cycle, one descriptor
B entries                      1 a cycle
R entries                      1 a cycle
R data into the reorder RAM    one record (beat) a cycle, up to 5 slots
R beats to the host            1 a cycle
B responses                    1 a cycle
=============================  ============================================

Reads of 256 bytes in 64-byte beats need 4 R data slots and a twelfth of a
descriptor slot a cycle, about 4.1 slots a cycle, so the staging buffer
drains almost twice as fast as the port needs and the 320 response credits
cover about 78 cycles of credit round trip at the port rate.

At the top level the write side keeps the port busy. In the write
bandwidth run (``dv/top/test_top_rate.py::test_top_write_bandwidth``) the
bridge took the 6,400 W beats of the 1,600 loaded bursts in 6,400
consecutive cycles, so W runs at 64 bytes a cycle. That test reports 63.9
bytes a cycle because it measures between B completions, and the far side
holds B responses for up to 16 cycles to share a descriptor, so they arrive
in groups of five every 20 cycles. The ends of the measuring window fall
inside such groups and stretch the span by about nine cycles.

Memories
--------

=====================  =========================  ==============  =================
Memory                 Shape                      Bits            Wrapper
=====================  =========================  ==============  =================
W burst buffers        8 x 1024                   8,192           ``abd_ram_1r1w``
staging buffer         16 banks of 20 x 128       40,960          ``abd_ram_1r1w``
reorder RAM            8 banks of 128 x 128       131,072         ``abd_ram_1r1w``
response RAM           512 x 64                   32,768          ``abd_ram_1r1w``
expect queue           16 x 20                    320             flops
W output queue         16 x 129                   2,064           flops
R data queue           16 x 128                   2,048           flops
RRESP gathering        64 x 64                    4,096           flops
other per-tag state    64 tags                    about 4,000     flops
=====================  =========================  ==============  =================

On ASAP7 the wrappers tile the reorder banks onto two ``fakeregfile_128x64``
each and the response RAM onto four, all at their full size. The W buffer
takes sixteen ``fakeregfile_64x64`` with 8 of 64 rows used, and the staging
banks two ``fakeregfile_64x64`` each, 32 in all, with 20 of 64 rows used.
That is 20 ``fakeregfile_128x64`` and 48 ``fakeregfile_64x64``.

The W buffer used to be two single-port banks of ``fakeram7_64x256`` (eight
macros of about 1,560 um2 each at 4 of 64 rows). The register file tiling is
about a third of that area and removes the bank conflict. The staging banks
stay at 20 rows because every bank needs its own write port to take a whole
flit in one cycle, so their depth cannot be traded for width.

Synthesis and timing
--------------------

The bridge is synthesized with its submodules kept, so that ABC maps each one
on its own. ``make -C syn synth-unit UNIT=abd_axi_slave CORES=2`` on this
version finished in about 30 minutes. The table compares it with the same target
run on the version before the rework, at the slow corner (WC), 3.0 ns, before
placement. Every path meets 3.0 ns.

==========================  =================================  =================================
Figure                      Before                             This version
==========================  =================================  =================================
cells                       241,049                            240,283
flops                       20,043                             23,230
macros                      8 ``fakeram7_64x256``,             20 ``fakeregfile_128x64``,
                            32 ``fakeregfile_128x64``,         48 ``fakeregfile_64x64``
                            32 ``fakeregfile_64x64``
area                        55,861 um2                         45,042 um2
worst setup slack           +190 ps, ``s_axi_awlen`` to        +244 ps, ``s_axi_awlen`` to
                            ``s_axi_awready``                  ``s_axi_awready`` (depth 20)
worst flop-to-flop slack    +579 ps, into the W buffer's       +607 ps, into the W buffer's
                            strobe summary                     strobe summary
==========================  =================================  =================================

The cells of each block in the two netlists are below, with the word-level
gate count of a quick Yosys run (``synth -noabc``, no ABC and no buffering)
that we used while designing.

=====================  ==========  ============  =============  ============
Block                  Before      This version  Yosys before   Yosys after
=====================  ==========  ============  =============  ============
``u_stage``            88,630      89,518        42,031         42,031
``u_wbuf``             63,692      61,094        35,629         34,588
``u_reorder``          47,243      54,900        23,943         27,253
``u_reorder.u_rq``     10,872      10,872        3,714          3,714
``u_reorder.u_tags``   12,178      9,009         24,913         7,273
``u_wtags``            12,183      8,955         24,913         7,273
top level and queues   6,251       5,935         6,135          6,175
total                  241,049     240,283       161,278        128,307
=====================  ==========  ============  =============  ============

The cell count hardly moved, and the gain is in area. The W buffer moved from
two single-port ``fakeram7_64x256`` banks (12,140 um2) to register files
(3,670 um2), and the response RAM from sixteen register files to four (4,450
um2 to 1,150 um2). The tag tables lost about 3,200 cells each. A released tag
used to make its successor head through a 64-way decode of every tag's next
pointer, and now one multiplexer reads the released tag's pointer. The
reorder block grew by 7,700 cells, mostly the 3,072 flops that gather RRESP
32 beats at a time and the follow count check, while the beat placement
shrank. The stage block has the same RTL in both, and two runs of this
version gave it 86,982 and 89,518 cells, so its difference is variation
between runs. The staging buffer and the W buffer are mostly their
rotation networks, which the one-flit-a-cycle and one-beat-a-cycle rates
need.

Verification
------------

The bound checkers ``abd_axi_slave_chk`` and ``abd_axi_slave_reorder_chk``
hold the handshake, queue and tag invariants and run in every test. The unit
tests are in ``dv/unit/axi_slave`` and were run with Verilator 5.052 and
``--assert``.

========================  ===============================================
Test                      What it covers
========================  ===============================================
``smoke``                 8 writes and 8 reads of 256 bytes
``random_traffic``        480 requests, every size and burst type,
                          unaligned starts, random strobes, far side out of
                          order across IDs, far-side error responses,
                          random flit timing, random W takes of up to 8
                          slots, B and R backpressure
``malformed_follow``      R descriptors whose follow count is too small,
                          too large, or on a descriptor with no entry; the
                          reads they name end as the specification says,
                          ``as_rsp_err`` pulses once for each, and reads
                          after them return their data
``same_id_same_address``  same-ID writes to one address, read back
``narrow_bursts``         256-byte bursts of every size, INCR, WRAP, FIXED
``local_errors``          every refused burst kind between same-ID traffic
``link_states``           training, retrain, failed training
``flush_outstanding``     three flushes with requests outstanding
``flush_mid_response``    link loss right after a flit that carries an R
                          descriptor and part of its data, four cuts
``reset_in_traffic``      reset in mid-traffic, quiet outputs, AW and AR in
                          the first cycle after reset
``read_port_rate``        stored reads leave one beat a cycle: one ID,
                          eight IDs, narrow, single-beat, WRAP and FIXED
``read_bandwidth``        cycles per 256-byte read, 540 ns round trip, 64
                          reads outstanding
``write_bandwidth``       cycles per 256-byte write, eight-slot W takes
``reorder_random``        reorder engine alone, interleaved tags
``reorder_one_id``        reorder engine, one ID, no backpressure
``reorder_expect_full``   reorder engine, R data held back until the
                          expect queue is full
``reorder_flush``         reorder engine, flushes in mid-traffic
========================  ===============================================

Every test passes. Apart from ``malformed_follow``, the far-side model sends
each R descriptor with its follow count and its data right behind it, as the
flit format specification requires. The testbench decides which reads end
with SLVERR from its own pairing of entries and slots, not from the design.
