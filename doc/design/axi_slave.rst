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
link never reorders.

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
row, so the RAM write port is never asked twice in a cycle, and the
accumulator is masked by the fill level instead of being cleared.

On the way, each beat's active strobes are OR-ed into a 256-bit packed
strobe vector, and the first and last strobed byte and a broken flag are kept
(a beat's run must start at its first byte and join the previous run). At
the last beat this gives the AW summary and the number of data and strobe
slots.

The AW sender offers the AW message of the oldest packed buffer. After the
packer takes it, the W sender reads the buffer's one or two rows into a
16-slot output queue (a row every other cycle, when the accumulator is not
writing) and then adds the strobe slots from flops. That sustains 4 slots a
cycle. A buffer is free again once its last row has been read.

Response path
-------------

The staging buffer is a ring of 320 slots in 16 register-file banks of 20
rows. An incoming flit's response slots are compacted (a prefix count over
the 15 slot classes) and written to consecutive banks, so a whole flit lands
in one cycle whatever its layout. The class of every stored slot is also kept
in flops. The dispatcher looks at the next four classes and reads as many
slots as fit in two small queues, a descriptor queue of 4 slots and an R data
queue of 8. A slot's credit is returned on ``as_rcv_free`` in the cycle it is
read.

The descriptor engine in the reorder block unpacks one entry a cycle. A B
entry goes straight to the write tags. An R entry reads its tag's burst state
(first lane, size, burst type, beats so far and packed bytes so far),
computes the beat's byte count, and pushes an expect record (tag, first slot,
slot count, last) for the R data slots that the beat completes. Records with
no slot are not pushed. RRESP is gathered eight beats to a row per tag and
written to a response RAM when the row is full or the beat is the last.

The data engine takes the head record and writes up to four of its slots a
cycle into the reorder RAM at the tag and packed slot index. Descriptors may
run ahead of their data by up to 256 records, which decouples the two
engines. When a record with the last flag is written, the tag is complete.

The reorder RAM is eight single-port banks, bank ``k`` holding the packed
slots ``k`` and ``k + 8`` of every tag. A beat never touches more than five
consecutive slots and a data write never more than four, so each touches
distinct banks. A write wins a bank over a read in the same cycle, which
keeps the R data path draining. The read side then waits a cycle.

The R output engine takes a ready head tag, reads each beat's window of up to
five slots, shifts it down by the byte offset of the beat within its first
slot, then shifts it up to the beat's first lane and masks the other lanes.
These are two pipeline stages after the RAM read. A 4-entry queue decouples
the pipeline from ``s_axi_rready``, and a beat is only issued when the queue
has room for everything in flight.

Latency
-------

==========================================================  ================
Step                                                        Cycles
==========================================================  ================
AR accepted to ``as_ar_valid``                              1
last W beat accepted to ``as_aw_valid``                     1
AW taken to the first W slot offered                        3
flit on the bus to its slots leaving the staging buffer     1 when empty
tag complete to ``s_axi_rvalid`` of its first beat          5
B entry unpacked to ``s_axi_bvalid``                        2
==========================================================  ================

Rates
-----

=============================  ============================================
Port or stage                  Peak rate
=============================  ============================================
W beats from the host          one beat a cycle
W slots to the packer          4 a cycle
Staging buffer in              15 slots a cycle
Staging buffer out             4 slots a cycle
Descriptor entries             1 a cycle
R data into the reorder RAM    4 slots a cycle, one record a cycle
R beats to the host            1 a cycle
B responses                    1 a cycle
=============================  ============================================

One entry a cycle matches the R port for narrow bursts, which have one entry
per beat. For 256-byte reads of 64-byte beats the limit is the sharing of the
reorder RAM banks between data writes and beat reads. The output engine picks
the next tag while the last beat of the current one issues, so it loses no
cycle between tags. The ``read_bandwidth`` test of ``test_axi_slave``
measures 6.5 cycles per read against the required 8.

Memories
--------

=====================  =====================  ==============  =================
Memory                 Shape                  Bits            Wrapper
=====================  =====================  ==============  =================
W burst buffers        8 x 1024               8,192           ``abd_ram_sp``
staging buffer         16 banks of 20 x 128   40,960          ``abd_ram_1r1w``
reorder RAM            8 banks of 128 x 128   131,072         ``abd_ram_sp``
response RAM           2048 x 16              32,768          ``abd_ram_sp``
expect queue           256 x 14               3,584           flops
per-tag state          64 tags                about 7,000     flops
=====================  =====================  ==============  =================

The response RAM fits ``fakeram7_2048x39`` with 23 bits unused. It is
single port, so a descriptor write wins over the read that the first beat of
each group of eight needs, and that beat waits a cycle. The other memories
have no exact ASAP7 macro. The reorder banks fit ``fakeram7_256x128`` with
half the rows unused, and the W buffer needs four ``fakeram7_64x256`` side by
side with 8 of 64 rows used. The staging banks are 1R1W and would have to be
built from three ``fakeregfile_32x46`` each. This is open, and no synthesis
has been run.

Timing
------

The bridge has not been through the project's synthesis flow. We made one
pre-placement estimate outside it (Yosys mapping to ASAP7 RVT cells at the
slow corner, RAM wrappers removed, then OpenROAD ``repair_design`` and
``repair_timing`` with wire-load parasitics and a 3.0 ns clock). It is not
reproducible from the repository and is no sign-off.

===========================  ===========  =======================================
Block                        Worst slack  Worst path
===========================  ===========  =======================================
``abd_axi_slave_stage``      -0.01 ns     ``ls_flush`` through the dispatch count
``abd_axi_slave_wbuf``       -0.31 ns     fill level register to the accumulator,
                                          about 570 loads unbuffered
``abd_axi_slave_reorder``    -0.43 ns     a select net of about 1,050 loads
                                          unbuffered
===========================  ===========  =======================================

The remaining violations sit on single high-fanout nets that the unplaced
repair could not buffer, behind at most a handful of logic levels, so we
expect placement-aware buffering or a duplicated select register to close
them. The paths with the most logic are the W packing step (a 64-way byte
shift, a 128-way byte shift and the accumulator mux in one cycle), the
staging write (prefix count of 15 classes and a 15-way select per bank
straight from ``rx_flit_*``) and the descriptor engine (a 64-way read of the
tag state, the byte count arithmetic and the write back). The head of the
expect queue is held in flops so that the data writes and the bank choice of
the output engine do not wait on the 256-way read of the queue.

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
                          random flit timing, B and R backpressure,
                          staging buffer full
``same_id_same_address``  same-ID writes to one address, read back
``narrow_bursts``         256-byte bursts of every size, INCR, WRAP, FIXED
``local_errors``          every refused burst kind between same-ID traffic
``link_states``           training, retrain, failed training
``flush_outstanding``     three flushes with requests outstanding
``reset_in_traffic``      reset in mid-traffic, quiet outputs, request in
                          the first cycle after reset
``read_bandwidth``        cycles per 256-byte read
``reorder_random``        reorder engine alone, interleaved tags
``reorder_one_id``        reorder engine, one ID, no backpressure
``reorder_far_ahead``     reorder engine, R data held back until the
                          expect queue is full
``reorder_flush``         reorder engine, flushes in mid-traffic
========================  ===============================================
