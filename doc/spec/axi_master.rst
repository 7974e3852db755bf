AXI master side
===============

The master side carries out, on this die's AXI4 master port, the requests
that the far die's slave side sends over the link, and it sends back their
responses. AW and AR messages and W data arrive as slots on the receive flit
bus. Each request is issued on ``m_axi_*`` with the original ID and every AXI
field unchanged, the write beats are rebuilt from the packed W data, and the
B and R responses go back to the packer as one ordered stream of response
slots that name the far die's tags. The slot layouts are those of the flit
format specification (Control slots, Packed bursts). This page gives the rules
at the unit's ports.

Requests
--------

The unit takes, from every ``rx_flit_valid`` cycle, the slots classed
``AW``, ``AR`` and ``WDATA`` in slot order. A flit holds at most two AW and
two AR slots. The unit can take a flit in every cycle, the bus cannot be
stalled, and credits guarantee room: 32 AW messages, 32 AR messages and 320 W
data slots (strobe slots count as data slots).

W data slots form one stream in AW order. The unit does not need an AW before
its data: slots may arrive in an earlier flit than their AW, in the same flit
on either side of it, or later. The write burst of an AW with ``T`` packed
bytes takes the next ``ceil(T/16)`` slots of the stream, followed by
``ceil(T/128)`` strobe slots when AW bit 127 is set. ``T`` is computed from the
AW as the flit format defines it. The far slave side never sends a burst with
``T`` over 256, a WRAP burst with an unaligned address, or a burst that
crosses 4 KB, and the unit does not check for them.

Issue order
-----------

AWs are issued in arrival order and ARs in arrival order. The two streams are
independent, so a read may pass an earlier write and the other way round,
whatever their IDs or addresses. That is the ordering AXI gives to a master
that issues on two channels, and the far die's slave side relies on no more.

An AW is issued only when all its W data and strobe slots are in the buffer.
Its W beats follow on ``m_axi_w*`` in AW order. Beats may be presented before
the AW handshake has completed, as AXI allows. At most 64 writes and 64 reads
are outstanding on ``m_axi_*`` (issued and without a B response or last R
beat). When 64 are outstanding the next request waits. A burst issued before a
link flush keeps its place in this count until it completes.

Every AW and AR field (ID, address, length, size, burst, lock, cache, prot,
QoS, region) is issued exactly as it arrived.

Write beats
-----------

Beat ``n`` of a burst with beat size ``S`` and beat address ``A(n)`` (AXI
rules for INCR, WRAP and FIXED) carries the packed bytes
``P(n-1)`` to ``P(n)-1`` on byte lanes ``A(n) mod 64`` upwards, where ``P(n)``
counts the packed bytes up to and including beat ``n``. Lanes outside that
range have strobe 0 and undefined data. The strobe of the lane that carries
packed byte ``j`` is:

* with AW bit 127 clear, 1 when ``first <= j <= last`` (AW bits 118:111 and
  126:119), else 0;
* with AW bit 127 set, bit ``j mod 128`` of strobe slot ``j/128``.

For example, an INCR burst of two beats of 4 bytes at address 0x1006 has
packed bytes 0 and 1 on lanes 6 and 7 of beat 0 and packed bytes 2 to 5 on
lanes 8 to 11 of beat 1. With ``first = 1`` and ``last = 4`` the strobes are
``0x80`` and ``0x700``.

Responses
---------

Each B response and each R beat is mapped to a tag through a list per AXI ID
of the outstanding transactions of that direction in issue order. AXI keeps
responses of one ID in order, so the oldest transaction of the response's ID
is the one it belongs to. Responses of different IDs may come in any order and
R beats of different IDs may interleave. BRESP and RRESP pass through
unchanged, so SLVERR, DECERR and EXOKAY reach the far die as the slave gave
them. A B response or R beat whose ID has no outstanding transaction violates
AXI. It is taken and dropped, and the bound checker flags it.

The response stream offers up to eight slots a cycle on ``am_rsp_slots``
(slot ``k`` in bits ``128*k+127:128*k``) with ``am_rsp_count`` (0 to 8) and a
bit per slot in ``am_rsp_rdata`` that is set exactly for the offered R data
slots. The packer takes the first ``pk_rsp_take`` of them. ``am_rsp_count``,
the slots and the flags never depend on ``pk_rsp_take`` in the same cycle.
The stream carries three kinds of slot, laid out as the flit format
specification gives them (Control slots, Packed bursts):

* B descriptor slots, 1 to 15 entries of (tag, BRESP);
* R descriptor slots, 1 to 12 entries of (tag, RRESP, RLAST), one per R beat,
  with the follow count in bits 121:116 and bits 127:122 zero;
* R data slots, 16 consecutive packed bytes of one read tag, the final slot of
  a burst padded with zeros.

The stream obeys these rules, which are what the far receiver's parse relies
on:

* The first slot after reset or a flush is a descriptor.
* The follow count of an R descriptor is the number of R data slots that its
  entries complete by the R-data rule of the flit format specification, 0 to
  60. Exactly that many R data slots come right after it, in entry order, and
  the slot after them is a descriptor. A B descriptor is never placed inside
  the data of an R descriptor.
* B entries are in the order the responses were accepted on ``m_axi_b*`` and
  R entries in the order the beats were accepted on ``m_axi_r*``, so within
  one tag the R entries are in beat order and its R data slots in packed-byte
  order. RLAST in an entry is the RLAST of the AXI beat.

The order of B descriptors relative to R groups and of different tags is
free, and so is how many entries share a descriptor. The design seals an R
descriptor once 16 data slots follow it, so reads of 256-byte bursts cost one
descriptor slot per burst, and a descriptor waits at most a few cycles for
its beats.

Rates
-----

The unit accepts one R beat a cycle. ``m_axi_rready`` is low only while the
response queues are close to full, which happens only while the packer takes
the stream more slowly than it fills (for example when the response class has
no credits). ``m_axi_bready`` is low only while 15 B entries wait for a
descriptor. While the packer takes every slot offered, 256-byte reads of four
64-byte beats arriving at one beat a cycle leave as 17 slots per burst (one
descriptor, 16 data slots) at the same rate, so the unit sustains 64 bytes a
cycle (21.3 GB/s at 333 MHz) of reads.

The response class has 448 slots of receive buffer at the far slave side.
Reads at 64 bytes a cycle use 4.25 slots a cycle, so a credit round trip of up
to 105 cycles (the link's is about 55 to 70) keeps the stream going without a
credit stall.

Once every W data and strobe slot of an issued burst is in the W buffer, its
beats are presented on ``m_axi_w*`` one a cycle while ``m_axi_wready`` is
high, and the next issued burst follows without a gap when its slots are in
the buffer too. Writes of 256-byte bursts therefore also sustain 64 bytes a
cycle.

Credits
-------

``am_rcv_free`` reports units freed in each cycle: bits 3:0 AW messages, bits
7:4 AR messages, bits 11:8 W data slots. ``am_rcv_used`` reports the units
held: bits 9:0 AW, bits 19:10 AR, bits 29:20 W data slots. An AW or AR message
is freed in the cycle it is issued. The slots of a write burst are freed when
its last beat has been read from the buffer, which is before that beat is
accepted on ``m_axi_w*``. At most 15 slots are reported in a cycle, and the
rest follow in later cycles. In every cycle ``am_rcv_used`` counts exactly the
units that have been received and not yet reported free, less units discarded
by a flush, so ``size - am_rcv_used`` is always the number of units that the
sender may still be owed.

Link flush
----------

``ls_flush`` is a one-cycle pulse when the link is lost. The far die's slave
side has then forgotten every tag, so the unit:

1. drops every response of a transaction that arrived before the flush. Such
   responses are taken from ``m_axi_b*`` and ``m_axi_r*`` as usual and never
   reach the response stream. The response stream itself is emptied in the
   flush cycle, including slots already offered but not taken and the R data
   still owed to a descriptor that the packer has already taken, so the
   stream restarts at a descriptor. ``am_rsp_count`` is 0 in the cycle after
   the flush;
2. finishes every write burst issued before the flush (its AW has left the
   queue, whether or not the AW handshake is done). Every beat of such a burst
   that is presented on ``m_axi_w*`` for the first time after the flush cycle
   has all strobes low. A beat already presented with ``m_axi_wvalid`` high in
   the flush cycle keeps its strobes, because AXI does not allow it to change;
3. keeps each AW still in its queue whose W data is complete, and issues it
   later with its own data and strobes. Its response is dropped as in step 1.
   ARs still in their queue are kept and issued in the same way;
4. discards the first AW in the queue whose W data is incomplete, every AW
   behind it, and every W data slot that arrived after the data of the last
   kept AW. W data of the next link therefore starts at a burst boundary.

Because W data arrives in AW order, the AWs kept in step 3 are always a
prefix of the queue. Steps 3 and 4 take 6 cycles after the flush pulse, during
which nothing is issued. A flit in the flush cycle itself still counts as
received before the flush. Flits in the 5 cycles after it are ignored, and
none is expected there, because the link is down until the next training
completes. The discarded
units are not reported on ``am_rcv_free``, and ``am_rcv_used`` falls by them
when step 4 completes.

For example, with AW1 issued and two of its four beats accepted, AW2 complete
in the queue and AW3 with 5 of its 16 slots received, a flush lets the last
two beats of AW1 go out with strobes 0, issues AW2 with its data, removes AW3
and its 5 slots, and drops the B responses of AW1 and AW2.

Reset
-----

While ``rst_n`` is low ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``,
``m_axi_bready``, ``m_axi_rready`` and ``am_rsp_count`` are 0. Reset clears
every queue, the W buffer pointers and the outstanding lists. Transactions
outstanding on ``m_axi_*`` when reset is asserted are forgotten, so the AXI
slave must be reset with the adapter. A flit on the receive bus in the first
cycle after reset is taken.

``ls_link_up`` is not used by this unit.
