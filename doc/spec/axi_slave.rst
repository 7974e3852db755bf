AXI slave-side bridge
=====================

The slave-side bridge is the AXI4 slave port of the adapter (``s_axi_*``).
It gives every request a tag, sends it across the link as an AW or AR message
with its original ID, stores and packs the write data, and turns the
responses that come back into B and R transfers in AXI order. Read tags and
write tags are separate spaces of 64 each. All message, slot and header
layouts are those of the flit format specification (sections Control slots
and Packed bursts).

Accepting requests
------------------

``s_axi_arready`` and ``s_axi_awready`` never depend on the request on the
other channel. They are high in a cycle exactly when every condition of the
table holds.

=========================  ==================================================
Channel                    Conditions
=========================  ==================================================
AR                         ``rst_n`` high, ``ls_flush`` low, ``ls_failed``
                           high or (``ls_link_up`` high and ``ls_retrain``
                           low), a read tag free, fewer than 4 AR messages
                           waiting for the packer
AW                         the same link conditions, a write tag free, fewer
                           than 8 accepted AWs queued behind the one whose W
                           beats are being taken, and,
                           for a burst that will be sent, one of the four
                           256-byte burst buffers free
=========================  ==================================================

So requests wait while the link trains or retrains, and they are accepted
and answered at once while training has failed. The tag number given to a
request is the lowest free one in this implementation, but a testbench should
only rely on two rules: no two outstanding requests of one kind share a tag,
and a tag is not reused before the response of its previous request has been
handed to the AXI output stage.

``s_axi_wready`` is high while an accepted AW is waiting for W beats. Every
AW passes through a job queue of eight entries before its W beats are taken,
so up to nine AWs can wait for W data, and on an idle W channel ``s_axi_wready``
rises in the second cycle after the AW handshake. W beats
are matched to accepted AWs in order, and a burst ends after AxLEN+1 beats.
WLAST is not used (the bound checker flags a WLAST that disagrees with the
count).

Refused bursts
--------------

A request that matches a row of the table is answered locally with SLVERR
and nothing is sent for it. ``S`` is ``2^AxSIZE`` and the start address
``A`` is taken modulo 4096.

==================================================  ===========================
Condition                                           Example
==================================================  ===========================
``ls_failed`` high when the request is taken        any request
response error state when the request is taken      any request (section
                                                    Malformed R descriptors)
``(AxLEN + 1) * S > 256``                           AxLEN 4, AxSIZE 6 (320
                                                    bytes)
INCR with ``(A - A mod S) + (AxLEN + 1) * S``       address 0xFC0, 2 beats of
greater than 4096                                   64 bytes
AxSIZE greater than 6                               128-byte beats on the
                                                    64-byte bus
AxBURST = 3                                         reserved burst type
WRAP with AxLEN not 1, 3, 7 or 15, or with          3-beat WRAP, or WRAP at
``A mod S`` not zero                                0x104 with 8-byte beats
FIXED with AxLEN greater than 15                    17-beat FIXED
==================================================  ===========================

A refused write still takes its AxLEN+1 W beats and drops them, and its B
(SLVERR) comes after the last of them. A refused read returns AxLEN+1 beats
with RRESP SLVERR, all data zero and RLAST on the last beat. Both are ordered
behind earlier responses of the same ID like any other response.

Messages to the packer
----------------------

Every accepted read that is not refused puts one AR message into a queue of
four, in acceptance order. The message is a control slot of type AR with the
read tag, the original ARID and every AR field unchanged. Bits 127:111 are 0.

A write is sent only once its whole W burst has been taken. Its AW message
then carries the write tag, the original AWID, every AW field unchanged, and
the strobe summary of the packed burst. AW messages are offered in acceptance
order. ``as_aw_valid`` and ``as_ar_valid`` stay high with a stable slot until
the packer takes the message, except across ``ls_flush``.

Packing follows the flit format specification (section Packed bursts). Beat
``n`` contributes the bytes of its active lanes, from lane ``A(n) mod 64`` to
the end of its ``S``-byte container, and strobes of other lanes are ignored.
With ``T`` packed bytes the burst has ``ceil(T/16)`` data slots, the last one
padded with zero bytes. The strobe summary is:

* strobes of the packed bytes form one contiguous run from byte ``f`` to byte
  ``l``: AW first = ``f``, last = ``l``, strobe bit 0, no strobe slots;
* otherwise, including a burst with no strobe set: first = last = 0, strobe
  bit 1, and ``ceil(T/128)`` strobe slots follow the data slots, bit ``j`` of
  the strobe slots being the strobe of packed byte ``j`` and bits ``T`` and up
  being 0.

For example a 4-beat INCR of 64-byte beats at 0x1010 has 48 active bytes in
beat 0 and 64 in the others, so ``T`` is 240 and the burst takes 15 data
slots. With every active strobe set its AW says first 0, last 239.

The W slots of a burst are offered only after its AW message has been taken,
and bursts follow each other in AW order with no gap in the slot stream.
``as_w_count`` offers up to eight slots, ``as_w_strobe[i]`` marks offered
slot ``i`` as a strobe slot, and the offer never shrinks except by
``pk_w_take`` or a flush.

W beats are taken at one a cycle while AWs are waiting, bursts back to back,
and with the packer taking every offered slot the W slots of 256-byte bursts
leave at least as fast as their beats arrive, so writes run at the port rate
of 64 bytes a cycle.

Responses from the link
-----------------------

The bridge takes the slots of ``rx_flit_valid`` flits whose class is
``BDESC``, ``RDESC`` or ``RDATA``, in slot order, into a staging buffer of
``ABD_RSP_SLOTS`` (448) slots. Other slots are ignored. The buffer is credited
in slots (credit class response): ``as_rcv_used`` is the number of slots it
holds and ``as_rcv_free`` the number that leave it in the current cycle (0 to
8), which are returned as credits. After reset and after ``ls_flush`` the
buffer is empty. The far side must never have more than 448 response slots
outstanding.

Slots are read in arrival order, which is the order of the response stream.
A B descriptor entry completes the write with its tag and BRESP. An R
descriptor entry belongs to the next beat of its read tag, and the R data
slots that the beat completes (flit format specification, Packed bursts)
follow the descriptor in entry order. The R data slots that follow an R
descriptor are exactly its follow count, because that count is how the
response stream is parsed. A descriptor slot with count 0 and follow count 0
is skipped. Entries for a tag that is not outstanding, or beyond AxLEN+1
beats, are protocol errors of the far side and their outcome is undefined.

Malformed R descriptors
-----------------------

An R descriptor is malformed when its follow count differs from the number
of R data slots that its entries complete, or when it has no entry and a
follow count other than 0. This is a fault of the far side, and the bridge
cannot contain it to the reads that the descriptor names. The receive check
has already split the response stream by that count (flit format
specification, Response stream parse), so behind a malformed descriptor R
data may have been taken for descriptors and descriptors for R data. We
therefore stop using the response stream at the first malformed descriptor.
The bridge finds it at its last entry, pulses ``as_rsp_err`` for one cycle,
enters the response error state and ends every request that depends on the
stream as in the table.

==================================================  ===========================
Request                                             Outcome
==================================================  ===========================
read whose R data all arrived ahead of the          returned normally, with
malformed descriptor in the response stream         its data and RRESP
every other read outstanding, including every       AxLEN+1 beats of SLVERR,
read that the descriptor names                      zero data, RLAST on the
                                                    last
write whose B entry arrived ahead of the            its BRESP
malformed descriptor
every other write outstanding                       SLVERR, after its last W
                                                    beat
read or write accepted in the response error        refused as in the table of
state                                               section Refused bursts
==================================================  ===========================

"Ahead" means earlier in the response stream, whatever the timing, so the
outcome of every request follows from the stream alone. B descriptors are
applied in stream order with R descriptors, which means a B descriptor waits
until every R descriptor ahead of it has been checked. A read is never
returned before the descriptor that completes it has been checked, so no
beat of a read that the malformed descriptor names has reached the host.

The outstanding requests are ended a few cycles after the check, once
everything ahead of the descriptor has been applied. Requests whose AW, AR
or W slots were waiting for the packer by then are still sent, because the
packer must see whole bursts, but a write whose W burst is still arriving is
not sent and its remaining W beats are taken and dropped. So, as after a
flush, SLVERR does not mean that the far memory did nothing.

In the response error state every response slot that reaches the bridge is
taken and dropped, and its credit is returned on ``as_rcv_free`` as usual.
Nothing is parsed, so ``as_rsp_err`` pulses once for each entry into the
state and not for later malformed descriptors. Responses still leave in
per-ID order, every outstanding request gets exactly one response, and none
of them waits for the far side.

The state ends with ``ls_flush`` or reset. A flush in the cycle of the check
wins, so that descriptor raises no ``as_rsp_err`` and the state is not
entered. The link unit takes the link down on ``as_rsp_err`` (link
specification, Link loss, far reset and failure), so ``ls_flush`` follows in
the next cycle, both dies train again from SBINIT and normal service resumes
at the next ``ls_link_init`` without software. Because the flush comes one
cycle after the pulse, a response ahead of the malformed descriptor that the
bridge has not yet applied by then ends as the flush rules give (section
Link states), with SLVERR, and not with its real response. The table above
therefore gives the outcome only of requests whose responses were applied
before the flush, and every other request ends as after a link loss.

For example, take an R descriptor with two entries of 64-byte beats (four
slots each) and a follow count of 6. The receive check passes on 6 slots as
its R data and takes the two slots after them for descriptors. At the second
entry the bridge finds that the entries complete 8 slots, so both reads end
with SLVERR. A read of another ID whose last R data slot came before the
descriptor is returned normally, and every other read and write outstanding
ends with SLVERR, even when a well-formed response for it follows later.

Note that the receive check gives a slot in a descriptor position whose
type is neither 3 nor 4 no response class, so such a slot never reaches the
bridge and its credit is not returned before the next ``ls_flush``. With a
well-formed stream this never happens.

Responses to the host
---------------------

B carries the original AWID and the BRESP of the B entry unchanged (OKAY,
EXOKAY, SLVERR or DECERR). A B transfer is never given before the last W beat
of its burst has been taken.

R returns a read only after all its data has arrived, and then its beats one
after another. While the host holds ``s_axi_rready`` high and some read
whose turn it is in its ID has all its data, ``s_axi_rvalid`` is high in
every cycle, also from the last beat of one read to the first of the next,
whether or not they share an ID. Beat ``n`` carries the packed bytes of that beat on lanes
``A(n) mod 64`` to the end of its container and zero on every other lane.
RRESP is the RRESP of the beat's descriptor entry, and RLAST is set on beat
AxLEN. ``s_axi_bvalid`` and ``s_axi_rvalid`` hold their transfer stable until
it is taken.

Ordering
--------

Responses of one ID leave in the order the requests were accepted, reads and
writes separately, and that includes refused and flushed requests. Responses
of different IDs may leave in any order. The table lists the cases where two
requests or events meet.

============================================  ================================
Meeting                                       Outcome
============================================  ================================
two reads, or two writes, with one ID         responses in acceptance order
a read and a write with one ID                no order between them (AXI)
two writes with one ID to one address         the far memory sees them in
                                              acceptance order, so the later
                                              write's data remains
a write and a read of one address             the read sees the write only if
                                              it was issued after the B
requests with different IDs                   order free, also for one address
a refused request behind an outstanding one   SLVERR after the earlier
with the same ID                              response
a B entry or the last R data of a read in     the flush wins and the request
the cycle of ``ls_flush``                     ends with SLVERR
AW and AR in the same cycle                   both accepted
============================================  ================================

Link states
-----------

====================================  ========================================
Input                                 Behaviour
====================================  ========================================
``ls_link_up`` low                    requests wait (ready low), responses
                                      already received still drain
``ls_retrain`` high                   requests wait, queued messages wait for
                                      the packer, nothing is lost
``ls_failed`` high                    every new request is refused with
                                      SLVERR, requests already outstanding
                                      were ended by the flush before it
``ls_flush`` (one-cycle pulse)        every outstanding request whose
                                      response was not yet received ends with
                                      SLVERR
                                      and the response error state ends
====================================  ========================================

At a flush the bridge discards the staging buffer, every AW and AR message
and every W slot not yet taken by the packer, and every burst buffer, so W
data stored for an AW that was lost never reaches the packer. A write whose W
beats are still arriving keeps taking them and drops them. Writes end with
BRESP SLVERR. A read is returned only once all its data has arrived, so a
read that had not received all its data, including one whose descriptor
arrived with only part of a beat's data, ends with AxLEN+1 SLVERR beats of
zero data and RLAST on the last. No beat of such a read has reached the host
before the flush. A read that had all its data keeps it and is returned
normally, also when it is being returned in the flush cycle.

A response counts as received once its slots have left the staging buffer
and been unpacked. Descriptor entries are unpacked at one a cycle behind at
most two queued descriptor slots of each kind, a B descriptor also waits for
the R descriptors ahead of it, and R data is written ahead of any read of the
reorder RAM, so a response whose last slot left the staging
buffer at least 128 cycles before the flush is always received, and its
request completes normally. One whose last slot arrived later may end either
way. After the flush the packer sees new AW, AR and W traffic only,
starting at a burst boundary.

Note that SLVERR after a flush does not mean that nothing happened. A write
whose AW message and data had crossed the link before the flush may still be
performed by the far memory, and a read may still have been performed there.
The bridge only guarantees that no response of the old link reaches the host
after the flush.

Reset
-----

While ``rst_n`` is low every ready and valid output of the bridge is low,
``as_w_count`` and ``as_rcv_free`` are 0, ``as_rsp_err`` is low, and all
tags, queues, buffers and the staging buffer are emptied. Transactions
outstanding at the reset are lost, so the host side must be reset with it.
The bridge has one clock and one reset, so there is no reset of a single
clock domain to describe. A request presented in the first cycle after reset
is accepted in that cycle when the link conditions allow it.

Measured performance
--------------------

The read and write targets are the port rate, 64 bytes a cycle (21.3 GB/s at
333 MHz), that is 4 cycles per 256-byte burst.

=========================================  ===========  =========================
Quantity                                   Result       Measured by
=========================================  ===========  =========================
256-byte reads, cycles per read, 540 ns    4.00         ``test_axi_slave``
round trip, 64 reads outstanding                        ``read_bandwidth``
256-byte writes, cycles per write          4.00         ``write_bandwidth``
R beats from stored reads, idle cycles     0            ``read_port_rate``
(one ID, eight IDs, narrow, single-beat,
WRAP and FIXED)
widest W offer to the packer               8 slots      ``write_bandwidth``
Staging buffer peak occupancy              448 slots    ``random_traffic``
=========================================  ===========  =========================

For the read figure the far side starts a read 156 cycles after its AR, then
returns one beat a cycle in descriptors of up to 12 entries with their data,
in a full flit every two cycles, so the unloaded round trip from AR to the
last R beat is 182 cycles. The host takes R and B at once. For the write
figure the packer takes every offered W slot.
