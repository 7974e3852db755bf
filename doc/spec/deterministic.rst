Deterministic class
===================

The deterministic class carries 16-byte messages from the slave port of one
die to the master port of the other, where each message is delivered in the
first cycle at or after its launch time plus L. The send queue on the sending
die stamps every message with its launch time and passes it to the packer,
which puts it in slot 14 of a sequenced flit. The release buffer on the
receiving die rebuilds the full launch time from the header field, adds L and
holds the message until that deadline. A message that cannot meet its
deadline is delivered as soon as it can be, with its late flag set, and it is
never delivered early.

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
``tm_locked``          in   1     time is locked to the other die
``tm_mono``            in   64    monotonic time, 48.16 ns
``cfg_det_l``          in   8     L shadow
``cfg_det_l_commit``   in   1     commit the shadow, one-cycle pulse
``dt_valid``           out  1     a message is offered to the packer
``dt_msg``             out  128   the message
``dt_release``          out  16    launch field for the header
``dt_deadline``        out  32    full deadline, for the late bit of the replay unit
``pk_dt_ready``        in   1     the packer takes the message
=====================  ===  ====  =============================================

Release buffer (``abd_det_release``):

=====================  ===  ====  =============================================
Port                   Dir  Bits  Meaning
=====================  ===  ====  =============================================
``rx_det_valid``       in   1     a slot 14 message arrives
``rx_det_msg``         in   128   the message
``rx_det_release``      in   16    its launch field
``rx_det_late``        in   1     its late bit
``ls_flush``           in   1     link lost, one-cycle pulse
``tm_mono``            in   64    monotonic time, 48.16 ns
``cfg_det_l``          in   8     L shadow
``cfg_det_l_commit``   in   1     commit the shadow, one-cycle pulse
``m_det_valid``        out  1     a message is delivered, no ready
``m_det_data``         out  128   the message
``m_det_late``         out  1     the message is late
``st_det_l_active``    out  8     committed L, shown in ``DET_L[15:8]``
``st_det_slack_min``   out  16    smallest slack seen, ``STAT_DET_SLACK``
``ev_det_late``        out  1     one pulse per late delivery
=====================  ===  ====  =============================================

Time and units
--------------

Launch times and deadlines are counts of 1/16 ns on ``tm_mono``, 32 bits
wide, which is ``tm_mono[43:12]``. They are compared as signed 32-bit
differences, so the wrap of the count every 268 ms is harmless. Both units use
``tm_mono`` and never the visible time, because ``tm_mono`` is not stepped
after lock. A step of the visible time by software therefore moves neither a
launch stamp nor a pending release. A nominal
cycle of 3 ns is 48 units, and L cycles are ``48 * L`` units.

A cycle reaches time ``T`` when ``tm_mono[43:12] - T``, taken as a signed
32-bit number, is zero or positive in that cycle.

Send queue
----------

``s_det_ready`` is high only when all of these hold:

* Reset is not asserted, ``ls_active`` and ``tm_locked`` are high and
  ``ls_flush`` is low.
* The queue has room. It holds 4 messages, including one being stamped.
* No message was accepted in the last 7 cycles, or in the last 15 cycles when
  that earlier message was accepted with ``ls_width8`` high.

At the full rate a message is therefore accepted every 8 cycles on 16 lanes
and every 16 cycles on 8 lanes, which is one message per four flit times.

The launch time of a message is ``tm_mono`` in the cycle it is accepted,
rounded up to the next 1/16 ns, so that truncation never makes a release
early. As a count, ``launch = ceil(tm_mono / 2^12)`` modulo ``2^32``.
``dt_release`` is bits 15:0 of it and ``dt_deadline`` is ``launch + 48 * L``,
with L the committed L in the acceptance cycle.

Messages are offered in order, from the second cycle after acceptance, and an
offer is held until ``pk_dt_ready`` takes it. ``ls_flush`` drops every queued
message and the one being stamped. The send queue never sets the late bit.
The replay unit sets it from ``dt_deadline`` when a flit leaves after the
deadline, on the first send and on every replay.

Release buffer
--------------

**Launch recovery.** In the arrival cycle, with ``now = tm_mono[43:12]``, the
receiver takes ``delta = now[15:0] - rx_det_release`` as a signed 16-bit number
and rebuilds ``launch = now - delta``. This gives the right launch while the
message arrives less than 2,048 ns (about 680 cycles) after it was launched,
and the normal path takes a few tens of cycles. For example, with ``now =
0x0001_0010`` and a field of ``0xFFF0`` the delta is 32 and the launch is
``0x0000_FFF0``, across the wrap of the field. A message held longer, for
example through a retrain, has already passed its deadline when it leaves the
sender, so it arrives with the late bit set and the recovered launch is not
used.

**Deadline.** The deadline is ``launch + 48 * L``, with L chosen by the commit
rule below. A message that arrives with ``rx_det_late`` set gets the arrival
time ``now`` as its deadline and is released as soon as it reaches the head.

**Release.** Messages are released one at a time in arrival order. The oldest
message is delivered on ``m_det_valid`` in the first cycle that reaches its
deadline, or as soon after it as the buffer allows. The master port has no
ready. A message is released exactly in the first cycle that reaches its
deadline, call it cycle ``d``, when all of these hold:

* It arrived without the late bit, at least 6 cycles before ``d``.
* The message ahead of it was released before ``d``.
* The message two ahead of it was released at least 3 cycles before ``d``.

Otherwise it is released after ``d`` and no later than the largest of ``d``,
its arrival cycle plus 6 and the release of the message ahead plus 3.

**Late flag.** ``m_det_late`` is set with a message, and ``ev_det_late``
pulses, when the message arrived with its late bit set or when it is released
in a cycle other than the first that reaches its deadline. So a message whose
deadline has passed on arrival is late, and so is the second of two messages
due in one cycle.

**Order.** Deadlines rise in arrival order in normal operation. When a message
is due earlier than the one ahead of it, for example just after L is lowered,
it waits behind it and is released late.

**Capacity.** The buffer holds 32 messages in RAM and two more ready for
release. At the full rate and L = 255 at most 32 messages are within L of
their launch at any time, and the tests see up to 29 held. An arrival that
finds the buffer full is dropped. This needs a sender that breaks the rate
limit, and an assertion checks that it never happens. Arrivals come at most
every other cycle, as flits do.

**Flush.** ``ls_flush`` drops every held message, every arrival still being
processed and an arrival in the flush cycle. A message that is due in the flush cycle itself is still delivered
in that cycle. A flush does not change L or the slack statistic.

**Slack.** ``st_det_slack_min`` is the smallest slack of any message that has
arrived since reset, where the slack is ``deadline - now`` at arrival in whole
cycles of 48 units, rounded down, and 0 when negative or when the late bit was
set. It reads ``0xFFFF`` after reset until the first arrival, and an arrival in
cycle ``k`` is included from cycle ``k+6``. For example, a message that arrives 30 cycles after
launch with L = 96 has a slack of 65 or 66 cycles, depending on where the
arrival falls within a cycle.

Committed L
-----------

``cfg_det_l`` is the shadow of L and ``cfg_det_l_commit`` commits it. Both
units of a die hold the same committed L, which is 96 after reset. A shadow
below 32 is committed as 32, and 255 is the largest value the field holds.

A commit pulse in cycle ``c`` takes effect in cycle ``c+1``. From that cycle
``st_det_l_active`` shows the new L and the send queue uses it for every
message it accepts. The commit instant is ``tm_mono`` of cycle ``c+1``,
rounded up as a launch time is. At the receiver, a message whose launch is at
or after the commit instant uses the new L, and an earlier launch uses the L
in force before the commit. So a message launched just before a commit keeps
its old L even when it arrives well after the commit.

Commits take effect at least 1,024 cycles apart. A pulse that comes sooner is
held, with the shadow value of its cycle, and takes effect 1,024 cycles after
the previous commit. When several pulses are held the last one wins. This
keeps the window longer than any launch that can be recovered, so no more
than two values of L ever apply to the messages a die can still receive.

The outcome is that no message is released earlier than launch plus the L it
was launched under. Raising L leaves a gap of the difference in releases and
makes nothing late. Lowering L by ``k`` cycles makes messages launched in the
first ``k`` cycles after the commit due before older messages. They wait
behind them and are released late, which at the full rate is about ``k / 8``
messages. For example, lowering L from 150 to 40 makes about 14 messages late.

Each die uses its own committed L for the messages it sends and the messages
it receives, and software writes the same L to both dies. The two commits
happen at different instants. For a message launched between them the
receiver's rule decides the release, and the sender's late bit is computed
with the sender's L. When that matters, software stops the class around the
commits.

Reset
-----

Reset empties both units, sets L to 96 and the slack statistic to ``0xFFFF``.
``s_det_ready`` and ``m_det_valid`` are low during reset and
``s_det_ready`` can be high in the first cycle after it. A reset of one die
alone drops the messages it holds. Messages already sent by the other die
arrive after the reset and are released by the normal rules, late if their
deadline has passed.

Measured results
----------------

The unit testbench joins both units through a Python link with a random
packer wait of 1 to 5 cycles, 26 cycles from the flit header to the
receiver, and a replay of 56 more cycles on 2% of the messages (never two
within 250 cycles). The counters of the two dies follow one true time, each
with its own offset below one cycle, and the 32-bit count wraps during every
test.

==============================================  ==============================
Case                                            Result
==============================================  ==============================
shared clock, L = 96, 10,000 messages           all on time, latency 97 cycles
                                                for every message
clocks 100 ppm apart, L = 96, 1,500 messages    all on time, latency 96.3 to
                                                97.3 cycles
L = 255 at the full rate, 600 messages          all on time, up to 29 held
L raised and lowered with messages pending      late only after a fall of L
                                                and while L = 32 is below the
                                                link latency
==============================================  ==============================

The latency is counted from the acceptance cycle to the release cycle, so it
includes the rounding of the launch and the offset between the two counters.
