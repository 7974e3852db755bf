Deterministic class
===================

The deterministic class is two small units. The send queue stamps a message
with its launch time and deadline and keeps it in a flop FIFO until the
packer takes it. The release buffer turns the launch field back into a
deadline, keeps the messages in a single-port RAM and delivers the head in
the cycle its deadline is reached. Both carry a copy of the same commit logic
for L, so they agree on L without a wire between them.

.. code-block:: text

   s_det_* --> stamp (launch, +48L) --> FIFO (4) --> dt_* --> packer

   rx_det_* --> A: delta, since commit --> B: launch, choose L --> C: deadline
                                                                     |
                        +--------- bypass when the RAM is empty -----+
                        |                                            |
                        v                                            v
                 head, next (flops) <------ read ------ RAM 32 x 161, write
                        |
                 now >= deadline? --> m_det_*

========================================  ====================================
File                                      Contents
========================================  ====================================
``rtl/stream/abd_det_tx.v``               rate limit, stamp and send FIFO
``rtl/stream/abd_det_release.v``          launch recovery, RAM, head pair, release
``rtl/stream/abd_det_commit.v``           committed L and the commit hold window
``rtl/checkers/abd_det_tx_chk.sv``        send queue assertions
``rtl/checkers/abd_det_release_chk.sv``   release buffer assertions
========================================  ====================================

Send queue
----------

A 4-bit counter is loaded with 7 (15 on 8 lanes) at every acceptance and
counts down. ``s_det_ready`` is that counter at zero, room in the FIFO, and
the link and lock inputs, so it follows ``ls_active`` and ``tm_locked`` in the
same cycle. The stamp takes two cycles. In the acceptance cycle we round
``tm_mono[43:12]`` up, which is a 32-bit increment. In the next cycle we add
``48 * L``, which is registered as ``32 L + 16 L`` from the committed L, and
write the message into the FIFO. Each of the two stages has one 32-bit adder.

The FIFO is four entries of 176 bits (message, launch field and deadline). At
the full rate the packer takes a message within a few cycles, so one entry is
enough in normal operation and the rest covers a packer stalled by a replay.

Release buffer
--------------

The arrival pipeline has three stages, each with at most one 32-bit adder.

======  =======================================================================
Stage   Work
======  =======================================================================
A       ``delta = now[15:0] - launch`` and ``since = now - commit``
B       ``launch = now - delta``, and the old L when ``since - delta`` is
        negative
C       ``deadline = launch + 48 L`` and the slack in 1/16 ns
======  =======================================================================

Stage A also copies the two spans (48 times the old and the new L), so a
commit that lands while a message is in the pipeline cannot mix the values.
Stages D and E turn the slack into cycles and keep the minimum. We divide by
48 as a shift by 4 and a multiply by 2731 followed by a shift by 13, which is
exact for every slack that can occur.

The buffer is 32 entries of 161 bits (message, deadline and late bit), which
is over the 4,096-bit limit for flops, so it sits behind ``abd_ram_sp``. The
RAM has one port, so a cycle either writes or reads it, never both. Writes
win, and they come at most every other cycle, so a read waits one cycle at
most.

The two oldest messages sit in flops (``head_reg`` and ``next_reg``). A new
entry goes straight into them when the RAM is empty and no read is in flight.
Otherwise it is written to the RAM, and we read the RAM whenever the pair and
the read in flight leave a free place. The read does not look at this cycle's
release, to keep the release compare off the RAM address path. When the head
goes, ``next_reg`` moves up at once, and the third message arrives from the
RAM three cycles later. That is why three messages due together come out in
cycles ``d``, ``d+1`` and ``d+3``.

The release compare is ``now - head_deadline`` and its sign bit drives
``m_det_valid`` directly. We keep it combinational because the release has to
happen in the cycle whose time reaches the deadline, and a registered compare
would need a prediction of the next ``tm_mono``, which the servo can trim.
The path is one 32-bit subtract from the ``tm_mono`` flops and the head flops.
The late flag uses a second compare in parallel, against the time of the
previous cycle (``now_prev_reg``): if that had already reached the deadline,
this is not the first cycle at or after it.

A message that arrives with the late bit takes its arrival time as deadline
and no span, so a launch field that has wrapped during a long retrain cannot
hold it.

Committed L
-----------

``abd_det_commit`` keeps L, a 10-bit hold counter and one held commit. A pulse
outside the hold window updates L at once and starts the window, and
``l_apply`` pulses in the next cycle, when the new L is in use. A pulse inside
the window is stored with its clamped shadow value and applied when the window
runs out. The release buffer records the commit instant and the two spans on
``l_apply``. The send queue does not need ``l_apply``, because it uses L in
the cycle it accepts a message.

Verification
------------

The unit test in ``dv/unit/det`` runs the send queue of one die and the release
buffer of the other in one simulation with two clocks. A Python link takes the
offers at random slot 14 times, applies the replay unit's late rule from the
modelled deadline and delivers the message to the receiver after the channel
latency, with an occasional replay or retrain. The reference model in
``det_model.py`` is written from the specification and predicts the launch,
deadline, L, release cycle, late flag and slack of every message.

===================  ==========================================================
Test                 What it covers
===================  ==========================================================
det_shared_clock     10,000 messages at full rate with replays, one latency
det_offset_clock     clocks 100 ppm apart, latency within a cycle of L
det_rate_limit       one message per 8 or 16 cycles, port closed outside ACTIVE
                     and lock, reset of the sending die in mid-traffic
det_l_commit         L raised and lowered with messages pending, held commits,
                     a shadow below 32
det_l255_full_rate   L = 255 at full rate with the buffer nearly full
det_flush            flush of both dies with messages queued and held, reset of
                     the receiving die in mid-traffic
det_late_paths       retrain hold, late bit with a wrapped field, deadline past
                     on arrival, three due at once, a deadline out of order
===================  ==========================================================

The checkers assert the rate limit, the hold of an offer, the range of the
deadline, that the RAM is never read and written in one cycle, that the
buffer never overflows, and that a release is never early and is flagged
late when it is not in the first cycle that reaches the deadline.
