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
1       ``as_w_*``      W data or strobe slot  write         data            one unit per slot
2       ``am_rsp_*``    descriptor or R data   response      response        one unit per slot
3 to 6  ``st_tx_*``     stream slot            stream 0..3   stream 0..3     one unit per message
--      ``dt_*``        deterministic message  slot 14       none            --
======  ==============  =====================  ============  ==============  ===========================

The source number is the arbitration source and selects the weight nibble in
``cfg_arb_weight`` (source ``i`` in bits ``4i+3:4i``). The AW and AR ports
form one source. ``pk_aw_ready`` and ``pk_ar_ready`` may depend on the
matching valid in the same cycle. The W and response ports offer up to eight
slots a cycle and the stream ports four. On ``am_rsp_*``, bit ``i`` of
``am_rsp_rdata`` marks slot ``i`` of the offer as R data, and on ``as_w_*``,
bit ``i`` of ``as_w_strobe`` marks a strobe slot. The packer uses these flags
only to count payload slots. A stream message is four consecutive slots of
its class. ``ls_tx_width8`` tells the packer that the link runs on 8 lanes.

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
release       ``dt_release`` of the message in slot 14, else 0
b0, b1        run boundaries
type 0..2     run types
============  ===================================================================

The slots are laid out as follows. ``N`` is 14 when slot 14 is reserved or
holds a deterministic message and 15 otherwise.

* The placed slots fill slots ``0`` to ``F-1`` without gaps, ``F <= N``.
* They form one to three runs. A run holds consecutive slots of one source,
  and two adjacent runs always have different sources. A flit has at most one
  control run, which holds its AW messages first and then its AR messages.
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
* A stream message, a write burst and the response stream may stop at any
  slot at a run or flit boundary and go on in the next run of their type.

Example: a flit with sequence number 8 (slot 14 reserved), AW, AR, 7 slots of
W data and 5 slots of stream 2 has ``b0 = 2``, ``b1 = 9``, types control,
write and stream 2, and slot 14 all zero.

Slot 14
-------

The packer counts the sequenced flits it builds, from 0 after every
``ls_link_init``, and the replay unit numbers them in the same way. A flit
whose count is a multiple of four is a reserved flit, and its slot 14 is
always left free. ``pk_dt_ready`` is high while no deterministic message
waits in the packer, so at most one message waits at a time. A message is
waiting from the cycle in which it is accepted until the cycle in which it is
placed. It goes into slot 14 of the oldest flit not yet handed over whose
slot 14 is free, in the cycle it is accepted if there is one, and that may be
a flit already offered. Its det, release, ``b0`` and ``b1`` fields and slot 14
then change while it is offered (``b0`` or ``b1`` of 15 becomes 14).

Whether a flit leaves slot 14 free is settled when the flit opens and does
not change afterwards. Apart from reserved flits, a flit leaves slot 14 free
when a message was waiting at the end of the cycle before it opened, no flit
already opened and not handed over had slot 14 free for it, and one of these
holds:

* the link runs on 8 lanes,
* no other flit is on its way (opened and not handed over),
* the next reserved flit would be handed over more than 8 cycles after the
  message was accepted.

At 16 lanes the packer reckons the third condition for a flit that would
open ``t`` cycles after the acceptance as ``t + 2k + 4 > 8``, where ``k`` is
the number of flits that open after this one up to and including the next
reserved flit. With the replay unit taking a flit every second cycle, a flit
is handed over at most four cycles after it opens and each later flit two
cycles after the one before it. So at full rate a message goes into the next
reserved flit whenever that flit leaves within 8 cycles, and otherwise into a
flit opened for it.

For example, with a message accepted in cycle ``a`` and the flit of count 6
opening in ``a+2``, the reserved flit of count 8 could leave as late as
``a+10``, so flit 6 leaves slot 14 free and takes the message. Had flit 7
opened in ``a+2`` instead, flit 8 would leave by ``a+8`` and the message
would wait for it.

At 16 lanes a flit that does not leave slot 14 free places a slot there like
any other, and a message never displaces it. At 8 lanes the last slot of a
full flit is tentative: it is held back until the flit is handed over, so a
message that comes in the meantime takes its place. The slot then stays with
its source and is the first one of that source in a later flit. When that
slot was a run of its own, the run is left empty (its start is 14) and keeps
its type, and a receiver takes no slot from it. A control run never ends at a
tentative slot 14.

The flit that carries a message carries ``dt_deadline`` on
``pk_flit_deadline``, which is zero for every other flit. With the replay
unit taking a flit every second cycle at 16 lanes, a message is handed over
at most 8 cycles after the cycle in which ``dt_valid`` and ``pk_dt_ready``
were both high, and at 8 lanes, with a flit every fourth cycle, at most 4
cycles after it. The 8-lane bound holds for messages accepted after the first
flit planned at 8 lanes is handed over. Flits planned at 16 lanes before a
retrain to 8 lanes have no tentative slot, and a message that comes while
they leave can wait up to 7 cycles.

Arbitration
-----------

The packer makes at most one decision per cycle for the flit being built. A
decision places a first run and, when another source can go right behind
it, a second run of a different source. The first decision of a flit can also
place a control run ahead of its first run. So two decisions can place any
flit the format allows. Runs go to sources by deficit round robin. A source
is eligible when it has a slot it may place, that is a buffered slot with the
credit it needs and, for source 0, no control run in the flit yet. A new
grant gives a source ``4 * w`` slots of deficit, ``w`` being its weight, plus
what it carries from earlier grants. The grants go round in source order
(ascending, wrapping from 6 to 0).

* The first run of a flit belongs to the source whose grant carries on from
  the last flit, if it still has deficit and slots, and otherwise to the next
  eligible source. It places no more than its deficit while another source
  could fill the rest of the flit, and otherwise as much as it can.
* Every later run fills the flit as far as its source can. Sources that can
  fill the rest go first, and among them those whose deficit covers the rest.
  A source that could fill the rest only beyond its deficit is passed over
  while such a source can go, and it is credited one quantum for that turn.
  A third run must fill the flit unless it is a control run, and a source
  that comes round again in the same flit goes on with what is left of its
  deficit.
* A grant that ends at the end of a flit with deficit left goes on in the next
  flit. Otherwise a negative deficit is carried as debt, at most 64 slots, and
  a positive one is dropped.
* A source whose debt is one quantum or more sits out its turn while another
  source can go, and every such source that the round passes is credited one
  quantum. When every weighted source with slots is in debt and there are
  several, they all sit out the round and are credited one quantum each.
* A source of weight 0 is eligible only while no source of nonzero weight is,
  and then gets four slots a grant.

The second run of a decision is chosen from the state at the start of the
cycle, as the next later run would be, with these differences:

* It is added only when the first run leaves room in the flit and the flit
  then has at most three runs. Its source differs from the first run's, and
  source 0 is excluded when the flit already has a control run.
* Sources go in round-robin order from the pointer as it stood at the start
  of the cycle. Among eligible sources those that can fill the rest go first,
  and among them those whose deficit covers the rest. When the second run
  would be the flit's third run, only sources that can fill the rest and
  source 0 are eligible.
* Its deficit is its new grant, plus one quantum when the first run's round
  passed it over. A source passed over in both rounds of a decision is
  credited one quantum.
* It fills the flit as far as its source can, and when it ends at the end of
  the flit its grant goes on into the next flit like any other.

A control run goes ahead of the first run of a flit when that run is a grant
carried on from the last flit and source 0 has messages it may place and would
be eligible for a turn in that round (weighted, and not in debt unless every
weighted source with slots is, outside a round that they all sit out). It
holds as many messages as source 0 may place, at most 2 AW and 2 AR, leaves
at least one slot for the first run and is charged to source 0 like a run
that does not end the flit. The first run then starts behind it and keeps its
own bound. Otherwise control takes its turn as a first or second run like any
other source.

For example, with every weight 1, W holding 6 slots with credit, the
response source 6 and stream 1 eight, W next in round-robin order and slot 14
not free, the first decision gives W a first run of 6 (no other source could
fill the 11 slots its deficit of 4 would leave, so it places all it has) and
the response source a second run of 6. Nobody can fill the 3 slots left, so
the second decision gives stream 1 a third run of 3 that fills the flit. Had
W's grant carried on from the last flit and source 0 held an AW and an AR,
the first decision would have placed them in slots 0 and 1, W in slots 2 to
7 and stream 1 in slots 8 to 14, because stream 1 can fill the seven slots
left and the response source cannot.

The exact interleaving of sources is not specified. While every source has
slots and credit, each source of nonzero weight gets a share of the placed
slots within 20% of its weight divided by the sum of the weights.

A flit is closed when it is full, when it has three runs, after its third
decision, or when nothing more can be placed and no other flit waits ahead of
it. It is also closed by the decision in the cycle that the flit ahead of it
is handed over (16 lanes), or by a decision made two or more cycles after the
last sequenced hand-over (8 lanes), because a later decision would miss the
next hand-over. At full rate a 16-lane flit therefore closes at its second
decision. At 16 lanes the packer builds a flit while one other waits for
hand-over, and at 8 lanes only when none does. So, while sources hold slots
with credit, a flit is ready for every second cycle at 16 lanes and every
fourth cycle at 8 lanes however many runs it needs, and flits are full
whenever two sources offer slots at their port rate with credit.

Credits
-------

The packer never places a slot without credit. The units it may use are
``cr_avail`` of two cycles before less the units of every flit it has planned
whose use that value does not yet show, which includes the flits handed over
in the two cycles before. The planner registers ``cr_avail`` and the units
handed over once more before it works out the headroom, and that extra cycle
also covers the unit of a tentative slot 14 at 8 lanes, which is charged at
the hand-over but enters the planner's count of planned units a cycle later.
A message class (AW, AR, stream) is charged one unit when the first slot of a
message is placed, and the rest of that message needs no credit. In the cycle a sequenced flit is handed over, ``pk_cr_use_valid``
is high and ``pk_cr_use`` holds the units of each class in it (five bits a
class, class ``c`` in bits ``5c+4:5c``), and ``pk_cr_ret_take`` is high when
the flit carries the offered credit return. ``ev_payload_slots`` gives, in the
same cycle, the number of its slots that hold AW or AR messages, W data that
is not strobe, R data, stream slots or a deterministic message. All three are
zero in every other cycle and for time flits.

Hand-over and flow control
--------------------------

A flit is offered on ``pk_flit_valid`` and handed over in a cycle where
``rp_flit_ready`` is also high. The packer makes no assumption about when
``rp_flit_ready`` is high. Once offered, a flit stays offered with the same
content until it is handed over, except for its credit return field, which
follows ``cr_ret_*``, and a deterministic message that it may take (see Slot
14). The packer drops ``pk_flit_valid`` while ``ls_active`` is low, and while
``rp_full`` is high unless the flit is a time flit.

When ``tm_tx_req`` is high the packer sends one time flit ahead of any
sequenced flit not yet offered. The time flit has a header of kind 2 with
every other field zero, ``tm_tx_payload`` bits 127:0 in slot 0 and bits
255:128 in slot 1, and all other slots zero. It may be offered while
``rp_full`` is high. ``pk_tm_ack`` is high in the cycle it is handed over,
and the next time flit is sent only for a request that is still high after
that cycle. A time flit may wait behind one sequenced flit already offered,
also while ``rp_full`` holds that flit back.

When a credit return waits (``cr_ret_valid``) and no flit is on its way, the
packer builds a sequenced flit without slots once the return has waited a
cycle, and it goes on doing so while returns wait. The packer never sends
null flits.

Link events
-----------

``ls_link_init`` restarts the sequenced-flit count at 0, and no flit is
planned in that cycle. ``ls_flush`` empties the input buffers and drops every
flit built and not yet handed over, with the deterministic message waiting in
the packer and the arbitration state. Everything that was taken and not
handed over is lost. After ``ls_flush`` the packer treats the next slot of
every stream class as the first slot of a message, so a stream source must
then start at a message boundary, the W source at a burst boundary and the
response source at a descriptor. A reset has the effect of ``ls_flush`` and
also restarts the count. ``ls_active`` low stops the planning a cycle later
and keeps every flit, so a retrain loses nothing.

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

=============  ======  ==========================  ========
Class          Code    Receive buffer              Size
=============  ======  ==========================  ========
request AW     0       master-side AW queue        32
request AR     1       master-side AR queue        32
data           2       master-side W buffer        320
response       3       slave-side response stage   448
stream 0..3    4 to 7  stream receive buffer       128 each
=============  ======  ==========================  ========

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

Credit loops
------------

A unit of credit is away from the sender from the hand-over of the flit that
uses it until ``cr_avail`` shows it again, and a unit that ``cr_avail`` shows
in cycle ``n`` goes at the earliest into the flit handed over in cycle
``n + 4`` at 16 lanes (sections Credits and Arbitration). We call the sum of
the two the loop of the class. It is made up of the channel both ways, the
far die's receive path, the time the entry spends in the far buffer, the wait
of the return for a sequenced flit and the planning here. A class keeps its
full rate only while its pool covers the units it uses in one loop.

The loops below were measured between two adapters at 16 lanes with 8 cycles
of channel latency each way, each class saturated on its own, the far
memories answering at once and every master port ready (``tb_credit_loop``
in the two-adapter testbench). The loop is the median over the units used in
6,000 cycles, and the worst is the longest trip. The rate is the units the
class uses a cycle at the port rate, and the units needed are the loop times
the rate. The two-way rows come from ``test_lanes_efficiency[axi_256]`` (far
memory latency of 2 to 10 cycles, 20,000 cycles), with the larger figure of
the two directions.

=============  ======================================  ====  =====  =============  ======  ====  ======
Class          Traffic                                 Loop  Worst  Units a cycle  Needed  Pool  Margin
=============  ======================================  ====  =====  =============  ======  ====  ======
request AW     256-byte writes                         58    72     0.25           15      32    17
request AW     64-byte writes                          54    67     1.00           54      32    -22
request AR     256-byte reads                          47    50     0.25           12      32    20
request AR     64-byte reads                           48    52     1.00           48      32    -16
data           256-byte writes                         58    64     4.00           232     320   88
response       256-byte reads                          52    55     4.25           221     448   227
response       256-byte reads and writes, both ways    86    102    4.25           366     320   -46
response       the same with a pool of 448             123   137    4.25           523     448   -75
stream 0..3    64-byte messages, one class             51    54     1.00           51      128   77
=============  ======================================  ====  =====  =============  ======  ====  ======

The data, stream and one-way response loops are the channel and the far
die's fixed delays, and their pools cover them with room to spare. The
request pools cover one 256-byte burst every four cycles, but not one 64-byte
request a cycle, so credit holds such traffic to 0.57 writes or 0.64 reads a
cycle. The request queues behind those pools have 32 entries, and a deeper
queue needs wider counts through the AXI master side, so they are left as
they are.

In two-way traffic (``test_lanes_efficiency[axi_256]``) the response loop is
not fixed. R data waits in the far staging buffer for the host's R port,
which takes one beat a cycle, and the buffer grows with the pool, from about
100 slots on average with 320 units to about 200 with 448. The wait there,
not the transport, sets the loop, so no pool covers it. The response pool is
448 units all the same, because that raised the payload of the test by 0.5
and 0.1 points and the staging buffer holds it in 56 rows of its 64-row
register files without another macro.

Measured results
----------------

The figures below come from the packer unit testbench (``test_packer.py``) on
Verilator, with the replay unit model ready every second cycle (16 lanes) or
every fourth cycle (8 lanes), from the two-adapter testbench and from an ORFS
synthesis of the unit.

===================================================  ============  ==================  =========================================
Measure                                              Target        Result              Test or target
===================================================  ============  ==================  =========================================
one W slot, offer to hand-over, idle packer          none          3 cycles            ``latency``
``dt_valid`` to hand-over, idle packer               3 cycles      3 cycles            ``latency``
``dt_valid`` to hand-over, full load, 16 lanes       8 cycles      7 cycles            ``slot14_reserved_and_taken``
``dt_valid`` to hand-over, full load, 8 lanes        4 cycles      3 cycles            ``eight_lanes``
``dt_valid`` to hand-over, bursty sources, 8 lanes   4 cycles      6 cycles            ``eight_lanes_bursty``
``dt_valid`` to hand-over, short of credit, 8 lanes  4 cycles      5 cycles            ``eight_lanes_late_slots``
flit times used, every flit needing three runs       all           1,000 of 1,000      ``three_runs_every_flit``
flits with three runs, same test                     all           834 of 1,000        ``three_runs_every_flit``
flit times used and flits of three runs, 8 lanes     all           500 and 500 of 500  ``three_runs_eight_lanes``
flits full, two saturated sources, 16 lanes          all           723 of 723          ``full_flits``
flits handed over in 1,500 cycles, same test         750           748                 ``full_flits``
slots filled, all seven sources saturated            over 97%      100.0%              ``weights_honoured``
share error, weights 1,3,2,1,2,4,3, largest          20% of share  0.0002              ``weights_honoured``
payload of raw, mixed traffic, each way              88%           90.6% and 90.6%     ``test_lanes_efficiency[mixed]``
reserved slots sent empty, same test, each way       none          3 and 0             ``test_lanes_efficiency[mixed]``
worst setup slack at 3.0 ns, slow corner             positive      +217 ps             ``synth-unit UNIT=abd_packer``
cells after mapping                                  200,000       206,277             ``synth-unit UNIT=abd_packer``
===================================================  ============  ==================  =========================================

The synthesis rows come from ``make -C syn synth-unit UNIT=abd_packer
CORES=2``, and the packer design page gives the worst paths. The unit meets
3.0 ns and misses the cell target by 6,277 cells. The mixed
efficiency test ran 20,000 cycles each way with flits in 98.8% of the cycles
and no empty flit time. The bursty and short-of-credit rows include messages
that came while no flit was on its way, which the bound does not cover (see
Known limits), and those two tests check 6 cycles and 4 cycles, the second as
an expected failure. ``three_runs_every_flit`` is an expected failure.

Known limits
------------

A third run must fill the flit unless it is a control run. In
``three_runs_every_flit`` the W and response sources are short of credit in
every other flit, and a flit whose first decision places a control run and a
stream run then finds no source that can fill the rest. Every flit time is
used, but 166 of 1,000 flits leave with two runs.

Because the planner works from ``cr_avail`` of two cycles before, a returned
unit can reach a flit one flit later than a count of one cycle would give,
and it also waits for its source's turn in the round. In
``credit_return_reaches_closing_decision`` (16 lanes, a flit every second
cycle, the response class at zero) units that ``cr_avail`` first shows in the
cycle before a closing decision were handed over after 5 cycles in 20 of 20
trials, and units first shown in a closing decision's own cycle after 4
cycles in 8 trials and 6 in 12. With the extra register removed the same
case gave 3 or 5 cycles and 4 cycles, the 5 where the W source came first in
round-robin order and filled the flit, and ``three_runs_every_flit`` and
``eight_lanes_late_slots`` passed. But
between two adapters at 8 lanes the planner's count of planned units then
went below zero when a tentative slot 14 was kept, and with that corrected a
stream class used a unit it did not have (checker assertion
``a_no_underflow``, not traced), so the register stays.

While no flit is on its way, a message at 8 lanes waits the 3 cycles of an
idle packer plus up to 3 cycles to the lane's next flit slot, so the 4-cycle
bound holds only under load (``eight_lanes_late_slots``).

At 16 lanes a reserved flit whose slot 14 no message takes goes out with it
empty. Under load that happens when the message went into an earlier flit
opened for it, because the next reserved flit would have left more than 8
cycles after the acceptance, for example behind a time flit. The mixed
efficiency test sends 3 and 0 of about 2,470 reserved flits each way with
slot 14 empty.
