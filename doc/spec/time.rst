Time unit
=========

The time unit keeps two 64-bit counters in 48.16 ns. ``tm_mono`` is the
monotonic base. It advances every cycle by ``cfg_time_inc`` (8.24 ns, 3.0 ns
by default) plus the servo's rate trim and phase slew, and it is stepped only
by the servo before lock. ``cfg_time_inc`` must not be 0, and a new value
shows in the steps of ``tm_time`` four cycles after ``cfg_time_inc``
changes. Software never moves it, so deterministic launch
times and release deadlines, which run on it, are not disturbed by a time set
or step. ``tm_time`` is the visible time, ``tm_mono`` plus an offset. On the
time master (``cfg_time_master``) software sets and steps the offset. The
slave copies the master's offset from every time flit it receives, so a step
on the master reaches the slave's visible time at the next exchange while both
bases stay where they are.

Both dies send a time flit every ``cfg_sync_interval`` cycles while the link
is active. The slave measures its offset from the master's base from four
stamps and steers its own base with a PI servo. The unit also holds eight
event timers that fire at absolute visible times.

Time base and visible time
--------------------------

Inside, the base has 32 fraction bits below the nanosecond, 16 more than
``tm_mono`` shows, so the trim has a resolution of 2^-32 ns per cycle (about
7.8e-11 of the nominal rate). A base that has just left reset reads 0, and so
does the offset.

A software change of the offset takes effect as follows, for a pulse in cycle
``c``. Only the master acts on these pulses, and a set wins over a step given
in the same cycle.

=================  ==========================================================
Pulse              Offset (``tm_time - tm_mono``) from cycle ``c+2`` on
=================  ==========================================================
``cfg_time_set``   ``cfg_time_value`` minus ``tm_mono`` of cycle ``c+1``
``cfg_time_step``  the previous offset plus ``cfg_time_value`` (signed)
=================  ==========================================================

So after a set, ``tm_time`` in cycle ``c+1`` would have read exactly
``cfg_time_value``, and it reads that value plus one increment in cycle
``c+2``. On the slave, a flit with the master flag set that arrives with
``rx_time_valid`` in cycle ``r`` makes the offset equal to its payload offset
from cycle ``r+3`` on.

Sync exchange
-------------

The interval counter runs while ``ls_active`` is high and restarts when it
drops. The interval ``I`` is ``cfg_sync_interval``, except that values from 1
to 127 act as 128. A measurement needs the far die to name one of our last two
time flits, so an interval shorter than a round trip of a time flit with its
waits in the packer would make none at all. The counter reads 0 in the first
cycle with ``ls_active`` high and counts the cycles with ``ls_active`` high,
and an interval ends in the cycle in which it reads ``I - 1`` or more, after
which it reads 0 again. With the reset value of 256 an interval therefore ends
in the 256th cycle of ACTIVE and every 256 cycles after it. An interval ends
only in a cycle with ``ls_active`` high and ``cfg_sync_interval`` not 0, and
the unit raises ``tm_tx_req`` with a new payload in the next cycle and holds
both until ``pk_tm_ack``, also through a retrain. In a cycle in which the link
is lost (``ls_active`` and ``ls_retrain`` both low) the request is dropped
from the next cycle on, because the packer and the replay unit drop a time
flit then, so the first time flit of a new link is always built in that link.
A cycle with ``ls_active`` low never ends an interval, so ``tm_tx_req`` rises
only in a cycle after one with ``ls_active`` high. An interval that ends while
a request is still waiting, or before the departure stamp of the last time
flit has come, sends nothing more, and a value of 0 stops the exchange. Flits
are numbered from 0 after reset, and the number advances at each
``pk_tm_ack``.

The departure stamp of a time flit is the ``lt_time_stamp`` that follows its
``pk_tm_ack``. Because only one time flit waits for its stamp at a time, a
stamp always belongs to the last flit handed over. A stamp still owed when
``ls_active`` falls is given up, because the replay unit drops a time flit
whose first beat the lane has not taken when the link stops. The arrival stamp of a far flit is its ``rx_time_stamp``. The
unit keeps the last two of each, with their flit numbers, and the payload
carries the most recent one of each.

====================  ==========================================================
Payload bits          Content
====================  ==========================================================
7:0                   number of this time flit
8                     master flag, the sender's ``cfg_time_master``
9                     the departure stamp below is valid
10                    the arrival stamp below is valid
11                    lock flag, the sender's ``tm_locked`` when the payload
                      was built
15:12                 zero
23:16                 number of the flit whose departure stamp follows
31:24                 number of the far flit whose arrival stamp follows
95:32                 departure stamp of our previous time flit (our ``tm_mono``)
159:96                arrival stamp of the last far time flit (our ``tm_mono``)
223:160               the sender's offset (``tm_time - tm_mono``)
255:224               zero
====================  ==========================================================

When a far flit arrives, the unit looks up the arrival stamp of the far flit
named in bits 23:16 and the departure stamp of its own flit named in bits
31:24. It makes a measurement only if both valid bits are set and both
numbers are found among the two it keeps. A lost or corrupted time flit
therefore costs one or two measurements and never pairs stamps of different
flits. With the stamps

* ``t1``, the far departure (payload bits 95:32),
* ``t2``, our arrival stamp of that flit,
* ``t3``, our departure stamp of the flit named in bits 31:24,
* ``t4``, the far arrival stamp of it (payload bits 159:96),

the offset of our base from the far base is ``((t2 - t1) - (t4 - t3)) / 2``
(an arithmetic shift) and the path delay is ``((t2 - t1) + (t4 - t3)) / 2``.
A measurement with a negative delay is dropped. The offset figure assumes a
PHY whose latency is fixed in each direction. A word held after its
departure stamp, or delayed before its arrival stamp, adds to that
direction's path, and half of it shows as offset.

Every stamp is forgotten in each cycle with ``ls_active`` low (a retrain or
a link loss) and at a servo step, and no stamp is recorded and no measurement
is made in a cycle with ``ls_active`` low. Stamps taken across a step cannot
be compared, and a flit sent before a retrain may be replayed after it. The
first measurement after ``ls_active`` returns therefore uses four stamps
taken after it returned, which normally takes two sync intervals and the
flight of a time flit. A link loss (``ls_active`` and ``ls_retrain`` both
low) also clears the far flags below.

Servo
-----

Only the slave runs the servo, and only on measurements from a flit with the
master flag set that arrive with ``ls_retrain`` low. It steers on the
corrected offset ``o = m - C``, where ``m`` is the measured offset and ``C``
the path correction (see Path correction). ``cfg_servo_gain`` holds two shift
amounts.

=========  ====================  ============================================
Bits       Name                  Use
=========  ====================  ============================================
3:0        phase shift ``P``     the slew removes ``o / 2^P``
7:4        rate shift ``R``      the trim changes by ``-o / 2^(R+12)``
                                 ns per cycle
=========  ====================  ============================================

The reset value 0x42 gives ``P = 2`` and ``R = 4``. A measurement is handled
as below, where a cycle is ``cfg_time_inc`` and offsets beyond 32 ns are
clamped to 32 ns for the slew and the trim.

===========================================  ================================
Corrected offset ``o``                       Action
===========================================  ================================
not locked, ``|o|`` above one cycle and      ``tm_mono`` steps by ``-o``, the
above ``cfg_servo_step`` ns                  trim is kept
``|o|`` of half a cycle or more              a slew of ``-o / 2^P`` spread
                                             evenly over 64 cycles, and a trim
                                             update
``|o|`` below half a cycle                   a trim update only
===========================================  ================================

The half-cycle dead band keeps the phase where it is once the offset is
zero. With a shared clock the stamps are exact, so the corrected offset is
exactly zero after the first step and nothing moves from then on. During a
retrain no measurements arrive and the trim is held. ``tm_offset`` shows the
corrected offset of the last measurement on either die in whole ns (bits
63:16, so rounded down), signed and saturated to 32 bits, from cycle ``r+7`` for a far flit with ``rx_time_valid`` in cycle
``r``. On the master ``C`` is 0, so it shows the measured offset.

Path correction
---------------

A two-way exchange cannot tell a clock offset from a difference between the
two one-way paths. A path from the master that is longer by ``d`` reads as
an offset of ``d / 2``. The slave therefore keeps a signed path correction
``C`` in 48.16 ns. Both paths are taken to be equal when the link comes up,
so ``C`` is 0 after reset and after a link loss, and it is 0 while the die is
master. It changes only at a role change.

In the cycle after ``cfg_time_master`` falls, ``C`` is set to the last offset
the die measured while it was master, from a far flit with the master flag
clear and the lock flag set, since the last link loss. It is set to 0 if
there was none. That offset is the path difference the old slave corrected
for, seen from this side, so the new slave starts on the phase it already
has and the old slave, now master, keeps its base. A retrain leaves ``C`` as
it is, and the next measurement is an ordinary one.

A repair or degrade moves no stamp, so it needs no correction. Every arrival
stamp is taken on the earliest lane of the map the link came up with, even
after that lane has left the map (see the Arrival stamp section of Lanes and
deskew), and departure stamps are taken at the PHY. The one-way path of each
direction, as stamped, is therefore the same through every repair and
degrade in any order. For example, let the master's lanes come up with lane
0 at a skew of 0 words and the others at 1, and let lane 0 then fail and a
spare at a skew of 2 replace it. The earliest lane of the new map arrives a
word later and the latest one a word later as well, but the slave's stamps
still name the cycle in which lane 0 would have delivered the word, so the
measured offset does not move. With stamps on the earliest lane of the
current map, this repair would have made the path from the master one cycle
longer and the offset half a cycle larger with the clocks unchanged.

A path difference that is there when the link comes up is not seen. The
slave's base then settles up to half a cycle from the master's (a path
difference of up to one cycle), and stays there through repairs and
degrades.

Lock
----

``tm_locked`` is a register. It is high in cycle ``c+1`` exactly when all of
these hold in cycle ``c``:

* ``rst_n`` is high and the link is not lost (``ls_active`` or
  ``ls_retrain`` high).
* ``cfg_sync_interval`` is not 0.
* The silence timer is below ``16 * I``.
* The far role differs from ``cfg_time_master``.
* As master, ``ls_active`` has been high in a cycle since the last link loss
  (or reset). As slave, the servo is locked.

The far role is the master flag of the last far time flit with good CRCs.
Reset and a link loss set it to slave, a retrain keeps it, and a far flit
with ``rx_time_valid`` in cycle ``r`` sets it from cycle ``r+2`` on, so
``tm_locked`` is low from cycle ``r+3`` when that flit claims our role. Both
dies claiming master, or both slave, therefore leaves neither locked.

The silence timer counts the cycles with the link up (``ls_active`` or
``ls_retrain`` high) since the last good measurement, so a retrain counts as
well as ACTIVE. A good measurement is one made from a far flit whose master
flag differs from ``cfg_time_master``. The timer saturates and is updated in
every cycle by the first rule that applies:

=====================================  ====================================
Cycle                                  Timer from the next cycle
=====================================  ====================================
reset or link loss                     0
a good measurement                     0
``ls_active`` or ``ls_retrain`` high   the timer plus one
=====================================  ====================================

A measurement from a far flit with ``rx_time_valid`` in cycle ``r`` is made
in cycle ``r+4``, so it sets the timer to 0 from cycle ``r+5``, and a master
that was silent is locked again from cycle ``r+6``. With the link up all
along and no good measurement after that one, the timer reaches ``16 * I``
in cycle ``r+5+16*I`` and ``tm_locked`` is low from cycle ``r+6+16*I``. A
``cfg_sync_interval`` of 0 in cycle ``w`` makes it low from cycle ``w+1``.
With the reset interval of 256 cycles the lock is lost 4,096 cycles after
the last good measurement, in which a clock 100 ppm off moves the phase by
0.4 cycles and the dead band allows half a cycle more, so the offset stays
within one cycle. A degrade with its lane failure, the retrain and the two
intervals to the first measurement after it takes about 3,000 cycles, so
the lock is kept through it.

The servo's lock is set by the fourth measurement in a row whose corrected
offset is within one cycle. For a far flit with ``rx_time_valid`` in cycle
``r`` that is the fourth, ``tm_locked`` rises in cycle ``r+10``. The servo's
lock is lost, and its count of measurements in a row restarts, on a link
loss, while the die is master, while the silence timer is ``16 * I`` or
more, while ``cfg_sync_interval`` is 0 and when a measurement exceeds eight
cycles (that same measurement then steps the
base). After a loss the slave therefore needs four measurements again.

Each die also keeps the lock flag of the last time flit it received, as
``tm_far_locked``. A time flit with good CRCs sets it from cycle ``r+2`` when
its lock flag is set and its master flag differs from ``cfg_time_master`` in
cycle ``r+1``, and clears it from cycle ``r+2`` otherwise. Reset and a link
loss clear it, while a retrain keeps it. The role check matters when both
dies are master after a link up: each is locked as master until the other's
first time flit, and the far lock of that flit must not open its port in
the cycle before the far role closes it. A far
flit carries the sender's ``tm_locked`` of the cycle its payload was built.
The deterministic send queue takes messages only while both ``tm_locked``
and ``tm_far_locked`` are high, because the far die releases them on its
own base, which means nothing to us until it is locked (Deterministic class,
Send queue). After a link up the master's queue therefore opens at most one
sync interval, plus the flight of a time flit, after the slave locks. A far
die's reset alone is always a link loss (Link, Link loss, far reset and
failure). A link loss drops or counts every message not yet at the far die,
and the far die releases what it holds within 255 cycles, before anything
of the next link can arrive (Deterministic class, Link loss), so no message
accepted against the old base is released against a base that was stepped
for the new link. No time flit built before a link loss is sent after it
(Sync exchange), so ``tm_far_locked`` rises in a new link only on a flit
whose sender was locked in that link.

The lock rules close both ports in these cases:

* A slave that receives no good measurement (every time flit lost either
  way) loses its lock ``16 * I`` cycles after its last one, and its next
  time flit carries the lock flag clear, which closes the master's port.
  The master measures nothing either and loses its own lock ``16 * I``
  cycles after its last good measurement.
* ``cfg_sync_interval`` written to 0 on one die closes that die's port from
  the next cycle. It sends no more time flits, so the far die measures
  nothing and loses its lock ``16 * I`` cycles after its last good
  measurement, which closes the far port.
* Moving the master role one die at a time. Say A is master and B slave,
  both locked, and software sets B's ``cfg_time_master`` first. B is not
  locked from the next cycle (the far role is master), and its next time
  flit claims master with the lock flag clear, so A is not locked either and
  its ``tm_far_locked`` is clear. When software then clears A's
  ``cfg_time_master``, A becomes a slave with ``C`` from its last
  measurement of B. B is locked again from cycle ``r+3`` for A's next flit
  in cycle ``r``, or from ``r+6`` when B's silence timer reached ``16 * I``
  meanwhile and that flit makes a good measurement. B's port still waits for A's lock flag, which comes in the first
  time flit after A's fourth measurement. In the other order (A cleared
  first) both are slaves for a while, A is not locked because its servo has
  no lock, and B loses its lock three cycles after A's next flit, which also
  clears B's ``tm_far_locked``. Neither die's base moves in either order, so
  a message accepted before the ports closed is released on its cycle.

Event timers
------------

Each of the eight timers has a target in visible time. An arm in cycle ``c``
sets the target and raises ``st_evt_pending[i]`` in cycle ``c+1``. The timer
fires in cycle ``k+2``, where ``k`` is the first cycle from ``c+1`` on in
which ``tm_time`` is at or past the target. Firing is a one-cycle pulse on
``tp_event[i]``, and ``st_evt_pending[i]`` is low from that cycle on. A step
forward over a target fires the timer, and a step back never fires it again.
A target already in the past fires at once. A cancel in cycle ``c`` drops the
pending bit in cycle ``c+1`` and no pulse follows. An arm of a pending timer
replaces its target. The firing is decided in cycle ``k+1``, so an arm or
cancel in ``k+1`` wins over it, while one in ``k+2`` comes too late to stop
the pulse and only acts on the timer after it.

Register pulses (``cfg_evt_wr``, ``cfg_evt_cancel``) act in their own cycle.
A timing-port transfer (``tp_sched_valid`` and ``tp_sched_ready`` both high)
goes into a one-entry stage and acts as an arm in the first later cycle
without a register pulse. ``tp_sched_ready`` is high when the stage is empty
or is emptied in the same cycle, so it drops only while register pulses keep
the stage full.

Reset
-----

While ``rst_n`` is low ``tm_tx_req``, ``tp_sched_ready`` and ``tp_event`` are
low. After reset both counters and the offset are zero, the trim is zero, no
timer is pending, no stamp is held, the flit number is 0, the path
correction and the silence timer are 0, the far role is slave and the unit
is not locked. The first cycle after reset takes a timing-port transfer.

Ports
-----

=========================  ===  ====  =========================================
Port                       Dir  Bits  Meaning
=========================  ===  ====  =========================================
``cfg_time_master``        in   1     this die is the time master
``cfg_time_inc``           in   32    increment per cycle, 8.24 ns
``cfg_sync_interval``      in   16    cycles between time flits, 0 stops them
``cfg_servo_gain``         in   8     phase and rate shifts, see Servo
``cfg_servo_step``         in   32    step threshold before lock, ns
``cfg_time_set``           in   1     set pulse
``cfg_time_step``          in   1     step pulse
``cfg_time_value``         in   64    new time or signed step, 48.16 ns
``cfg_evt_wr``             in   1     arm timer ``cfg_evt_idx``
``cfg_evt_idx``            in   3     timer of the pulse
``cfg_evt_time``           in   64    target of the arm, 48.16 ns
``cfg_evt_cancel``         in   1     cancel timer ``cfg_evt_idx``
``ls_active``              in   1     link active
``ls_retrain``             in   1     link retraining
``tm_tx_req``              out  1     a time flit waits to be sent
``tm_tx_payload``          out  256   its payload, stable while requested
``pk_tm_ack``              in   1     the packer took the time flit
``lt_time_stamp_valid``    in   1     departure stamp of the last time flit
``lt_time_stamp``          in   64
``rx_time_valid``          in   1     a far time flit arrived with good CRCs
``rx_time_payload``        in   256
``rx_time_stamp``          in   64    its arrival stamp
``tm_mono``                out  64    monotonic base, 48.16 ns
``tm_mono_step``           out  1     ``tm_mono`` of this cycle is the first
                                      to include a servo step
``tm_time``                out  64    visible time, 48.16 ns
``tm_locked``              out  1     time is locked
``tm_far_locked``          out  1     the far die's last time flit had its
                                      lock flag set
``tm_offset``              out  32    last measured offset, signed ns
``tp_time``                out  64    same as ``tm_time``
``tp_locked``              out  1     same as ``tm_locked``
``tp_sched_valid``         in   1     schedule request
``tp_sched_ready``         out  1     the request is taken
``tp_sched_idx``           in   3     timer
``tp_sched_time``          in   64    target, 48.16 ns
``tp_event``               out  8     timer fired, one-cycle pulse per timer
``st_evt_pending``         out  8     timer armed and not yet fired
=========================  ===  ====  =========================================
