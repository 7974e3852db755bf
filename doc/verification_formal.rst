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

``make formal`` runs the five proofs, up to four at once (``FORMAL_JOBS``),
with the tasks of one proof in turn. Work folders go to ``build/formal/``. The
target fails when a proof fails, ends undecided, runs past its timeout or
cannot run, for example because ``sby``, ``yosys`` or ``yices-smt2`` is
missing.

Proofs
------

Induction proofs hold for every reachable state. A bounded (BMC) proof holds
for every input sequence of the stated number of cycles after reset, and says
nothing beyond it. Every proof also has a cover task, which shows that
the harness reaches the interesting case within the bound, so the proof is not
vacuous. Run times are wall-clock times of both tasks of a proof in one
``make formal`` run with three proofs at a time, on a shared machine with a
load of about 24 on 8 cores. The whole run took 6.0 minutes.

=========  ===============================  ============  ==================  ==========  ========
Proof      Unit and size                    Method        Engine              Run time    Result
=========  ===============================  ============  ==================  ==========  ========
replay     ``abd_replay`` with 4-flit       BMC, 16       smtbmc yices        6.0 min     pass
           buffer, ``abd_rxcheck``          cycles
credit     ``abd_credit``, full size        k-induction,  smtbmc yices        1.3 min     pass
                                            depth 2
tags       ``abd_axi_slave_tags``, 4 tags,  k-induction,  smtbmc yices        3.5 min     pass
           2-bit IDs                        depth 3
det        ``abd_det_release`` with         BMC, 12       smtbmc yices        3.7 min     pass
           4-entry RAM                      cycles
sideband   ``abd_sideband``                 k-induction,  smtbmc yices        15 s        pass
                                            depth 6
=========  ===============================  ============  ==================  ==========  ========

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
* The 8-bit sequence number cannot wrap within 16 cycles, so the wrap is not
  covered. The replay buffer is reduced to 4 flits (parameter ``DEPTH``) so
  that a full buffer is reached.

The cover task reaches the delivery of the fourth flit after a nak.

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
message bits other than the number are zero. The RAM is reduced to 4 entries
(parameters ``DEPTH`` and ``AW``). A message due less than about 6 cycles
after arrival is released within the bound, a later one is only shown not to
leave early. The cover task reaches the fourth release.

Sideband register window
~~~~~~~~~~~~~~~~~~~~~~~~

The frame layer is replaced by stand-ins whose outputs the solver chooses, so
any message can arrive in any cycle (never two cycles running) and a frame is
sent and finished at will, one at a time. The far requester is a model: it
sends copies of its current request or of the last one received, and a new
request, which may be a flush, takes the next 4-bit tag. When it enters
SBINIT its tag restarts and its first request carries tag 1. When it handles
our SBINIT request it keeps its tag and moves on to a new request if the
current one was sent. The line keeps order. An SBINIT request of the far die
comes after every copy it sent before, and it sends no register request until
one of its SBINIT requests has arrived. After this die enters SBINIT, its
session reopens only once the far die has handled our SBINIT request, and no
earlier copy arrives while the session is open.

Properties: a request that has run never runs again, and a flush is never
answered from the store. The induction also checks why: the request that ran
last is in the store with its tag, or its copies can no longer arrive in an
open session. Our own requester runs against any received message, and the
harness checks that its tag steps by one for each new request, that resends
repeat it, and that a request other than a flush is never more than 7 tags
past the last matching reply or our own SBINIT. A copy of the RTL that
restarts the tag on a received SBINIT request fails the proof. The cover task
reaches a run after an earlier run and a restart.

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
the deterministic class and the link pass. ``test_replay`` passed with them
before the latest change to the receive check, and now fails its own compare
of slot classes (its model of response runs is behind the receive check) with
no checker assertion firing.

The replay and receive checkers split the end-to-end property in two, because
no single bound checker sees both dies: the sender numbers flits in order and
keeps them until acknowledged, and the receiver accepts them in order without
a gap.

Limits
------

The replay and release buffer proofs are bounded, because their data path
state (the replay RAM and the flits in flight, the head pair and RAM of the
release buffer) would need invariants that we have not written. An ABC PDR run
of the replay proof had not finished after 15 minutes. Both bounds are short:
the replay proof does not reach the sequence number wrap, and the release
buffer proof does not reach the release of a message that waits its full L.

The credit proof covers the send side only, and the far receive buffer is
represented by the units owed. A first version that closed the loop through a
second credit unit and a model of the far buffer did not finish by induction or
by BMC beyond 8 cycles within 10 minutes, because the solvers handle the
five-term sum of units poorly.
