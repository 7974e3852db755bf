Formal verification
===================

We prove with SymbiYosys the properties that random simulation reaches least
easily: a replayed flit delivered once, credit that never leaves its range,
exclusive tag ownership, release order and time, and a resent sideband request
that never runs twice. Each proof has a folder under ``formal/`` with one
harness and one ``.sby`` file. The harness instantiates the unit (at reduced
size where the unit has a size parameter), drives every input from the solver
within the rules that the unit's neighbours keep, and states the property as
immediate assertions, because SymbiYosys takes no sequences.

``make formal`` runs every task of the five proofs side by side, longest
first, as many at once as the run has usable cores (``FORMAL_JOBS``), each in
its own folder under ``build/formal/``. The
target fails when a proof fails, ends undecided, runs past its timeout or
cannot run, for example because ``sby``, ``yosys`` or ``yices-smt2`` is
missing.

Proofs
------

Induction proofs hold for every reachable state. A bounded (BMC) proof holds
for every input sequence of the stated number of cycles after reset, and says
nothing beyond it. Every proof also has a cover task, which shows that
the harness reaches the interesting case within the bound, so the proof is not
vacuous. The replay and release buffer proofs have two BMC tasks each, one at
the unit's usual size and one reduced so that the bound reaches a case that
the first cannot. Run times are wall-clock times of each task in
one ``make -C formal -j 2`` run, two proofs at a time, on a shared machine
with a load of about 28 on 8 cores. The whole run took 9.1 minutes.

==============  ================================  ============  ============  ==========  ========
Proof and task  Unit and size                     Method        Engine        Run time    Result
==============  ================================  ============  ============  ==========  ========
replay bmc      ``abd_replay`` with 4-flit        BMC, 16       smtbmc yices  2.4 min     pass
                buffer and 8-bit sequence         cycles
                numbers, ``abd_rxcheck``
replay wrap     the same with 2-flit buffer and   BMC, 28       abc bmc3      5.4 min     pass
                2-bit sequence numbers, first     cycles
                two flits clean
replay cover    ``wrap`` configuration            cover, 26     smtbmc yices  71 s        reached
                                                  cycles
credit          ``abd_credit``, full size         k-induction,  smtbmc yices  20 s        pass
                                                  depth 2
tags            ``abd_axi_slave_tags``, 4 tags,   k-induction,  smtbmc yices  48 s        pass
                2-bit IDs                         depth 3
det bmc         ``abd_det_release`` with 4-entry  BMC, 12       smtbmc yices  60 s        pass
                RAM                               cycles
det wait        the same, release at most 8       BMC, 12       smtbmc yices  3.4 min     pass
                cycles after arrival              cycles
det cover       ``wait`` configuration            cover, 12     smtbmc yices  7 s         reached
                                                  cycles
sideband        ``abd_sideband``                  k-induction,  smtbmc yices  7 s         pass
                                                  depth 6
==============  ================================  ============  ============  ==========  ========

The run times of credit, tags and sideband include their cover tasks. The
replay proof took 9.0 minutes in all and the release buffer proof 4.5 minutes.
At this load the replay proof is above the aim of about five minutes per
proof, mostly because of the ``wrap`` task.

Replay and receive check
~~~~~~~~~~~~~~~~~~~~~~~~

The replay unit of one die feeds the receive check of the other through a
channel register that may drop any beat or flip one bit of it. The receive
check's ack and nak go back through a register that samples them at will and
hands them over at will, so acks and naks arrive late, repeated or never, but
in order. The link may go inactive or into retrain at any time, and the replay
timeout is any value from 0 to 12 cycles. Every sequenced flit carries its
hand-over number in slot 0.

Property: every flit that the receive check accepts carries the next number
(``recv_number == recv_count``), so each sequenced flit handed to the replay
unit is delivered once and in order, and none is skipped.

What is abstracted:

* The channel damages a beat by flipping one bit, at one of four positions
  (sequence field, flit number, payload, CRC field), since other positions
  behave alike. Both units use the real CRC-32.
* Flit content other than the kind and the number is zero, no flit carries a
  deterministic message, and registers without reset start at zero, so that
  Yosys can remove the flit bits that never change.
* The ack that the replay unit fills into its own headers is 0 or 1, and its
  nak and nak id are free. That is enough to exercise the CRC correction for
  the filled fields, and a wider ack made the proof several times slower.
* ``ls_link_init`` and ``ls_flush`` stay low after reset.
* The ``bmc`` task keeps the 8-bit sequence number, which cannot wrap within
  16 cycles. The replay buffer is reduced to 4 flits (parameter ``DEPTH``) so
  that a full buffer is reached.

The ``wrap`` task reaches the wrap of the sequence number. Both units take
the sequence width as a parameter (``SEQ_W``), and the task runs them with
2-bit numbers and a 2-flit buffer, which is the largest go-back-N window that
2 bits allow. The number then wraps after four flits. The flit number that
the harness puts in slot 0 stays 8 bits wide, so a flit taken from the wrong
lap of the sequence would fail the property. To keep the solver within
time, the first two flits go through a clean link (no drop, no damage, the
link active and not in retrain, no time flit, every beat and every ack taken
at once, a new flit offered whenever the buffer has room), and only then are
all inputs free. So the task holds for every input sequence of 28 cycles that
starts that way.

The cover task runs the ``wrap`` configuration. It reaches the delivery of
the fourth flit after a nak (step 19), and at step 25 the delivery of flit 4,
the first after the wrap, after a replay that started while flit 3 was not yet
accepted and flit 4 had been handed over. That replay sends flits 3 and 4 a
second time, with sequence numbers 3 and 0, so the 28-cycle bound covers a
replay across the wrap with two cycles to spare.

Credit unit
~~~~~~~~~~~

The harness drives the send side of ``abd_credit`` under its two input rules:
the packer never spends more units of a class than ``cr_avail`` shows, and a
return never exceeds the units that the far die still owes. The units owed
are the buffer size given at link initialisation plus every unit spent, less
every unit returned. A flush leaves them unchanged, so the far die may still
return units after it. The receive side is idle.

Property: for every class, ``cr_avail`` never exceeds the receive buffer size
and never falls below zero (which would wrap to a value above the size), and
credit plus units owed never exceed the size.

Slave-side tags
~~~~~~~~~~~~~~~

The environment allocates only when ``free_any`` is high, serves one tag at a
time, starts serving only the tag on ``pick_tag`` and only when nothing is
served or the served tag is released in that cycle, and releases only tags
that it serves, as the B channel and the read reorder engine do. The served
tag drives ``serve_valid`` and ``serve_tag``, so its successor may be picked
while its last beat leaves. The harness keeps its own owner, ID and age order
for every tag.

Property: ``busy`` equals the shadow owners, an allocation never hands out an
owned tag, a release frees exactly the owned tag it names, the picked tag is
owned and is the oldest outstanding tag of its ID apart from the one being
served. The induction also checks
the linked list (one head and one tail per ID, every other tag linked from
exactly one older tag of its ID), which shows that no tag is stranded.

Eight tags did not close by induction within five minutes, so the proof runs
with four.

Deterministic release buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The header field carries the release time that the sender computed (launch
plus the sender's L). Each message carries its arrival number, and the harness
knows the full 32-bit release time behind the 16-bit field. Arrivals keep the
unit's rules: at most every other cycle, within 2,048 ns of the release time,
none in a flush cycle, and at most ``DEPTH + 1`` messages held. Flushes come at
any time.

Property: a released message is the oldest one held, and one that arrived
without the late bit is released no earlier than its release time.

What is abstracted: ``tm_mono`` has no fraction below 1/16 ns and advances by
48 units a cycle from any start value (so the 32-bit wrap is covered), and
message bits other than the number are zero. Registers of the unit without
reset start at zero, so that Yosys removes the message bits that never
change. The RAM is reduced to 4 entries (parameters ``DEPTH`` and ``AW``).

In the ``bmc`` task a release time may lie anywhere within 2,048 ns of the
arrival. A message due less than about 6 cycles after arrival is released
within the bound, a later one is only shown not to leave early.

The ``wait`` task reduces the range of L instead. A release time is at most 8
cycles (384 units) after arrival, which stands for an L at most 8 cycles
longer than the flight from the sender, and release times are at least 384
units apart, as the send queue keeps them. Late arrivals stay as in ``bmc``.
Within 12 cycles a message that arrives in the first three cycles after reset
is followed through its whole wait. The task adds one property: the oldest
message held, if it arrived without the late bit at least 6 cycles before its
release time, is released in the first cycle at or after that time. A copy of
the RTL that releases one cycle late (``head_past`` in place of ``head_wait``
in the pop condition) fails it at step 7.

The cover task runs the ``wait`` configuration. It reaches the release of a
message that waited its full 8 cycles (step 9) and the fourth release (step
11). The ``bmc`` configuration reaches the fourth release at step 11 too.

Sideband register window
~~~~~~~~~~~~~~~~~~~~~~~~

The frame layer is replaced by stand-ins whose outputs the solver chooses, so
any message can arrive in any cycle (never two cycles running) and a frame is
sent and finished at will, one at a time. The far requester is a model. It
sends copies of its current request or of the last one received, and a new
request, which may be a flush, takes the next 4-bit tag and any session
stamp. When it enters SBINIT its tag restarts and its first request carries
tag 1. When it handles our SBINIT request, or sends us an SBINIT reply, it
keeps its tag and moves on to a new request if the current one was sent.

Our session opens and closes at will, also before the far die has handled our
SBINIT request, and our die can be reset at any time, so copies of an old
request do reach an open session. The model keeps two facts of the real pair.
A copy sent before an SBINIT request or reply of the far die never arrives
after it, and the far die sends no register request until one of its SBINIT
requests has arrived. We also enter SBINIT fewer than 15 times between a run
and a later copy of the same request, because the session number has 4 bits.

Properties: a request that has run never runs again, and a flush is never
answered from the store. The induction also checks why. After the run, either
our session number has moved on from the request's stamp by the number of our
SBINIT entries since, or the request is still in the store with its tag (no
entry yet), or our die was reset and has not heard the far die since, or the
copies of the request can no longer arrive. Our own requester runs against
any received message, and the harness checks that its tag steps by one for
each new request, that resends repeat it, and that a request other than a
flush is never more than 7 tags past the last matching reply or our own
SBINIT.

Three copies of the RTL fail the proof within 5 steps, each on one of the
invariants that give the reasons: one that serves a request whatever its
stamp, one that serves it before the far die has been heard, and one that
restarts its own request tag on a received SBINIT request. The cover task reaches a run after an earlier run
and a restart, and a refused copy of a request that ran. On its own,
``make -C formal sideband`` took 11 s (4 s for the proof, 5 s for the cover
task).

Assertions in simulation
------------------------

Every property is also written as concurrent SVA in a bound checker, so it
runs in the unit and top-level tests. The top-level testbench picks up every
checker in ``rtl/checkers/``, and the unit tests name them.

================================  ==========================================  ==================================
Checker                           Assertions                                  Unit tests
================================  ==========================================  ==================================
``abd_replay_prop_chk.sv``        sequenced flits numbered in hand-over       ``dv/unit/replay``
                                  order, window within the buffer, ack only
                                  forward, read pointer in the window
``abd_rxcheck_prop_chk.sv``       accepted flits carry consecutive            ``dv/unit/replay``
                                  sequence numbers from 0 after a restart
``abd_credit_prop_chk.sv``        credit within 0 and the buffer size, also   ``dv/unit/credit``
                                  after this cycle's use and return
``abd_axi_slave_tags_prop_chk``   shadow owners, allocation of free tags      ``dv/unit/axi_slave``
                                  only, release of owned tags only, oldest
                                  tag of an ID picked (apart from the one
                                  being served)
``abd_det_release_prop_chk.sv``   arrival order, never before the release     ``dv/unit/det``
                                  time rebuilt from the header field
``abd_sideband_prop_chk.sv``      a copy of the request that ran last, with   ``dv/unit/link``
                                  no SBINIT since, does not run
================================  ==========================================  ==================================

With these checkers in, the unit tests of the credit unit, the AXI slave side,
the deterministic class and the link pass. ``test_replay`` passes with them
as well. The ``wrap`` and ``wait`` tasks have no checker of their own, because
they check the same properties at a reduced size, apart from the first due
cycle of the ``wait`` task, which the deterministic class tests measure in
simulation (Deterministic class, Measured results).

The replay and receive checkers split the end-to-end property in two, because
no single bound checker sees both dies: the sender numbers flits in order and
keeps them until acknowledged, and the receiver accepts them in order without
a gap.

Limits
------

The replay and release buffer proofs are bounded, because their data path
state (the replay RAM and the flits in flight, the head pair and RAM of the
release buffer) would need invariants that we have not written. An ABC PDR run
of the replay proof had not finished after 15 minutes, and one of the 2-bit
configuration was stopped after 5 minutes at frame 7. Both bounds are short.
The replay proof reaches the sequence number wrap only at the reduced size
and after a clean start, and at full width it stays at 16 cycles. The release
buffer proof follows a message through its whole wait only for waits up to 8
cycles, and a message of the real L range (32 to 255 cycles) is only shown
not to leave early.

The credit proof covers the send side only, and the far receive buffer is
represented by the units owed. A first version that closed the loop through a
second credit unit and a model of the far buffer did not finish by induction or
by BMC beyond 8 cycles within 10 minutes, because the solvers handle the
five-term sum of units poorly.
