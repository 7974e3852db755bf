Deterministic class
===================

The deterministic class carries 16-byte messages from the slave port of one
die to the master port of the other, where each message is delivered in the
first cycle at or after its release time. The sending die fixes the release
time when it accepts the message: the launch time plus L, with L the sending
die's own committed L. The send queue passes the message and the low 16 bits
of its release time to the packer, which puts them in slot 14 and the header
of a sequenced flit. The release buffer on the receiving die rebuilds the full
release time from the header field and holds the message until then, so the
receiving die needs no L of its own. A message that cannot meet its release
time is delivered as soon as it can be, with its late flag set, and it is
never delivered early. A message that a link loss drops is counted in
``STAT_DET_DROP`` by the die that held it, so every accepted message is
either released on the far die or counted (see Link loss).
With the two clocks apart, latency counts whole receiver cycles from the
acceptance edge to the release edge, and is L - 1 to L + 1.

Ports
-----

Send queue (``abd_det_tx``):

=====================  ===  ====  =============================================
Port                   Dir  Bits  Meaning
=====================  ===  ====  =============================================
``s_det_valid``        in   1     a message is offered
``s_det_ready``        out  1     the message is taken
``s_det_data``         in   128   message, byte ``k`` in bits ``8k+7:8k``
``ls_active``          in   1     link is ACTIVE
``ls_width8``          in   1     link runs on 8 lanes
``ls_flush``           in   1     link lost, one-cycle pulse
``tm_locked``          in   1     time is locked on both dies (the time
                                  unit's ``tm_locked`` and ``tm_far_locked``)
``tm_mono``            in   64    monotonic time, 48.16 ns
``cfg_det_l``          in   8     L shadow
``cfg_det_l_commit``   in   1     commit the shadow, one-cycle pulse
``st_det_l_active``    out  8     committed L, shown in ``DET_L[15:8]``
``st_det_drop``        out  3     messages dropped by ``ls_flush``, valid in
                                  the flush cycle and 0 in every other cycle
``dt_valid``           out  1     a message is offered to the packer
``dt_msg``             out  128   the message
``dt_release``         out  16    release field for the header
``dt_deadline``        out  32    full release time, for the late bit of the replay unit
``pk_dt_ready``        in   1     the packer takes the message
=====================  ===  ====  =============================================

Release buffer (``abd_det_release``):

=====================  ===  ====  =============================================
Port                   Dir  Bits  Meaning
=====================  ===  ====  =============================================
``rx_det_valid``       in   1     a slot 14 message arrives (``dl_det_valid``
                                  of the loss count unit)
``rx_det_msg``         in   128   the message
``rx_det_release``     in   16    its release field
``rx_det_late``        in   1     its late bit
``tm_mono``            in   64    monotonic time, 48.16 ns
``tm_mono_step``       in   1     ``tm_mono`` of this cycle comes from a
                                  servo step
``m_det_valid``        out  1     a message is delivered, no ready
``m_det_data``         out  128   the message
``m_det_late``         out  1     the message is late
``st_det_slack_min``   out  16    smallest slack seen, ``STAT_DET_SLACK``
``ev_det_late``        out  1     one pulse per late delivery
``ev_det_overflow``    out  1     an arrival dropped because the buffer is full
=====================  ===  ====  =============================================

Loss count (``abd_det_loss``):

=====================  ===  ====  =============================================
Port                   Dir  Bits  Meaning
=====================  ===  ====  =============================================
``ls_flush``           in   1     link lost, one-cycle pulse
``ls_link_init``       in   1     first cycle of a new link, one-cycle pulse
``ls_state``           in   4     ltsm state, for the exit from SBINIT
``st_det_drop``        in   3     send queue drops at the flush
``dt_valid``           in   1     send queue offer
``pk_dt_ready``        in   1     the packer takes the offer
``pk_flit_valid``      in   1     a flit is offered to the replay unit
``pk_flit_kind``       in   2     its kind
``pk_flit_det``        in   1     its header bit ``DETP``, slot 14 carries a
                                  deterministic message
``rp_flit_ready``      in   1     the replay unit takes the flit
``rx_ack_valid``       in   1     an ack arrives from the far die
``rx_ack_seq``         in   8     its sequence number
``rx_my_ack_seq``      in   8     the sequence number our receiver expects
``rx_det_valid``       in   1     our receiver delivers a slot 14 message
``dl_det_valid``       out  1     the message goes on to the release buffer
``ls_far_report``      in   1     an SBINIT request arrives, one-cycle pulse
``ls_far_known``       in   1     its report bit ``K``
``ls_far_seq``         in   8     its reported sequence number ``E``
``dl_report_known``    out  1     our report bit, for our SBINIT requests
``dl_report_seq``      out  8     our reported sequence number
``ev_det_overflow``    in   1     the release buffer dropped an arrival
``ev_det_drop``        out  4     messages counted as dropped in this cycle,
                                  added to ``STAT_DET_DROP``
=====================  ===  ====  =============================================

Time and units
--------------

Launch and release times are counts of 1/16 ns on ``tm_mono``, 32 bits wide,
which is ``tm_mono[43:12]``. They are compared as signed 32-bit differences,
so the wrap of the count every 268 ms is harmless. Both units use ``tm_mono``
and never the visible time, because ``tm_mono`` is not stepped after lock. A
step of the visible time by software therefore moves neither a release time
nor a pending release. A nominal cycle of 3 ns is 48 units, and L cycles are
``48 * L`` units.

A cycle reaches time ``T`` when ``tm_mono[43:12] - T``, taken as a signed
32-bit number, is zero or positive in that cycle.

Send queue
----------

The launch time of a message is ``tm_mono`` in the cycle it is accepted,
rounded up to the next 1/16 ns so that truncation never makes a release
early: ``launch = ceil(tm_mono / 2^12)`` modulo ``2^32``. Its release time is
``launch + 48 * L``, with L the committed L of the acceptance cycle (see
Committed L). ``dt_deadline`` is the release time and ``dt_release`` its bits
15:0.

``s_det_ready`` is high exactly when all of these hold:

* Reset is not asserted, ``ls_active`` and ``tm_locked`` are high and
  ``ls_flush`` is low.
* The queue has room. It holds 4 messages, including one being stamped.
* No message was accepted in the last 7 cycles, or in the last 15 cycles when
  that earlier message was accepted with ``ls_width8`` high.
* The release floor allows it: the release time that a message accepted in
  this cycle would get is at least ``R + 384`` (``R + 768`` when the last
  message was accepted with ``ls_width8`` high), where ``R`` is the release
  time of the last accepted message, as a signed 32-bit difference. There is
  no floor after reset or ``ls_flush`` until the next message is accepted.

At a constant L and the nominal time increment the floor adds nothing to the
rate rule, so a message is accepted every 8 cycles on 16 lanes and every 16
cycles on 8 lanes, which is one message per four flit times. When the local
time runs slow of nominal, for example a clock 100 ppm fast under a locked
servo, eight cycles can add up to 383 units and the port then opens one cycle
later now and then. After a commit that lowers L the floor keeps the port
closed until the new release times have passed the old ones (see Committed
L).

Messages are offered in order, from the second cycle after acceptance, and an
offer is held until ``pk_dt_ready`` takes it. ``ls_flush`` drops every queued
message and the one being stamped, and ``st_det_drop`` gives their number in
the flush cycle, counting a message that the packer takes in that same cycle
as dropped by the queue. The send queue never sets the late bit.
The replay unit sets it from ``dt_deadline`` when a flit leaves after the
release time, on the first send and on every replay.

Release buffer
--------------

**Release time recovery.** In the arrival cycle, with ``now =
tm_mono[43:12]``, the receiver takes ``delta = now[15:0] - rx_det_release`` as
a signed 16-bit number and rebuilds ``release = now - delta``. This gives the
right time while the message arrives less than 2,048 ns (about 680 cycles)
before or after its release time. For example, with ``now = 0x0001_0010`` and
a field of ``0xFFF0`` the delta is 32 and the release time is ``0x0000_FFF0``,
across the wrap of the field. A message held longer, for example through a
retrain, leaves the sender after its release time, so it arrives with the late
bit set and the recovered time is not used. A message that arrives with
``rx_det_late`` set gets the arrival time ``now`` as its release time and is
released as soon as it reaches the head.

**Release.** Messages are released one at a time in arrival order. The oldest
message is delivered on ``m_det_valid`` in the first cycle that reaches its
release time, or as soon after it as the buffer allows. The master port has no
ready. A message is released exactly in the first cycle that reaches its
release time, call it cycle ``d``, when all of these hold:

* It arrived without the late bit, at least 6 cycles before ``d``.
* The message ahead of it was released before ``d``.
* The message two ahead of it was released at least 3 cycles before ``d``.

Otherwise it is released after ``d`` and no later than the largest of ``d``,
its arrival cycle plus 6 and the release of the message ahead plus 3.

**Late flag.** ``m_det_late`` is set with a message, and ``ev_det_late``
pulses, when any of these holds:

* the message arrived with its late bit set;
* it is released in a cycle other than the first that reaches its release
  time;
* it is released in a cycle in which ``tm_mono_step`` is high.

So a message whose release time has passed on arrival is late, and so is the
second of two messages due in one cycle. The third case covers a forward step
of the servo (Time unit, Time base and visible time). A step puts ``tm_mono``
past every release time it skips, and the step cycle is then the first to
reach them, although their true time has already passed. Every message
released in a step cycle is flagged, also one that would have been due in
that cycle without the step, and the messages behind it come out in later
cycles and are late by the second case. ``tm_mono_step`` is high in exactly
the cycles whose ``tm_mono`` is the first to include a servo step, forward or
back. A backward step only delays the releases it passes, and they are not
flagged. A step of the sending die's time does not move the release times it
has already stamped. Its messages still queued, in the packer or in the
replay window keep release times on the base that the step corrected, and
the far die releases them on those times without the late flag, unless the
replay unit finds the time passed when a flit leaves.

**Order.** Release times rise by at least 384 units from one message to the
next in arrival order, because the send queue keeps that floor and the link
keeps order. Two messages are therefore never due in the same receiver cycle,
even with the two clocks 100 ppm apart, and no message waits behind one that
is due later. A message that does arrive due earlier than the one ahead of it
(only a test can send one) waits behind it and is released late.

**Capacity.** The buffer holds 32 messages in RAM and two more ready for
release. A message waits from its arrival to its release time, at most L less
the shortest transit (about 12 cycles), and release times are at least 8
cycles apart, so at L = 255 at most 31 messages wait at any time, whatever the
commits. The tests see up to 29 held. An arrival that finds the buffer full is
dropped and pulses ``ev_det_overflow``, which counts it in
``STAT_DET_DROP``. This needs a sender that breaks the send queue rules, and
an assertion checks that it never happens. Arrivals come at most every other
cycle, as flits do.

**Link loss.** The release buffer has no flush. A link loss leaves every held
message, every arrival still in the arrival pipeline and an arrival in the
flush cycle in place, and they are released on their cycles by the rules
above, because ``tm_mono`` keeps running through the loss. Every held release
time lies at most ``48 * 255`` units after its launch, while a new link needs
more than 640 cycles of lane test before the first new message can arrive, so
the held messages have all left before anything of the next link arrives and
the order rule holds across the loss. A loss does not change the slack
statistic.

**Slack.** ``st_det_slack_min`` is the smallest slack of any message that has
arrived since reset, where the slack is ``release - now`` at arrival in whole
cycles of 48 units, rounded down, and 0 when negative or when the late bit was
set. It reads ``0xFFFF`` after reset until the first arrival, and an arrival
in cycle ``k`` is included from cycle ``k+6``. For example, a message that
arrives 30 cycles after launch with L = 96 has a slack of 65 or 66 cycles,
depending on where the arrival falls within a cycle.

Committed L
-----------

``cfg_det_l`` is the shadow of L and ``cfg_det_l_commit`` commits it. The
committed L belongs to the send queue and is 96 after reset. A shadow below 32
is committed as 32, and 255 is the largest value the field holds. Commits may
come at any rate, one every cycle included.

A commit pulse in cycle ``c`` takes effect in cycle ``c+1``. The L that
governs a message is the committed L of the sending die in the cycle the
message is accepted at ``s_det``: a message accepted in cycle ``c`` or earlier
keeps the old L, and one accepted in cycle ``c+1`` or later gets the new L.
The L is part of the release time, which travels with the message, so nothing
that happens after acceptance changes it, neither a later commit on either die
nor the receiving die's own L. ``DET_L[15:8]`` (``st_det_l_active``) shows
the committed L of the local send queue, which is the L that a message
accepted in the same cycle would get. It changes in cycle ``c+1``. It says
nothing about the messages that the die receives.

A commit while messages are in flight has these outcomes:

* No message is released early, because every release time is fixed before
  the message leaves the sender and the receiver never releases before it.
* No message that reaches the receiver in time is flagged late, because
  release times stay in arrival order at least 8 cycles apart, so a message
  never waits behind another.
* Every message accepted after the commit is released exactly its own L after
  its launch, provided it arrives at least 6 cycles before its release time.

Raising L leaves a gap of the difference in the stream of releases. Lowering
L from L1 to L2 closes the port: the next message is accepted only when its
release time reaches the last release time plus 8 cycles, which at the full
rate is ``L1 - L2`` cycles later than the rate rule alone would allow. For
example, a commit from 255 to 32 at the full rate keeps the port closed for
231 cycles after the last message of L = 255, and a commit back up opens it
at once. Software can therefore change L at any time and on one die alone.

Link loss
---------

Every message accepted at ``s_det`` ends in exactly one of two ways: it is
released on the far die's ``m_det``, or it is counted once in
``STAT_DET_DROP`` of the die that dropped it. The only exceptions come from a
reset (see Reset). A link loss is the ``ls_flush`` pulse of the link unit,
whatever its cause: the retrain limit, a malformed R descriptor, a reset of
either die, a far die's SBINIT request or a retrain that fails (Link, Link
loss, far reset and failure). The flush cycle is the cycle of that pulse.

On the sending die a message is in one of three places at the flush, and the
loss count unit (``abd_det_loss``) counts it as follows.

=================================  ==========================================
Place at the flush                 Outcome
=================================  ==========================================
send queue or stamp stage          dropped, counted from ``st_det_drop``
taken by the packer before the     dropped, counted
flush cycle, its flit not yet
taken by the replay unit
flit taken by the replay unit and  kept as unacknowledged until the far die
not acknowledged before the flush  reports what it received, then counted
cycle                              when the far die did not receive it
=================================  ==========================================

A message that the packer takes in the flush cycle itself is counted once, by
the send queue. The replay unit never takes a flit in the flush cycle.

The receiving die keeps what it has received. Its release buffer has no flush,
so every message whose flit its receiver accepted before its own flush cycle
is released on its cycle. Nothing else of the lost link reaches the buffer.
The receiver accepts no flit in the flush cycle, because the clear wins over
an acceptance (Replay, Events in one cycle). From the cycle after the flush
up to and including the cycle of the next ``ls_link_init``, the loss count
unit holds ``dl_det_valid`` low, so a message that the receiver still takes
from beats of the lost link in that time is dropped without a count. Its flit
is not in the report below, so the sending die counts it.

**Window.** The loss count unit follows the replay window from the flits that
the replay unit takes and the acks it receives, exactly as the replay unit
does (Replay, Acting on acks and naks). ``W`` is the sequence number of the
next flit, ``S`` the oldest one not acknowledged, and both restart at 0 on
``ls_link_init`` and ``ls_flush``. An ack in the flush cycle is not applied.
For each of the 64 replay entries (the low 6 bits of the sequence number) the
unit keeps one bit that tells whether the flit taken into that entry carries
a deterministic message (header bit ``DETP``). At the flush it keeps ``S``,
``W`` and the 64 bits as the pending range, which holds the flits ``S`` to
``W - 1``.

**Report.** Each die keeps a report of what its own receiver took in the last
link, a bit ``K`` and a sequence number ``E``:

===========================================  ===============================
Event                                        Report
===========================================  ===============================
reset                                        ``K = 0``, ``E = 0``
flush                                        ``K = 1``, ``E = rx_my_ack_seq``
                                             of the flush cycle
the ltsm leaves SBINIT for LANETEST          ``K = 1``, ``E = 0``
===========================================  ===============================

``rx_my_ack_seq`` in the flush cycle is the sequence number the receiver
expects next, so the flits before ``E`` are exactly those whose messages went
to the release buffer. The report is sent in every SBINIT request, ``K`` in
bit 49 and ``E`` in bits 47:40 (Link, Messages). It cannot change while the
die is in SBINIT. ``K = 0`` means that the die does not know, which is the
case after its reset. From LANETEST on, the receiver has taken nothing of the
new link, and a link that is lost before ``ls_link_init`` leaves ``E = 0``,
which is right.

**Resolution.** The pending range is settled by the first SBINIT request that
the die receives since its last ``ls_link_init``, counting the request that
takes the die down from ACTIVE or RETRAIN one cycle before its flush. With
``K = 1`` and ``E`` inside the range (``E - S`` no more than ``W - S``, modulo
256), the unit counts the flagged flits ``E`` to ``W - 1``. With ``K = 0``, or
``E`` outside the range, it counts every flagged flit ``S`` to ``W - 1``. If
the ltsm leaves SBINIT, for any state, before any SBINIT request has arrived
since the last ``ls_link_init``, the unit stops waiting and counts
every flagged flit ``S`` to ``W - 1``. Since the die cannot reach LANETEST
without an SBINIT request of the far die, this bound is reached only when no
SBINIT request of the far die arrives during a whole SBINIT of ours, which
lasts at least the 8 sends of our request (about 2,400 bit times) and at most
4,096 bit times (Link, Training). A far die that is alive sends one in that
time. If it is in FAILED, its back-off of 1,024 bit times ends first and it
sends its request on entering SBINIT, and in any other state it is in SBINIT
or goes there on our request. So the bound is reached only while the far die
is held in reset, has no power, or loses every frame to us on the sideband.
A report that arrives after that is ignored, and any flagged flit that the
far die had received is then both released and counted. The range can stay
pending while our die is in FAILED, and its counts then come after the
back-off.

The unit then steps through the range one entry a cycle and counts each
flagged flit in the cycle it reaches it, so the range is counted within 70
cycles of the settling request or exit. The send queue and packer counts are
on ``ev_det_drop`` in the cycle after the flush. All counts of a loss are
therefore in ``STAT_DET_DROP`` at the latest 70 cycles after the die leaves
SBINIT, which is long before its next ``ls_link_init``. ``IRQ_STATUS``
bit 10 is set in the cycle after any cycle with a count (Registers,
Interrupts).

The pairing of a report with a pending range is sound because each die that
had the link up flushes before it sends its next SBINIT request, and the
first request of the far die that we receive after our ``ls_link_init`` comes
from the far die's SBINIT after the loss of that same link. A request of an
earlier SBINIT cannot reach us in ACTIVE, because it leaves the far die ahead
of its test, map and aligned messages on the same line.

For example, die A has flits 10 to 17 unacknowledged when its retrain limit
takes the link down. Flits 11 and 15 carry deterministic messages, one
message waits in A's send queue and one in its packer. Die B had accepted
flits up to 13. A counts 2 in the cycle after its flush. A's SBINIT request
takes B down, and B's report becomes ``K = 1``, ``E = 14``. B's first SBINIT
request reaches A, and A counts flit 15, 3 in all. B releases the message of
flit 11 on its cycle.

Reset
-----

Reset empties all three units, sets L to 96, clears the release floor, sets
the slack statistic to ``0xFFFF``, clears the report (``K = 0``) and the
pending range, and clears the counters. ``s_det_ready`` and ``m_det_valid``
are low during reset and ``s_det_ready`` can be high in the first cycle after
it. The release buffer takes an arrival from the first cycle after reset on
and releases it by the normal rules, late if its release time has passed.
Between two dies nothing of the lost link arrives after a reset, because the
receiver takes flits only in ACTIVE of the next link.

A reset of die X alone is a link loss for die Y, and X loses whatever it
holds without counting it. Counts that X made before its reset are lost with
its counters. Of the messages accepted before the reset, exactly these are
neither released nor counted:

* every message accepted at X's ``s_det`` whose flit Y's receiver had not
  accepted before Y's flush cycle (Y releases those it had accepted);
* every message of Y whose flit X's receiver had accepted, that X had not
  released at its reset, and whose flit Y had seen acknowledged before its
  flush cycle.

And exactly these are both released and counted: every message of Y that X
released before its reset and whose flit Y had not seen acknowledged before
its flush cycle, because X's report reads ``K = 0`` and Y then counts every
flagged flit of its range. So for the messages sent from one die to the other,
the accepted ones equal the released ones plus the counts of both dies, less
the messages both released and counted, plus the messages lost, with the
counts read before and after a reset as the test needs them.

Measured results
----------------

The unit testbench joins both units through a Python link with a random
packer wait of 1 to 5 cycles, 26 cycles from the flit header to the receiver
(16 in the commit tests), and a replay of 56 more cycles on 2% of the messages
(never two within 250 cycles). The counters of the two dies follow one true
time, each with its own offset below one cycle, and the 32-bit count wraps
during every test. The model predicts ``s_det_ready`` in every cycle and the
release cycle and late flag of every message.

==============================================  ==============================
Case                                            Result
==============================================  ==============================
shared clock, L = 96, 10,000 messages           all on time, latency 97 cycles
                                                for every message
clocks 100 ppm apart, L = 96, 1,500 messages    all on time, latency 96.3 to
                                                97.3 cycles
L = 255 at the full rate, 600 messages          all on time, up to 29 held
L raised and lowered in mid-traffic (150, 40,   591 messages, none late, each
255, 32, 120, 96) on the sender only            at its own L
commits 255, 100, 32 one cycle apart, source    none late, release steps of at
offering every cycle, then 32, 100, 255         least 384 units, port closed
                                                72 and 231 cycles
three link losses with messages queued on the   every held message released
sender and held on the receiver                 on its cycle, none late, 278
                                                released and 12 counted by the
                                                queue, every accepted message
                                                one or the other
servo steps of the receiver's time by +20, +7,  the release in each forward
-12 and +97 cycles with messages held           step cycle flagged, the
                                                skipped ones late, none
                                                flagged at the backward step
loss count unit alone, 14 link losses settled   every count and report as the
by every rule of Link loss, a reset while a     model gives, 101 counted
range is pending                                in all
==============================================  ==============================

The latency is counted from the acceptance cycle to the release cycle, so it
includes the rounding of the launch and the offset between the two counters.
