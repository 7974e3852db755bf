AXI slave-side bridge design
============================

The bridge is four blocks under ``abd_axi_slave``. The write buffer
(``abd_axi_slave_wbuf``) packs W data and feeds the AW and W ports of the
packer. The staging buffer (``abd_axi_slave_stage``) takes response slots off
the receive flit bus. The reorder engine (``abd_axi_slave_reorder``) owns the
read tags, unpacks descriptors, stores R data and drives AXI R. The top level
does request acceptance, the AR queue, the write tags and the B channel. Both
tag spaces use the same tag table (``abd_axi_slave_tags``).

The three large blocks are each built from submodules along their pipeline,
so that every part is small enough to be laid out on its own (synthesis
design, Reduced configurations). The blocks only wire their parts together,
except that the reorder engine keeps the read tag table and the per-tag
complete and error flags, and the W buffer forms ``job_ready`` from the job
queue and the buffer ring.

==========================  ==============================  ==============================================
Block                       Part                            Contents
==========================  ==============================  ==============================================
``abd_axi_slave_wbuf``      ``abd_axi_slave_wbuf_pack``     job queue, current burst, beat alignment, row
                                                            accumulator, strobe analysis, burst buffer
                                                            RAM and the summary of each buffer
\                           ``abd_axi_slave_wbuf_send``     buffer ring, AW sender, W sender and its
                                                            16-slot output queue
``abd_axi_slave_stage``     ``abd_axi_slave_stage_pack``    registered flit, compression and the slots
                                                            held for the second write cycle
\                           ``abd_axi_slave_stage_ring``    ring pointers, slot kinds, dispatch and the
                                                            8 banks
\                           ``abd_axi_slave_stage_read``    rotation of the slots read, the descriptor
                                                            hole, B and R descriptor queues
\                           ``abd_axi_slave_stage_data``    R data queue
``abd_axi_slave_reorder``   ``abd_axi_slave_reorder_desc``  descriptor unpacking, per-tag address, size,
                                                            burst type and counts, follow count check,
                                                            error state and the response RAM
\                           ``abd_axi_slave_reorder_data``  expect queue, data writes, the 8 reorder
                                                            banks and the held mask
\                           ``abd_axi_slave_reorder_read``  output engine with the burst length of every
                                                            tag, beat pipeline and the read data queue
==========================  ==============================  ==============================================

We drew the boundaries where one side already holds the signal in a flop or
a RAM, so that most paths between parts start at a flop or a macro output.
The paths that cross a boundary combinationally are dispatch (the queue
levels in ``stage_read`` and ``stage_data`` decide what ``stage_ring`` reads
and what ``stage_read`` registers in the same cycle), the compressed slots
of ``stage_pack`` on their way into the ring banks, and the descriptor
verdict, which ``reorder_desc`` computes from the R descriptor slot and
``reorder_data`` and the block's completion flags use in the same cycle.
The W buffer keeps the packing path from ``s_axi_wdata`` to the RAM and the
per-buffer strobe summary inside ``wbuf_pack``, because that path is the
deepest in the bridge.

The split changes no behaviour. Each block was compared with its version
before the split in Yosys, with both flattened, the RAM wrappers kept as
black boxes and the part prefixes taken off the new names, through
``equiv_make``, ``equiv_simple -seq 5`` and ``equiv_induct``. Every matched
signal was proven equal: 21,517 in the staging buffer, 18,472 in the W
buffer and 17,329 in the reorder engine, every output among them.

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

The staging buffer is a ring of 448 slots in 8 register-file banks of 56
rows. An incoming flit is registered, and in the next cycle its response
slots are compressed to the bottom. Slot ``i`` moves down by the number of
other slots below it, which four shift stages do one bit at a time without
two slots ever meeting, through about a third of the logic of a 15-to-16
crossbar. The first eight compressed slots are then rotated to the write
bank, so that slot ``k`` lands in bank ``wbank + k``, and written. The other
seven at most are held in flops and written the same way in the next cycle.
The receive check completes a flit every other cycle at most, because a flit
is two beats, so that second cycle never brings a new flit (the bound checker
holds this). With at most eight slots written and eight read in a cycle,
every bank sees at most one write and one read, and 56 rows fill 56 of the
64 rows of a ``fakeregfile_64x64``. The response slots of the registered
flit, and the ones held for the second cycle, already count in
``as_rcv_used``.

The class of every stored slot is also kept in flops, and the classes at the
head are read per bank and rotated to the head bank. The dispatcher looks at
the next eight classes and reads the longest run of them that fits the
queues, with at most one descriptor in it, into a B descriptor queue and an
R descriptor queue of two slots each and an R data queue of 16. The eight
head slots sit in the eight banks, one in each, and are read and rotated
down by the head bank. The data slots behind the descriptor move down one
place to close its hole, so the data queue is written, like the W queue,
through a rotation by its write pointer. A slot's credit is returned on
``as_rcv_free`` in the cycle it is read.

One descriptor a cycle is enough, because each descriptor slot takes at
least one cycle of unpacking. B entries are unpacked one a cycle by the top
level, straight into the write tags, and R entries one a cycle by the
descriptor engine of the reorder block, so writes never slow reads down. A B
descriptor does wait for the R descriptors ahead of it in the stream. Each B
queue entry keeps the number of R descriptors that were queued when it was
written, which drops by one whenever an R descriptor leaves, and the B queue
offers its head only when that number is zero. An R descriptor leaves once
its last entry has been checked, so no B descriptor behind a malformed one is
ever applied.

The descriptor engine reads the R entry's tag burst state (first lane, size,
burst type, beats so far and packed bytes so far), computes the beat's byte
count, and pushes an expect record (tag, first slot, slot count, last) for
the R data slots that the beat completes. Because the R data of a
descriptor follows it in the response stream, the expect queue only has to
cover one descriptor and holds 16 records. RRESP is gathered 32 beats to a
row per tag and written to a response RAM when the row is full or the beat
is the last.

The data engine takes the head record and writes its slots, at most five, in
one cycle into the reorder RAM at the tag and packed slot index, once the
data queue offers them. So it moves one beat a cycle, which matches the
descriptor engine and the R port. When a record with the last flag is done,
the tag is complete.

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

Malformed descriptors
---------------------

The engine also keeps the follow count that the descriptor still owes, and
an entry's slot count is cut to what is owed, so the records of a bad
descriptor never reach past its own R data. The descriptor is malformed when
an entry is cut or something is still owed after the last entry, and we only
know that at the last entry. So the data engine may already have completed a
read of an earlier entry. We hold such completions back. The records of the
descriptor being unpacked are the youngest ones in the expect queue and its
head register, and a counter keeps how many there are. When it equals the
number of records in flight, the head record belongs to the unchecked
descriptor, and a read that it completes goes into a 64-bit held mask
instead of the complete flags. A good verdict moves the mask into the
complete flags. For 256-byte reads the data ends long after the descriptor,
so nothing is held, but a descriptor of twelve single-slot reads can hold
its first reads for up to eleven cycles.

A bad verdict pulses ``as_rsp_err`` (from a flop, a cycle later) and arms the
error state. The descriptor stays at the head of the R descriptor queue,
which keeps every B descriptor behind it blocked, and the engine unpacks
nothing more. The records and B descriptors ahead of it still drain
normally. When no older record is in flight and no B descriptor is offered,
the error state is entered. In that cycle the expect queue is emptied, every
busy read tag that is not complete, held ones included, is marked complete
with an error, and the top level does the same for every write tag without a
B entry. A write whose W burst is still arriving then drops it, through the
same kill mask as after a flush. From then on the R descriptor queue, the B
descriptor queue and the data queue are emptied as fast as the staging
buffer offers them, and new requests are refused as with ``ls_failed``.
``ls_flush`` clears both states and wins over a verdict in its own cycle.

For example, two entries of four slots each under a follow count of 6 push
records of 4 and 2 slots. The second entry finds the count short, the first
read is held if its data was already written, and both reads end with
SLVERR when the state is entered, together with every other read and write
that had no response ahead of the descriptor.

Latency
-------

==========================================================  ================
Step                                                        Cycles
==========================================================  ================
AR accepted to ``as_ar_valid``                              1
last W beat accepted to ``as_aw_valid``                     1
AW taken to the first W slot offered                        3
flit on the bus to its slots leaving the staging buffer     2 when empty (3
                                                            for slots 8 to 14
                                                            of a flit)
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
Staging buffer in              8 slots a cycle, 15 a flit
Staging buffer out             8 slots a cycle, one descriptor
B entries                      1 a cycle
R entries                      1 a cycle
R data into the reorder RAM    one record (beat) a cycle, up to 5 slots
R beats to the host            1 a cycle
B responses                    1 a cycle
=============================  ============================================

Reads of 256 bytes in 64-byte beats need 4 R data slots and a twelfth of a
descriptor slot a cycle, about 4.1 slots a cycle, so the staging buffer
drains almost twice as fast as the port needs and the 448 response credits
cover about 109 cycles of credit round trip at the port rate.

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
staging buffer         8 banks of 56 x 128        57,344          ``abd_ram_1r1w``
reorder RAM            8 banks of 128 x 128       131,072         ``abd_ram_1r1w``
response RAM           512 x 64                   32,768          ``abd_ram_1r1w``
expect queue           16 x 14                    224             flops
W output queue         16 x 129                   2,064           flops
R data queue           16 x 128                   2,048           flops
RRESP gathering        64 x 64                    4,096           flops
other per-tag state    64 tags                    about 4,100     flops
=====================  =========================  ==============  =================

On ASAP7 the wrappers tile the reorder banks onto two ``fakeregfile_128x64``
each and the response RAM onto four, all at their full size. The staging
banks take two ``fakeregfile_64x64`` each, 16 in all, with 56 of 64 rows
used, and the W buffer takes sixteen ``fakeregfile_64x64`` with 8 of 64 rows
used. That is 20 ``fakeregfile_128x64`` and 32 ``fakeregfile_64x64``.

The staging buffer used to be 16 banks of 20 rows (32 macros at 20 of 64
rows), so that a whole flit landed in one cycle. Writing a flit over two
cycles halves the banks, because the receive check delivers a flit at most
every other cycle, and the eight slots a cycle that dispatch reads still
come from eight banks.

The W buffer is sized by its ports, not its contents. It writes a 128-byte
row every other cycle and the W sender reads a whole row in one cycle, so
that the packer can be offered eight slots. Both ports are 1,024 bits wide,
and with 64-bit register files that takes sixteen macros whatever the depth.
Rows of 64 bytes on eight macros would fill 16 rows, but the W sender could
then add only four slots a cycle to its queue, which keeps the offer at four
when the packer takes everything, and the tail of one burst and the first
beat of the next would need two row writes in one cycle. More burst buffers
would fill the rows but buy nothing, because four already keep W at one beat
a cycle. The ``fakeregfile_32x46`` shape would take 23 macros at 8 of 32
rows, smaller in footprint (about 2,350 against 3,750 um2) but seven macros
more, which the wrapper's per-macro charge rules out. As 8,192 flops with
their read multiplexers the buffer would be about as large as the macros, so
it stays as it is. It used to be two single-port banks of ``fakeram7_64x256``
(eight macros of about 1,560 um2 each at 4 of 64 rows), and the register
files are about a third of that area and remove the bank conflict.

Synthesis and timing
--------------------

The bridge is synthesized with its submodules kept, so that ABC maps each one
on its own. ``make -C syn synth-unit UNIT=abd_axi_slave CORES=2`` on this
version finished in about 38 minutes on a loaded machine. The table compares
it with the same target on the previous version, which had 16 staging banks
of 20 rows and the earlier malformed-descriptor handling, at the slow corner
(WC), 3.0 ns, before placement. Every path meets 3.0 ns.

==========================  =================================  =================================
Figure                      Previous version                   This version
==========================  =================================  =================================
cells                       240,283                            225,898
flops                       23,230                             24,110
macros                      20 ``fakeregfile_128x64``,         20 ``fakeregfile_128x64``,
                            48 ``fakeregfile_64x64``           32 ``fakeregfile_64x64``
area                        45,042 um2                         40,074 um2
worst setup slack           +244 ps, ``s_axi_awlen`` to        +270 ps, ``s_axi_awlen`` to
                            ``s_axi_awready`` (depth 20)       ``s_axi_awready`` (depth 18)
worst flop-to-flop slack    +607 ps, into the W buffer's       +625 ps, into the W buffer's
                            strobe summary                     strobe summary
==========================  =================================  =================================

The cells of each block in the two netlists are below.

=====================  ================  ============
Block                  Previous version  This version
=====================  ================  ============
``u_stage``            89,518            76,133
``u_wbuf``             61,094            61,035
``u_reorder``          54,900            53,684
``u_reorder.u_rq``     10,872            10,872
``u_reorder.u_tags``   9,009             9,046
``u_wtags``            8,955             9,111
top level and queues   5,935             6,017
total                  240,283           225,898
=====================  ================  ============

After the split into parts, the same target gives 232,578 cells and 24,492
flops with the same macros, and the worst path is still ``s_axi_awlen[3]``
to ``s_axi_awready``, now at +354.7 ps (depth 16). ABC maps each part on its
own, so nothing is shared or removed across a part boundary any more, and
the three blocks grew by about 7,600 cells together, most of it in the
reorder engine:

=============================================  ============  ===========
Block                                          Before split  After split
=============================================  ============  ===========
``u_stage``                                    76,133        77,440
``u_wbuf``                                     61,035        61,426
``u_reorder`` with ``u_rq`` and ``u_tags``     73,602        79,460
``u_wtags``                                    9,111         8,887
top level and queues                           6,017         5,365
total                                          225,898       232,578
=============================================  ============  ===========

The staging buffer lost 16 macros (about 3,670 um2) and 13,400 cells, because
its write and read rotations now span 8 banks instead of 16, while the seven
slots held for the second write cycle add 910 flops. The reorder block lost
the drop counts of the old malformed-descriptor handling and gained the held
mask and its counters, and came out 1,200 cells smaller. The staging buffer
and the W buffer are still mostly their rotation networks, which the
one-flit-in-two-cycles and one-beat-a-cycle rates need.

Verification
------------

The bound checkers ``abd_axi_slave_chk`` and ``abd_axi_slave_reorder_chk``
hold the handshake, queue and tag invariants and run in every test. The unit
tests are in ``dv/unit/axi_slave`` and were run with Verilator 5.052 and
``--assert``.

============================  ===============================================
Test                          What it covers
============================  ===============================================
``smoke``                     8 writes and 8 reads of 256 bytes
``random_traffic``            480 requests, every size and burst type,
                              unaligned starts, random strobes, far side out of
                              order across IDs, far-side error responses,
                              random flit timing, random W takes of up to 8
                              slots, B and R backpressure
``malformed_follow``          a follow count too small, too large, and on a
                              descriptor with no entry, in mixed traffic, each
                              followed by a flush and normal traffic
``malformed_first``           the first response slot after reset and after a
                              flush is an R descriptor with a wrong count
``malformed_mid_stream``      a wrong count after 25 good descriptors, with a
                              B descriptor right behind the bad one
``malformed_flit_boundary``   the bad descriptor ends its flit, or its R data
                              runs into the next flit
``malformed_held``            twelve single-slot reads on twelve IDs in one bad
                              descriptor, whose first reads have all their data
                              before the last entry is checked
``malformed_at_flush``        a flush in the cycle in which a malformed
                              descriptor is checked, then normal traffic
``same_id_same_address``      same-ID writes to one address, read back
``narrow_bursts``             256-byte bursts of every size, INCR, WRAP, FIXED
``local_errors``              every refused burst kind between same-ID traffic
``link_states``               training, retrain, failed training
``flush_outstanding``         three flushes with requests outstanding
``flush_mid_response``        link loss right after a flit that carries an R
                              descriptor and part of its data, four cuts
``reset_in_traffic``          reset in mid-traffic, quiet outputs, AW and AR in
                              the first cycle after reset
``read_port_rate``            stored reads leave one beat a cycle: one ID,
                              eight IDs, narrow, single-beat, WRAP and FIXED
``read_bandwidth``            cycles per 256-byte read, 540 ns round trip, 64
                              reads outstanding
``write_bandwidth``           cycles per 256-byte write, eight-slot W takes
``reorder_random``            reorder engine alone, interleaved tags
``reorder_one_id``            reorder engine, one ID, no backpressure
``reorder_expect_full``       reorder engine, R data held back until the
                              expect queue is full
``reorder_flush``             reorder engine, flushes in mid-traffic
============================  ===============================================

Every test passes. The far-side model sends each R descriptor with its
follow count and its data right behind it, as the flit format specification
requires, except in the ``malformed`` tests. There it gives one descriptor a
wrong count and still sends the true stream, and the slot classes come from
the receive check's parse of that stream, as on the link, so the bridge sees
R data taken for descriptors and the reverse. The testbench ends every
request whose response is not yet in the stream at that point with SLVERR,
and every request issued later until the flush, and checks
``as_rsp_err`` once per bad descriptor. Which requests end normally follows
from the stream alone, not from the design. The far side sends a flit every
other cycle at most, as the receive check does.

On the version before the response error state, ``malformed_follow``,
``malformed_first``, ``malformed_mid_stream`` and ``malformed_flit_boundary``
failed with OKAY responses where SLVERR was due. With the hold of completed reads removed, only
``malformed_held`` fails, and with B descriptors no longer waiting for the R
descriptors ahead of them, ``malformed_follow`` fails.
