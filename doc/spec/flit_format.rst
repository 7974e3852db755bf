Flit format
===========

A flit is 256 bytes on the wire: two beats of 128 bytes. Its 248 content bytes
are an 8-byte header and fifteen 16-byte slots. The content is cut into two
halves of 124 bytes and each half is followed by its CRC-32, so slot 7
straddles the two beats.

========================  ================================================
Beat bytes                Contents
========================  ================================================
beat 0, bytes 0 to 7      header
beat 0, bytes 8 to 119    slots 0 to 6
beat 0, bytes 120 to 123  slot 7, bytes 0 to 3
beat 0, bytes 124 to 127  CRC-32 of beat 0 bytes 0 to 123
beat 1, bytes 0 to 11     slot 7, bytes 4 to 15
beat 1, bytes 12 to 123   slots 8 to 14
beat 1, bytes 124 to 127  CRC-32 of beat 1 bytes 0 to 123
========================  ================================================

The CRC is the IEEE 802.3 CRC-32 exactly as ``zlib.crc32`` computes it over
the 124 bytes in order, stored least significant byte first. Multi-byte fields
are little-endian throughout: bit ``b`` of a field that starts at byte ``k``
is bit ``b mod 8`` of byte ``k + b/8``. Byte ``k`` of a beat travels on
logical lane ``k/8`` (bits ``8*(k mod 8)`` upwards of the lane word) at 16
lanes. At 8 lanes, bytes 0 to 63 travel first on logical lanes 0 to 7 and bytes
64 to 127 one word later.

Header
------

===========  =======  =======================================================
Bits         Field    Meaning
===========  =======  =======================================================
1:0          kind     0 null, 1 sequenced, 2 time, 3 reserved
9:2          seq      sequence number (sequenced flits only, else 0)
17:10        ack      expected sequence number of the sender's receiver; every
                      flit before it is acknowledged
18           nak      the flit numbered ``ack`` is requested again
19           nak id   toggles for every new nak
22:20        class    credit class of the return (sequenced flits only)
27:23        count    credit units returned, 0 for none
28           det      slot 14 holds a deterministic message
29           late     that message is already late
45:30        release  release time of the message, in 1/16 ns, modulo 2^16
49:46        b0       end of run 0 (first slot after it)
53:50        b1       end of run 1
56:54        type 0   run type of slots ``0 .. b0-1``
59:57        type 1   run type of slots ``b0 .. b1-1``
62:60        type 2   run type of slots ``b1 .. N-1``
63           -        reserved, sent as 0
===========  =======  =======================================================

``N`` is 14 when slot 14 holds a deterministic message or is reserved, and 15
otherwise. ``0 <= b0 <= b1 <= N``. Runs are typed by their source: 0 idle, 1
control (AW and AR), 2 write (W data and strobe slots), 3 response (B
descriptors, R descriptors and R data) and 4 to 7 stream classes 0 to 3. Null
and time flits carry no run map, no credit return and no sequence number. Slot
14 is reserved in every sequenced flit whose sequence number is a multiple of
four, and a waiting deterministic message takes slot 14 of any sequenced flit.

A run ends where its source changes or at slot ``N-1``. A write run or a
response run may stop at any slot, in the middle of a burst or between a
descriptor and its data, and it goes on in the next sequenced flit that
carries a run of the same type.

Control slots
-------------

Bits 3:0 of a control or descriptor slot give its type: 0 idle, 1 AW, 2 AR, 3
B descriptors, 4 R descriptors. A control run holds AW and AR slots, and idle
control slots only as padding at its end. Descriptor slots travel in response
runs.

============  ===========  ====================================================
Bits          AW and AR    Meaning
============  ===========  ====================================================
9:4           tag          write tag (AW) or read tag (AR), 0 to 63
17:10         id           original AXI ID
81:18         addr         AxADDR
89:82         len          AxLEN
92:90         size         AxSIZE
94:93         burst        AxBURST
95            lock         AxLOCK
99:96         cache        AxCACHE
102:100       prot         AxPROT
106:103       qos          AxQOS
110:107       region       AxREGION
118:111       first        AW only: first strobed byte of the packed burst
126:119       last         AW only: last strobed byte of the packed burst
127           strobe       AW only: strobe slots follow the data slots
============  ===========  ====================================================

A B descriptor slot has the entry count in bits 7:4 (1 to 15) and entry ``k``
in bits ``8+8k`` upwards: write tag (bits 5:0) and BRESP (bits 7:6). An R
descriptor slot has the count in bits 7:4 (1 to 12) and entry ``k`` in bits
``8+9k`` upwards: read tag (bits 5:0), RRESP (bits 7:6) and RLAST (bit 8).
Bits 121:116 of an R descriptor hold its follow count, the number of R data
slots that come right after it in the response stream (0 to 60). Bits 127:122
are zero.

Packed bursts
-------------

Only the active bytes of each beat travel. For a burst of size ``S`` bytes
per beat, beat ``n`` has address ``A(n)`` as AXI defines it for the burst
type (INCR, WRAP or FIXED), and its active byte lanes run from ``A(n) mod 64``
up to the end of its ``S``-byte container, that is ``S - (A(n) mod S)``
bytes. The packed burst is the concatenation of the active bytes of every beat
in beat order, lowest lane first. A burst has ``T`` packed bytes, ``T <= 256``,
and ``ceil(T/16)`` data slots, the last one padded with zeros.

Write runs carry the data slots of each write burst in AW order. When the
strobes of the packed bytes are one contiguous range, the AW gives its first
and last byte (a burst with every strobe set has first 0 and last ``T-1``) and
bit 127 is 0. Otherwise bit 127 is 1 and ``ceil(T/128)`` strobe slots follow
the data slots, bit ``j`` being the strobe of packed byte ``j``. A burst with
no strobe set uses strobe slots.

R data slots carry the packed bytes of each read tag, 16 consecutive packed
bytes of one tag per slot. The beats of different tags can interleave, so an R
data slot is sent once it is full or its burst has ended. The R descriptor
entry of beat ``n`` is followed, in R data order, by the slots that beat ``n``
completes: with ``P(n)`` the packed bytes of the tag up to and including beat
``n``, these are slots ``floor(P(n-1)/16)`` to ``floor(P(n)/16) - 1``, plus
the final partial slot when beat ``n`` is the last. The follow count of an R
descriptor is the number of slots that its entries complete, and those slots
come right after it, in entry order. The master side sends its B descriptors,
R descriptors and R data as one ordered response stream, so the slave side
reads them in arrival order.

Response stream parse
---------------------

The response stream describes itself. The receiver keeps one count of R data
slots still owed by the last R descriptor, carried from each accepted
sequenced flit to the next. In slot order through every response run, a slot
that arrives while the count is zero is a descriptor, whose follow count (zero
for a B descriptor) becomes the new count, and any other slot is R data and
lowers the count by one. Only accepted flits move the count, and
``ls_link_init`` and ``ls_flush`` clear it, so the first response slot after
either is a descriptor.

For example, a flit with ``b0 = 2`` and ``b1 = 11``, types control, response
and write, and slot 14 reserved carries an AW and an AR in slots 0 and 1. A
count of 2 carried from the previous flit makes slots 2 and 3 the last R data
of an earlier descriptor. Slot 4 is an R descriptor of four beats of one
256-byte burst with a follow count of 16, slots 5 to 10 are its first six R
data slots, and the other ten follow in the next response run. Slots 11 to 13
are W data.

Stream runs carry 64-byte messages, four slots each, message byte ``k`` in slot
``k/16``. A slot 14 deterministic message is the 16 message bytes in order.
