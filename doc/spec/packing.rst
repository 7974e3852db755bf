Flit packing and credits
========================

The packer fills sequenced flits from seven slot sources and the
deterministic message, and it sends a time flit whenever the time unit asks
for one. The credit unit keeps the send credits of the eight credited queues
and chooses the credit return that each sequenced flit carries. Field
positions below are those of the flit format specification (sections Header
and Control slots), and the bus rules are those of the unit interfaces page.

Slot sources
------------

Each source offers slots on its own port. The packer takes slots into small
input buffers whenever they have room, without regard to credits, and places
them in flits later. A take therefore says nothing about credit. While
``rst_n`` or ``ls_active`` is low nothing is taken: every ``take`` is zero and
``pk_aw_ready``, ``pk_ar_ready`` and ``pk_dt_ready`` are low.

======  ==============  =====================  ============  ==============  ===========================
Source  Port            Slot                   Run type      Credit class    Charge
======  ==============  =====================  ============  ==============  ===========================
0       ``as_aw_*``     AW control slot        control       request AW      one unit per message
0       ``as_ar_*``     AR control slot        control       request AR      one unit per message
1       ``as_w_*``      W data or strobe slot  W data        data            one unit per slot
2       ``am_rsp_*``    B or R descriptor      control       response        one unit per slot
2       ``am_rsp_*``    R data slot            R data        response        one unit per slot
3 to 6  ``st_tx_*``     stream slot            stream 0..3   stream 0..3     one unit per message
--      ``dt_*``        deterministic message  slot 14       none            --
======  ==============  =====================  ============  ==============  ===========================

The source number is the arbitration source and selects the weight nibble in
``cfg_arb_weight`` (source ``i`` in bits ``4i+3:4i``). The AW and AR ports
form one source. ``pk_aw_ready`` and ``pk_ar_ready`` may depend on the
matching valid in the same cycle. On ``am_rsp_*``, bit ``i`` of
``am_rsp_rdata`` marks slot ``i`` of the offer as R data, and a clear bit
marks a B or R descriptor. On ``as_w_*``, bit ``i`` of ``as_w_strobe`` marks
a strobe slot. A stream message is four consecutive slots of its class.

Sequenced flits
---------------

Every source's slots appear in flits in the order in which they were taken,
across flit boundaries. Slots of different sources have no order between
them. A sequenced flit handed to the replay unit has these header fields set
by the packer:

============  ===================================================================
Field         Value
============  ===================================================================
kind          1 (sequenced)
seq, ack      0, filled in by the replay unit
nak, nak id   0, filled in by the replay unit
class         ``cr_ret_class`` in the hand-over cycle if ``cr_ret_valid``, else 0
count         ``cr_ret_count`` in the hand-over cycle if ``cr_ret_valid``, else 0
det           1 when slot 14 holds a deterministic message
late          0, the replay unit sets it
launch        ``dt_release`` of the message in slot 14, else 0
b0, b1        run boundaries
type 0..2     run types
============  ===================================================================

The slots are laid out as follows. ``N`` is 14 when slot 14 is reserved or
holds a deterministic message and 15 otherwise.

* The placed slots fill slots ``0`` to ``F-1`` without gaps, ``F <= N``.
* They form one to three runs. A run holds the slots of one source and one
  run type. The control run of source 0 holds its AW messages first and then
  its AR messages. A response run ends where the slot type changes, and the
  next run may continue the response stream with the other type, so the
  response source can fill up to three consecutive runs.
* Runs are written as ``b0``, ``b1`` and three types. A run that is not used
  has type idle and its end is ``N``. A flit without slots has ``b0 = b1 =
  N`` and all types idle.
* When ``F < N`` and fewer than three runs are used, an idle run covers slots
  ``F`` to ``N-1``. When ``F < N`` and three runs are used, the third run is
  a control run and slots ``F`` to ``N-1`` are control slots of type idle. A
  third run of any other type always ends at ``N``.
* Every slot outside the runs, every padding slot and a reserved slot 14
  without a message are all zero.
* A flit holds at most 2 AW and at most 2 AR messages.
* A stream message, a write burst and the response stream may stop at a flit
  boundary, and a stream message may also stop at a run boundary. The
  receiver joins the slots of each stream class into messages of four in
  arrival order.

Example: a flit with sequence number 8 (slot 14 reserved), AW, AR, 7 slots of
W data and 5 slots of stream 2 has ``b0 = 2``, ``b1 = 9``, types control, W
data and stream 2, and slot 14 all zero.

Slot 14
-------

The packer counts the sequenced flits it hands over, from 0 after every
``ls_link_init``, and the replay unit numbers them in the same way. Slot 14
is reserved in every flit whose count is a multiple of four. ``pk_dt_ready``
is high while no deterministic message waits in the packer, so at most one
message waits at a time. A waiting message goes into slot 14 of the next
sequenced flit the packer builds, reserved or not, ahead of all other
traffic. Its flit carries ``dt_deadline`` on ``pk_flit_deadline``, which is
zero for every other flit. With the replay unit ready, the message is handed
over 3 cycles after the cycle in which ``dt_valid`` and ``pk_dt_ready`` were
both high, and under full load at most 5 cycles after ``dt_valid`` rises at
16 lanes and 8 cycles at 8 lanes (see Measured results).

Arbitration
-----------

The packer gives slots to the sources by deficit round robin. A source is
eligible when it has a slot it may place, that is a buffered slot with the
credit it needs and, for source 0, fewer than two AW or AR messages in the
flit so far. A source that gets the grant may place up to ``4 * w`` slots,
where ``w`` is its weight, before the grant passes on in round-robin order
(source numbers ascending, wrapping from 6 to 0). A grant runs on across flit
boundaries. A run may place more than its grant when the runs after it could
not fill the flit, and the excess is deducted from that source's next grants.
A source whose debt is one quantum or more sits out its turn while another
source can go, and is credited one quantum for the turn it missed. A source
that has no slot to place or keeps the grant misses no turn, so its debt
stays until it is repaid in this way. Debt beyond 64 slots is forgiven. A
source of weight 0 is eligible only while no source of nonzero weight is, and
it then gets four slots a grant. The exact interleaving of sources is not
specified. While every source has slots and credit, each source of nonzero
weight gets a share of the placed slots within 20% of its weight divided by
the sum of the weights.

A flit is built when the packer has something to send and one of these
holds: the flit would be full, a deterministic message waits, or something
has waited for one cycle already. So a flit is full whenever two sources
offer slots at their port rate with credit, except where the response source
changes type often enough to use up the three runs.

Credits
-------

The packer never places a slot without credit. The units it may use are
``cr_avail`` less the units of the flits it has built but not yet handed
over. A message class (AW, AR, stream) is charged one unit when the first
slot of a message is placed, and the rest of that message needs no credit. In
the cycle a sequenced flit is handed over, ``pk_cr_use_valid`` is high and
``pk_cr_use`` holds the units of each class in it (five bits a class, class
``c`` in bits ``5c+4:5c``), and ``pk_cr_ret_take`` is high when the flit
carries the offered credit return. ``ev_payload_slots`` gives, in the same
cycle, the number of its slots that hold AW or AR messages, W data that is
not strobe, R data, stream slots or a deterministic message. All three are
zero in every other cycle and for time flits.

Hand-over and flow control
--------------------------

A flit is offered on ``pk_flit_valid`` and handed over in a cycle where
``rp_flit_ready`` is also high. Once offered, a flit stays offered with the
same content until it is handed over, except that its credit return field
follows ``cr_ret_*``. The packer drops ``pk_flit_valid`` while ``ls_active``
is low, and while ``rp_full`` is high unless the flit is a time flit.

When ``tm_tx_req`` is high the packer sends one time flit ahead of any
sequenced flit not yet offered. The time flit has a header of kind 2 with
every other field zero, ``tm_tx_payload`` bits 127:0 in slot 0 and bits
255:128 in slot 1, and all other slots zero. It may be offered while
``rp_full`` is high. ``pk_tm_ack`` is high in the cycle it is handed over,
and the next time flit is sent only for a request that is still high after
that cycle. A time flit may wait behind one sequenced flit already built for
hand-over, also while ``rp_full`` holds that flit back.

When a credit return waits (``cr_ret_valid``) and no slot can be placed, the
packer builds a sequenced flit without slots once the return has waited a
cycle, and it goes on doing so while returns wait. The packer never sends
null flits.

Link events
-----------

``ls_link_init`` restarts the sequenced-flit count at 0. ``ls_flush`` empties
the input buffers and drops every flit built and not yet handed over, with
the deterministic message waiting in the packer and the arbitration state.
Everything that was taken and not handed over is lost. After ``ls_flush``
the packer treats the next slot of every stream class as the first slot of a
message, so a stream source must then start at a message boundary, and the W
and response sources must start at a burst and descriptor boundary. A reset
has the effect of ``ls_flush`` and also restarts the count.

Credit unit
-----------

The send side keeps one counter per class, offered as ``cr_avail`` (ten bits
a class, in ``ABD_CC_*`` order). In every cycle the counter of class ``c``
grows by ``rx_cr_ret_count`` when ``rx_cr_ret_valid`` is high with class
``c`` and falls by the units of ``pk_cr_use`` when ``pk_cr_use_valid`` is
high, both taking effect at the next cycle. A return and a use of one class
in one cycle both apply. The counters never fall below zero or rise above the
receive buffer size of their class, and checker assertions stop the
simulation otherwise. ``ls_link_init`` and ``ls_flush`` set every counter to
zero, and a use or return in that cycle is ignored.

=============  ==========================  ========
Class          Receive buffer              Size
=============  ==========================  ========
request AW     master-side AW queue        32
request AR     master-side AR queue        32
data           master-side W buffer        320
response       slave-side response stage   320
stream 0..3    stream receive buffer       32 each
=============  ==========================  ========

The receive side keeps the units waiting to be returned per class. Every
cycle adds ``rcv_free`` of that cycle and removes the offered count in a
cycle with ``pk_cr_ret_take``. In a cycle with ``ls_link_init`` the units
waiting become the buffer size less ``rcv_used`` plus ``rcv_free`` of that
cycle, where ``rcv_used`` counts the units held at the start of the cycle,
including any freed in it. A buffer that still holds entries from before the
link came up therefore returns only its free entries, and each held entry
returns its unit when it drains. ``ls_flush`` clears the units waiting,
unless ``ls_link_init`` is high in the same cycle, which then wins.

``cr_ret_valid``, ``cr_ret_class`` and ``cr_ret_count`` are registers. In
cycle ``n`` they offer the class with the most units waiting in cycle
``n-1`` (the lowest class number on a tie) and the smaller of its units and
31. The offer is withheld (``cr_ret_valid`` low) when nothing waited, and in
the cycle after a take, after ``ls_link_init`` or after ``ls_flush``. Units
freed in cycle ``n-1`` or later are offered later, so the offer never names
more units than wait.

Known limits
------------

A response stream that changes between descriptors and R data every few
slots can use up the three runs of a flit, so such flits are not always full
(97.7% of slots filled in the test ``weights_short_response_groups``). A
deterministic message still waits for the flit being built when it arrives,
so under load at 8 lanes it leaves the packer up to 8 cycles after it is
offered.

Measured results
----------------

All figures are from the packer unit testbench (``test_packer.py``) on
Verilator, with the replay unit model ready once every two cycles (16 lanes)
or four cycles (8 lanes).

===================================================  ==========  =================================
Measure                                              Result      Test
===================================================  ==========  =================================
offer to hand-over, one W slot, idle packer          5 cycles    ``latency``
``dt_valid`` to hand-over, idle packer               3 cycles    ``latency``
``dt_valid`` to hand-over, full load, 16 lanes       5 cycles    ``slot14_reserved_and_taken``
``dt_valid`` to hand-over, full load, 8 lanes        8 cycles    ``eight_lanes``
flits full, two saturated sources, 16 lanes          748 of 748  ``full_flits``
slots filled, all seven sources saturated            over 97%    ``weights_honoured``
largest share error, weights 1,3,2,1,2,4,3           0.002       ``weights_honoured``
the same, response type changing every 1 to 9 slots  0.014       ``weights_short_response_groups``
===================================================  ==========  =================================
