AXI master side design
======================

The master side is ``abd_axi_master`` and six submodules. It turns request
slots from the receive flit bus into AXI transactions on this die's master
port and turns the responses into a stream of response slots for the packer.
The rules it implements are in the AXI master side specification. This page
explains how the logic does it.

::

   rx flit bus ──► ingest ──┬─► AW queue (reqq) ─► AW issue ─► m_axi_aw
                            ├─► AR queue (reqq) ─► AR issue ─► m_axi_ar
                            └─► W buffer (wbuf) ─► prefetch queue, W beats (w) ─► m_axi_w
   m_axi_b ─► B FIFO ─► write ID lists (idq) ─┐
   m_axi_r ─► R FIFO ─► read ID lists (idq) ─► R packing (r) ─► data and descriptor queues (rsp) ─► packer

=========================  ==================================================
Module                     Job
=========================  ==================================================
``abd_axi_master``         ingest, issue, flush sequence, credits
``abd_axi_master_reqq``    AW and AR queues, two pushes a cycle
``abd_axi_master_wbuf``    320-slot W buffer in 16 single-port banks
``abd_axi_master_w``       prefetch queue, write beat rebuild, stale strobes
``abd_axi_master_idq``     outstanding transactions as per-ID lists
``abd_axi_master_r``       R beat packing into R data slots
``abd_axi_master_rsp``     response stream, B and R descriptors
=========================  ==================================================

Ingest
------

A flit is registered in the cycle after ``rx_flit_valid`` (stage 1). In stage
2 we pick the first two AW and the first two AR slots of the flit and push them
into their queues, and we line the W data slots up with their buffer banks.
Stage 2 also computes each AW's slot count (data slots plus strobe
slots) and its *end count*, the value of the running W slot counter at which
its data is complete. In stage 3 the W slots are written into the W buffer
and the written-slot counter advances. So
an AW is in its queue two cycles after its flit and its data is counted three
cycles after.

The counters (claims, written slots, freed slots) are 11 bits and compared
modulo 2048, which is safe because no two live values are more than 640 apart. The physical buffer position is kept separately as a slot index
from 0 to 319.

The W slots of a flit need not be contiguous, because a write run can come
twice in one flit with another run between. We first compact them to the
bottom of the flit and then rotate them by the buffer write position
(``wr_pos_reg`` mod 16), so that the slot for bank ``b`` ends up in lane
``b``. A W slot with ``g`` other slots below it moves down by ``g``. The
move is done in four steps of 1, 2, 4 and 8 places, each taken when the
matching bit of ``g`` is set. Taking the small steps first means that two W
slots never want the same place, so each step is one 2:1 multiplexer per bit.
For example, with W slots in places 2, 3 and 9 (``g`` of 2, 2 and 7), the
first step moves only the slot in place 9 to place 8, the second moves all
three down by 2 (to 0, 1 and 6) and the third moves the last one to 2. The
rotation is four more steps, so a W slot passes through eight multiplexers
where a free selection would need a 15-way one for every bank.

Request queues
--------------

``abd_axi_master_reqq`` is a 32-entry flop queue that takes two entries a
cycle. Entries alternate between an even and an odd bank, so the two pushes
of one cycle always go to different banks. An AW entry holds the slot bits
127:4 and the data slot count (129 bits), an AR entry the slot bits 110:4 (107
bits). Each entry also has its end count and an *old* bit that the flush
sequence sets. Because the two pushes of a cycle always go to different
banks, each bank has a single write port that takes whichever push falls in
it.

An AW is issued when it is at the head, its end count has been reached, the
AW output register is free, the W job FIFO has room and the write ID lists
have a free entry. Issue loads the AW output register, pushes a job for the W
side and allocates an ID list entry, all in one cycle, so AWVALID rises in the
next cycle. ARs are issued the same way without the data condition. Both
issue paths sustain one request a cycle.

W buffer and write beats
------------------------

The W buffer is 16 banks of ``abd_ram_sp``, each 20 rows of 128 bits (40,960
bits in all). Slot ``s`` is in bank ``s mod 16``, row ``s/16``. Ingest stage 2
already knows the buffer position of the flit's first W slot, so it places
each W slot in the lane of its bank, and the banks need no rotation. A cycle
either writes the W slots of one flit (up to 15 consecutive slots)
or reads up to 16 consecutive slots, so no bank sees two accesses in a cycle
and a single port per bank is enough. Writes always win. Flits arrive at most
every other cycle (the bound checker asserts it), so at least every other
cycle is free for a read, and a read of 16 slots in half the cycles is twice
the 4 slots a cycle that 64-byte beats use. A slot is read only after the
cycle in which it was written.

``abd_axi_master_w`` reads the buffer in stream order, whatever the bursts,
into a 32-slot prefetch queue in flops. Stream slot ``c`` goes to queue entry
``c mod 32``. Because 320 is a multiple of 32 that is also its buffer
position mod 32, so bank ``b`` only ever feeds entries ``b`` and ``b+16`` and
no rotation is needed on the way in. On the way out the queue is read as 16
lanes of two rows. Every lane presents its oldest slot (the second row for
lanes below the head's lane), and one rotation by the head's lane puts the
five window slots in order. Three 11-bit counts track the stream:
*fetched* (read requested), *landed* (in the queue) and *consumed* (popped
by the beat sequencer). A read takes ``min(16, written - fetched, room)``
slots, where ``room`` is 32 less the slots fetched and not yet consumed.

The sequencer takes the issued bursts from a 4-deep job FIFO. A burst starts
once all its data and strobe slots have landed, which costs nothing for
bursts that are already complete in the buffer when their AW is issued. Its
first beat then loads the strobe slots, if any, from the queue entries right
after its data into a 256-bit register. For each beat the sequencer takes the
five queue entries from the head, steps the beat address (INCR, WRAP or FIXED)
and the packed byte count, and pops the slots the beat has finished; the last
beat pops the rest of the burst with its strobe slots. The next job is loaded
in the cycle of the last beat, so bursts follow each other without a gap.

Stage 1 shifts the window down by the byte offset inside the first slot
(0 to 15 bytes), zeroes bytes past the beat's byte count, and computes the
strobe of each packed byte, from the AW's first and last byte or from the
strobe register. Stage 2 shifts data and strobes up to the beat's first byte
lane. Beats then wait in a 4-deep output FIFO. The sequencer only issues a
beat when the FIFO, the two stages and the new beat fit in four entries, so
nothing is ever dropped. A job frees its slots (credits) when its last beat is
issued. With ``m_axi_wready`` high, 64-byte beats leave at one a cycle.

Stale bursts after a flush are handled at the output. A counter of beats owed
by issued bursts is copied into a stale counter at the flush, less the beat
that is presented at that moment, and while it is non-zero the strobes of the
FIFO head are forced to zero. The presented beat is excluded because AXI does
not let its payload change while it waits.

ID lists
--------

``abd_axi_master_idq`` has 64 entries of (valid, ID, tag, drop, head, more,
next), 24 bits each.
The entries of one ID form a linked list in issue order. An allocation takes
the lowest free entry, finds the tail of its ID by comparing all 64 entries in
parallel, and links behind it. A lookup compares the response ID with every
head entry, which hits exactly one entry, and a retire makes the next entry of
that ID the head. When the tail is retired in the same cycle as a new entry of
its ID is allocated, the new entry becomes the head directly. A flush sets the
drop bit of every valid entry, and responses of drop entries are consumed
silently. Entries are indexed by position, not by tag, so an old transaction
and a new one with the same tag never collide.

R packing
---------

``abd_axi_master_r`` takes R beats from a 2-entry input FIFO. In stage 0 it
looks up the beat's transaction, reads that transaction's beat state (current
address, packed byte count, size, burst, length, 34 bits per entry in flops)
and steps it, and it starts a read of the transaction's partial slot. The
partial slots are a 64 x 128 ``abd_ram_1r1w`` indexed by ID list entry. In
stage 1 the beat's active bytes are shifted down from their lane to byte 0,
the bytes past the beat's byte count are cleared, and a second shifter moves
them up by the partial slot's fill (0 to 15 bytes) into a five-slot window.
The window is ORed with the kept bytes of the partial slot, and every
completed slot is handed on with the beat's descriptor entry. The new
partial slot is the first window slot that is not complete, picked by the
number of completed slots. The new partial slot is written
back. When two beats of one transaction come in back-to-back cycles, the read
of the second one sees the old value, so stage 1 takes the value written in
the previous cycle from a bypass register instead.

Stage 0 takes a beat when the data queue has room for it after the beat in
stage 1: that beat is charged its exact slot count (registered in stage 0)
and the new one the most a beat can complete, 5. It also needs at most 3
entries of the descriptor queue in use. With the packer taking what is
offered, 64-byte beats at one a cycle never stall ``m_axi_rready``.

Response stream
---------------

``abd_axi_master_rsp`` keeps R data slots and descriptors apart: a 32-slot
data queue and an 8-entry descriptor queue, both in flops. The data queue is
built as eight lanes of four rows, and queue slot ``n`` is in lane ``n mod 8``
and row ``(n / 8) mod 4``. The up to five slots of a beat go to consecutive
lanes from the tail's lane, so each lane selects one of five inputs and
writes it into one row. On the read side every lane presents its oldest slot,
and a rotation by the head's lane puts the eight lanes in queue order for the
offer. An R descriptor is
built in a register while the data slots of its beats go into the data queue.
It is sealed, with its follow count, and pushed into the descriptor queue when
it has 12 entries, when 16 or more data slots follow it, or in the first cycle
without a beat. At that point all of its data is already queued. B responses
collect in a separate register that joins the descriptor queue when it holds
15 entries or has waited 16 cycles.

The offer merges the two queues. A 6-bit count holds the data slots still owed
by the last descriptor taken, and those are offered first. If they fit in the
eight offered slots, the descriptor at the head of the descriptor queue comes
next, followed by as much of its data as fits. At most one descriptor is
offered per cycle, which keeps every offered slot a choice of three (owed
data, the descriptor, or data one place back). When the packer takes the
descriptor, the count becomes its follow count less the data taken with it.

For example, with 3 slots owed and a descriptor of 16 at the head, the offer
is 3 data slots, the descriptor and 4 of its data slots. If the packer takes
all eight, 12 are owed in the next cycle and the next offer is 8 data slots.

The thresholds trade descriptor overhead against latency. A stream of
256-byte reads needs one descriptor slot per read, about 6% of the response
stream, and the first beat of a lone burst waits four cycles for its
descriptor.

Flush sequence
--------------

On ``ls_flush`` the ID lists mark every entry dropped, both response queues,
the owed count and the descriptors being built are emptied, the R pipeline
drops the beats it holds, and the W side starts masking and stops reading the
buffer. The request side needs a few cycles more, because flits
of the old link can still be in stages 1 to 3. A small state machine waits 3
cycles, then marks every queued AW and AR old and registers how many queued
AWs have complete data (a parallel compare of all 32 end counts with the
written counter, counted). In the next cycle it truncates the AW queue to that
prefix and moves the written counter, the claim counter and the buffer write
position back to the end of the last kept AW, or to the end of the last issued
AW when none is kept. Slots that the prefetch queue has already read past that
point are dropped with them (fetched and landed move back). Issue resumes 6
cycles after the pulse.

Memories
--------

==========================  ===============  ==========  =========================
Memory                      Shape            Bits        Wrapper
==========================  ===============  ==========  =========================
W buffer                    16 x 20 x 128    40,960      ``abd_ram_sp``, per bank
R partial slots             64 x 128         8,192       ``abd_ram_1r1w``
AW queue                    2 x 16 x 129     4,128       flops, two banks
AR queue                    2 x 16 x 107     3,424       flops, two banks
W prefetch queue            16 x 2 x 128     4,096       flops, 16 lanes
R data queue                8 x 4 x 128      4,096       flops, eight lanes
Descriptor queue            8 x 128          1,024       flops
R beat state                64 x 34          2,176       flops
ID lists                    2 x 64 x 24      3,072       flops
==========================  ===============  ==========  =========================

The W buffer banks are single-port RAMs, so a bank is either written or read
in a cycle, which the write-wins schedule above guarantees. No RAM is read
and written in one cycle except the R partial slots, which sit behind the
1R1W wrapper.

Size and timing
---------------

``make -C syn synth-unit UNIT=abd_axi_master CORES=2`` synthesizes the unit on
its own with the ORFS synthesis step (``SYNTH_HIERARCHICAL=1``) and times it
in OpenSTA at the slow corner, 3.0 ns, before placement, with ``rst_n``
untimed and the port budgets of ``syn/abd.sdc``. It maps to 271,916 cells,
32,487 of them flops, plus 32 ``fakeram7_128x64`` macros (the W buffer banks,
two per bank) and 2 ``fakeregfile_64x64`` (the R partial slots). No path
fails.

===============================================  ==========
Path                                             Slack
===============================================  ==========
``ls_flush`` to ``am_rcv_free`` (port to port)   +728 ps
input port to register (``ls_flush`` to the      +951 ps
stale-beat counter)
register to register, flit types to AW end       +995 ps
counts (ingest stage 2 into the AW queue)
===============================================  ==========

The netlist has no buffer trees yet, so nets with thousands of sinks (the
stage enables of the 640-bit W window and of the response queues) will cost
some of this margin after placement. Placement and routing have not been run.

The table below splits the cells by submodule. The ORFS column comes from the
run above. The generic column is a quick Yosys count (``read_slang`` with
``--keep-hierarchy``, ``synth -run :fine``, ``memory_map`` and ``techmap``,
the RAM wrappers as black boxes, no ABC), which we use while designing
because it takes minutes rather than most of an hour. The earlier version,
before the changes to the response path, W window and ingest described on
this page, mapped to 335,519 ORFS cells and 31,992 flops.

=============================  ============  ============  ============
Submodule                      Generic       Generic       ORFS cells
                               before        now           now
=============================  ============  ============  ============
``abd_axi_master`` (ingest,    54,303        36,675        51,510
issue, credits)
``abd_axi_master_r``           210,132       12,724        22,934
``abd_axi_master_rsp``         30,301        26,399        42,573
``abd_axi_master_w``           40,557        36,021        67,789
W output FIFO (``u_w.u_out``)  4,092         4,092         11,988
``abd_axi_master_reqq`` (AW)   13,857        13,855        27,915
``abd_axi_master_reqq`` (AR)   12,427        12,425        23,891
``abd_axi_master_idq`` (two)   16,716        16,716        17,838
other FIFOs and W buffer       3,100         3,100         5,478
total                          385,485       162,007       271,916
=============================  ============  ============  ============

The small FIFOs of W jobs and B responses are counted with their parents in
the ORFS column and under other FIFOs in the generic one.

The R packing loop was nearly all of the old size. It placed each of the 64
beat bytes at a variable position with a compare per byte and position,
which the shifter pair replaces. The ORFS count falls by less than the
generic one because every flop with an enable maps to the flop and three or
four gates in ASAP7, and the unit still keeps about 32,000 flops, most of
them in the AW and AR queues, the W prefetch queue, the response queues and
the ingest stages. Moving the AW and AR queues into 1R1W register files with
a registered head would be the next step. It would cost one cycle from a
request's arrival to its issue.

Measured results
----------------

The rates come from ``dv/unit/axi_master/test_axi_master.py``. The
``throughput`` test runs 128 writes, then 128 reads, each 256 bytes as four
64-byte beats, with the AXI slave always ready and answering one beat a
cycle, the packer taking every offered slot and a flit every two cycles. The
write figure is the span from the first W beat to the last, and the read
figures the span from the first R beat taken to the last R beat taken (in)
and from the first response slot taken to the last (out), each divided by 128.

========================================  =========  ======
Figure                                    Target     Result
========================================  =========  ======
cycles per 256-byte write                 4          4.00
cycles per 256-byte read, R beats in      4          4.03
cycles per 256-byte read, slots out       4          4.02
R descriptor slots per 256-byte read                 1.00
B descriptor slots per write                         0.21
cycles with RVALID high and RREADY low    0          0
========================================  =========  ======

The target of 4 cycles is 64 bytes a cycle, 21.3 GB/s at 333 MHz. The
``line_rate_reads`` test reads 600 bursts of every size and burst type with
the slave answering one beat a cycle and never sees ``m_axi_rready`` low.
``line_rate_writes`` sends 64 bursts of one to four 64-byte beats and
measures 161 beats in 161 cycles with full strobes, 161 in 162 with a strobe
range and 149 in 151 with strobe slots.

Tests
-----

The unit testbench is ``dv/unit/axi_master`` (``python -m pytest
unit/axi_master`` from ``dv``). A Python model of the far slave side packs
AW, AR and W slots from the flit format specification, tracks credits from
``am_rcv_free``, and parses the response stream by its follow counts, so a
data slot out of place, a wrong follow count or a wrong ``am_rsp_rdata`` flag
fails at once. The AXI side is a Python slave that completes different IDs
out of order and interleaves R beats, or cocotbext-axi ``AxiRam``. The bound
checkers of all five checked modules run in every test.

=================================  ================================================
Test                               Covers
=================================  ================================================
basic_full_lines                   256-byte writes and reads, no backpressure
every_size_and_burst               sizes 1 to 64 bytes, INCR, WRAP and FIXED,
                                   unaligned
strobe_kinds                       full, range, scattered and empty strobes
random_traffic                     2,000 random requests, six IDs, random
                                   backpressure on every channel, SLVERR, DECERR
                                   and EXOKAY
same_id_stress                     400 requests on two IDs
flush_case_two                     flush with an issued AW, a complete queued AW
                                   and an incomplete one
flush_random                       ten flushes at random points of random traffic
reset_under_traffic                reset in mid-traffic, a flit in the first cycle
                                   after
reset_at_line_rate                 the same with R and W at one beat a cycle
outstanding_limit                  64 writes and 64 reads open, flush, new
                                   requests wait
buffers_full                       AR queue and W buffer filled to their credit
                                   limits
axi_ram_slave                      writes and reads through ``AxiRam``
line_rate_reads                    600 reads of every size and burst type, R one
                                   beat a cycle, no RREADY stall
line_rate_writes                   W one beat a cycle from the buffer, three
                                   strobe kinds
line_rate_backpressure             1,500 requests at line rate, random stalls on
                                   every channel, packer pauses of 150 cycles
flush_between_descriptor_and_data  the packer holds an R descriptor without its
                                   data at the flush, the stream restarts at a
                                   descriptor
flush_mid_burst                    six flushes with a W burst and an R burst half
                                   through
throughput                         the measured results above
=================================  ================================================

At the top level the unit is exercised by ``dv/top/test_top_axi.py``,
``test_top_axi_errors.py``, ``test_top_axi_random.py`` and
``test_top_rate.py``. On the current design all of them pass except
``test_top_write_bandwidth``, which is an expected failure (63.9 bytes a
cycle against the 64 of the target). ``test_top_read_bandwidth`` measures
64.0 bytes a cycle (21.33 GB/s) with an unloaded read round trip of 180
cycles.
