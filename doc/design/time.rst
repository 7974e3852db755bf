Time unit
=========

The time unit is four modules under ``abd_time``. ``abd_time_count`` holds
the base, the offset and the output registers. ``abd_time_sync`` sends and
receives time flits and turns four matching stamps into a measured offset.
``abd_time_servo`` turns measurements into a step, a slew, a trim and the
lock. ``abd_time_events`` holds the eight timers and the timing-port stage.

.. code-block:: text

   cfg_time_inc + trim --> base reg --> + slew --> inc reg --+
                                                            v
   mono_step ---------------------------------------> low half (40 b) --carry--> high half (40 b)
                                                            |                        |
                                                            +--> low view ----------+--> tm_mono reg
                                                                                     +--> + offset --> tm_time reg

   tm_tx_req/payload <-- interval timer, payload snapshot <-- last departure, last arrival
   rx_time_* --> stage --> look up t2, t3 by number --> t2-t1, t4-t3 --> offset, delay --> servo

   servo: magnitude --> compare, clamp --> shift by gains --> step / slew / trim / lock

Time base
---------

The base is an 80-bit accumulator, 48 bits of ns and 32 of fraction. An
80-bit add does not fit in a 3 ns cycle at the slow corner, so we split it
into two 40-bit halves and let the low half run one cycle ahead. Its carry
(two bits, because a step adds a third operand) is registered and added into
the high half in the next cycle, and a delayed copy of the low half lines up
with the high half. The value ``{high, low view}`` is therefore always
consistent, and it is simply one cycle late, which nobody can see because
``tm_mono`` and ``tm_time`` are both registered from it.

The increment is built in two registered steps (nominal plus trim, then plus
slew), so no add in the loop is wider than 40 bits and the three-input add in
each half is a carry-save level in front of one adder. A servo step enters as
the third operand, its low 40 bits at once and its high 40 bits one cycle
later, which matches the skew. ``tm_time`` is ``tm_mono`` plus the offset, a
64-bit add from flops to flops.

For example, a step of -1,000 ns asked for in cycle ``s`` reaches the low half
in cycle ``s+1``, the high half in cycle ``s+2`` and ``tm_mono`` in cycle
``s+3``. The checker allows ``tm_mono`` to fall only in that cycle.

Exchange and measurement
------------------------

The departure and arrival records are two entries each, indexed by the low
bit of the flit number, with the full number kept beside the stamp. Two are
enough because the far flit always names either our latest departure or the
one before it, and our latest arrival is written after the lookup. The
receive side is a four-stage pipeline (payload, lookup, two differences,
sum and difference), one measurement per time flit.

The payload is captured in the cycle the request rises and stays fixed until
``pk_tm_ack``. The interval end is gated with ``ls_active``, because the
counter is cleared only at the end of the cycle in which the link stops and
would otherwise still end an interval in that cycle.

A departure stamp carries no flit number, so we pair it with the number of
the flit last handed over and make sure that no other time flit can be
handed over before the stamp comes. A flag is set at ``pk_tm_ack`` and
cleared by the stamp, and no request is raised while it is set. We used to
rely on the interval being far longer than the send pipeline, but the replay
unit sends a time flit only after every flit of a replay, and at 8 lanes a
long replay after a timeout kept one back for 266 cycles. The next time flit
was then handed over one cycle before the held flit's stamp, which was
paired with the new number. The far die took the pair as a path of 54 ns
against 27 ns back and measured an offset of +13.5 ns with a shared clock.
Now that interval sends nothing, which costs one measurement. The flag is
also cleared while ``ls_active`` is low, because the replay unit drops a
time flit whose first beat is still in its output register when the link
stops, and that stamp never comes. A stamp that comes after the flag was
cleared is ignored.

Servo
-----

The servo takes four cycles per measurement: magnitude, comparisons and
clamp, gain shifts, then the action. The slew is always 64 cycles long, and
the per-cycle amount is the offset shifted left by 10 (from 2^-16 ns to
2^-32 ns per cycle over 64 cycles) and then right by ``P``. The total
therefore matches the shifted offset exactly and does not depend on the sync
interval. Offsets are clamped to 32 ns before scaling, so the slew never
exceeds 0.5 ns per cycle and the base always moves forward.

Stamps are whole cycles, so with independent clocks a measurement is close to
a multiple of half a cycle. It stays at zero while the clock phases drift and
then jumps by half a cycle, which is also where the dead band ends. The trim
therefore moves in a few large corrections rather than smoothly, and it must
not overreact to them. The rate shift carries a fixed extra 12 for that
reason. With an extra shift of only 8 the trim swung by about 300 ppm and the
offset reached 3.06 ns in the 100 ppm test. With 12 the worst offset is 1.6 ns
and the trim stays between 20 and 95 ppm, the slews making up the rest of the
100 ppm.

The master runs the same exchange logic and reports its own measured offset
on ``tm_offset``, but the servo ignores its measurements, so its base is never
trimmed or stepped.

Path correction
---------------

A correction stage in front of the servo subtracts the path correction from
every measurement, so the servo takes one cycle more than its four stages.
Lane repairs and degrades need nothing here, because the deskew of each die
keeps its arrival stamps on the earliest lane of the link-up map.

For a role change the unit keeps the last raw offset it measured as master
from a locked slave. That is minus the slave's own view of the path
difference, which is what the die needs as its correction once it is the
slave, because the directions swap. It is loaded in the cycle after
``cfg_time_master`` falls, and is otherwise only cleared.

Lock
----

``tm_locked`` is one register fed by the role, the far role, the silence
count, the interval and either the master's link state or the servo's lock.
It used to be a mux on ``cfg_time_master`` straight to the port, which was
the unit's worst path. The silence timer is 21 bits, enough for 16 times the
largest interval, and saturates. The far lock is stored already masked with
the role check, so ``tm_far_locked`` stays a plain register output.

Timers
------

Every timer compares its target with ``tm_time`` in every cycle into a
register, so a 64-bit compare sits alone between flops. A target written in
the last cycle has not been compared yet, and a ``fresh`` bit blocks the
firing for that one cycle. The timing-port stage drains in the first cycle
without a register pulse, so the register path never waits.

Timing
------

The widest logic between flops is one 64-bit add or compare (visible time,
offset set, one-way differences, timer compares) or a 40-bit three-input add
with a mux (the base halves). ``make -C syn synth-unit UNIT=abd_time`` gives
19,029 cells and 3,037 flops (18,061 and 2,811 before the path correction
and the lock rules) and +846.3 ps of worst setup slack at 3.0 ns, from
``cfg_time_master`` to the offset register.

Results
-------

The unit testbench joins two ``abd_time`` instances through a Python model of
the flit path. Each direction has four cycles from handover to the PHY plus
up to two cycles of PHY gaps, 24 ns on the wire and six cycles from the
earliest lane to ``rx_time_valid``. One direction adds two cycles of deskew
wait that the arrival stamp does not see. The sync interval is 256 cycles and
the gains are 0x42. The offset is measured at every slave clock edge against
the master's time interpolated to that instant.

==========================================  ==================================
Run                                         Result
==========================================  ==================================
shared clock, lock                          1,819 cycles after reset
shared clock, offset after lock             0 over 38,181 cycles, bases equal
slave clock 100 ppm slow, lock              1,826 cycles
slave clock 100 ppm slow, offset            1.6 ns worst over 78,174 cycles,
                                            0.6 ns from cycle 13,826 on
master clock 100 ppm slow, lock             1,824 cycles
master clock 100 ppm slow, offset           1.6 ns worst over 48,176 cycles
three lost time flits while locked          offset stays 0, no step, locked
time flit held 300 cycles on the master     offset stays 0, no step, locked
interval end in the cycle the link stops    no request until the link is back
retrain of 3,000 cycles at 100 ppm          trim held, 1.05 ns worst
relock after a link loss at 100 ppm         1,311 cycles, 1.0 ns worst after
master steps of +1,000, -300 and +7 ns      slave follows, bases unchanged
timers with random steps                    58 firings, all as predicted
timers through the timing port              3,047 transfers, 948 stalls
role moved either way, one cycle of path    base gap unchanged to the bit,
difference from link up                     every lock edge on its cycle
both dies master at link up                 no cycle with both lock flags
interval 0 on either die, all time flits    lock lost on the specified cycle
lost either way, retrains every 200 cycles  (16 intervals after the last
of ACTIVE                                   good measurement), then relocked
interval written as 16                      ends every 128 cycles, locked
==========================================  ==================================

After lock at 100 ppm the trim stays at zero for about 8,000 cycles, because
the measurement reads zero until the offset has drifted by half a cycle. The
first corrections then bring the trim to the right side of the clock
difference.
