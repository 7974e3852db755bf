Replay protocol models
======================

We check the replay protocol with two small Murphi models, kept in
``dv/model``. The first,
``replay_link.m``, works at the level of messages: two ends, each with a
replay unit and a receive check, joined by a lossy channel in each direction.
The second, ``replay_pipe.m``, follows one direction cycle by cycle through
the replay pipeline, the lanes and the rxcheck pipeline, with the ack path
back. Both are run by rumur with ``make model``, which is outside CI. The
models found no fault in the rules of the architecture once the open points
below were settled. They did find three ways to get the RTL wrong. Each is
kept as a variant of a model that must still fail (``make -C dv/model
counterexamples``) and as a directed test in "Replay model cases"
(``dv/tests/cases``).

Message model
-------------

Each end holds the state of its replay unit (oldest outstanding number
``A``, next number ``W``, read pointer, remembered nak id, the replay RAM and
the send credits) and of its receive check (expected number ``E``, nak
outstanding, nak id, and the receive buffer behind it with its pending credit
returns). A flit in the channel carries its kind, number, ack, nak, nak id,
credit return and whether it holds a credited message. It also carries the
wrap parity of its number, which no RTL has. The checks use it to catch a
stale copy accepted after the numbers have wrapped.

The rules are the events of the protocol. Each one may fire in any state
where it is enabled.

==========================  ===================================================
Rule                        Effect
==========================  ===================================================
send new flit               a sequenced flit with a message (needs a credit),
                            a credit return, or both, stored in the RAM
send replayed flit          the stored flit at the read pointer, same contents
send null or time flit      ack, nak and nak id only, never during a
                            replay because the packer is held then
receive flit                ack and nak of a good header, then accept, drop or
                            nak as in section Receiving of
                            "Replay and receive check"
drop flit                   the oldest flit in a channel is lost
corrupt first half          the flit arrives with a bad header CRC
corrupt second half         header good, second CRC bad
replay timeout              the read pointer goes back to ``A``
consumer takes a message    a buffer entry frees and its credit waits
retrain                     both channels lose everything and both senders
                            go back to ``A``, every other state is kept
==========================  ===================================================

The size is the smallest at which requests collide and the numbers wrap
within a few steps: numbers modulo 4, a replay RAM of two flits, one flit in
flight each way, a receive buffer of two credit units and one unit per
return. Only end 0 sends messages, so end 1 sends sequenced flits only to
return credits, and it keeps at most one of them outstanding. That still runs
the full replay protocol in both directions, and the RAM fills at end 0. It
keeps the state space under three million states, which matters because
rumur checks the liveness property on one thread.

A state that the protocol should never reach is an error. The model stops on
any of these:

* an ack or nak naming a flit outside ``A`` to ``W``,
* a sequenced flit further ahead of ``E`` than the RAM holds, or further
  behind it than the RAM held,
* a flit accepted with the wrong wrap parity (a stale copy),
* a message arriving at a full receive buffer, or a credit return that takes
  the send credits above the buffer size,
* a replay that reads an entry already freed.

Every counter is a range type, so a credit counter or buffer count that
would go below zero or above its size also stops the model. Two invariants
hold in every state. Credits are conserved: the send credits,
the messages not yet accepted, the occupied and pending buffer entries and
the returns not yet accepted add up to the buffer size. The receiver's ``E``
never runs ahead of the sender's ``W``. One liveness property covers
deadlock and livelock: from every reachable state the link can reach a state
where every flit is acknowledged and every credit is back at its sender.

Pipeline model
--------------

The pipeline model is one clock rule that advances every stage at once, with
three free choices per cycle: whether the packer offers a flit, whether the
flit arriving at B is damaged and whether the header arriving at A is
damaged. A flit takes two cycles (four at 8 lanes). Die B may leave reset in
any beat alignment against die A.

==================  =========================================================
Stage               Model
==================  =========================================================
choose (A)          At a flit boundary, the replay if one runs, else the
                    packer's flit if the RAM has room, else a null flit. The
                    RAM is written or read in this cycle, never both.
ack in (A)          An ack frees entries and moves a read pointer that it
                    passes, and a new nak id rewinds. The choose stage sees
                    both in the same cycle (the bypass of section Replay
                    pipeline in "Replay and receive check design").
replay timer (A)    Restarts when ``A`` changes, when a replay starts and
                    while nothing is outstanding.
lanes               Fixed delay, 2 cycles each way.
rxcheck (B)         Three stages. The state is read at stage ``RX_READ`` and
                    written at stage 2, the decision stage.
header fill (B)     Ack, nak and nak id of B's state at each of B's flit
                    boundaries.
==================  =========================================================

The tables are the replay RAM (two entries, each holding its flit's wrap
parity, freed entries undefined so that a read of one stops the model), the
three pointers and the remembered nak id at A, and ``E``, the nak state and
the second-nak register (distance of the last ahead flit) at B. The only
stall is the one the documents state: the packer is held while a replay
runs. The only bypass is the one the replay unit's design states, from the ack
input to the choose stage. A variant without it (``NAK_BYPASS`` false), run
by hand, also passes.

The checks are the same in kind as in the message model: a flit accepted
twice or out of order, a freed entry read, an ack outside the window, and a
replay timeout on a run in which no flit was damaged. The liveness property
is that every flit can still be acknowledged.

Results
-------

The counts below were measured with ``make model`` on an 8-core machine with
a load average near 20 from other jobs, so the times are upper bounds.

==============================  ==========  ===========  ======
Model                           States      Time         Result
==============================  ==========  ===========  ======
``replay_link``                 2,787,904   104 s        pass
``replay_pipe``, 16 lanes       78,998      3 s          pass
``replay_pipe``, 8 lanes        63,052      3 s          pass
==============================  ==========  ===========  ======

The 8-lane row is ``replay_pipe_8``, which ``make model`` derives from the
pipeline model with ``FLIT_CYC`` set to 4 and ``TIMEOUT`` to 12.

Counterexamples
---------------

================================  ===========================================  ============
Variant                           What fails                                   Test case
================================  ===========================================  ============
``link_no_clamp``                 replay reads a freed entry                   RM-1
``pipe_no_clamp``                 the same, cycle by cycle                     RM-1
``pipe_stale_read``               a flit is accepted twice                     RM-2
``pipe_short_timeout``            timeout fires on a clean link                RM-3
================================  ===========================================  ============

**An ack can overtake the read pointer.** In ``link_no_clamp`` end 1 sends
flits 0 and 1 and end 0 accepts both. End 1's replay timer expires before
the ack returns, so its read pointer goes back to 0. Then the ack 2 arrives
and frees both entries, and the next replayed flit is read from a freed
entry. The copies would only be dropped as duplicates at the far end, but
the pointer has left the window, which breaks every window calculation that
assumes ``A <= read <= W``. The rule is that an ack beyond the read pointer
moves the read pointer up to the ack. The specification "Replay and receive
check" states it in section Events in one cycle.

**The receive check must see its own last update.** In ``pipe_stale_read``
the rxcheck reads ``E`` and the nak state at stage 0 and writes them at stage
2, so at 16 lanes each flit decides on the state from before the previous
flit's decision. The trace is as follows.

#. A sends two null flits, two cycles apart, and both arrive damaged. A
   then sends flit 0.
#. B's decision on the first null flit starts nak 0 with id 1. The second
   read the nak state before that decision, so it starts another nak and the
   id goes back to 0.
#. A acts on id 1 and replays flit 0, then acts on id 0 and replays it
   again, so flit 0 goes out three times in three flit times.
#. B accepts the first copy of 0. The next copy read ``E`` before that
   update and is accepted as well.

So a stale read turns one burst of errors into two replays and delivers a
flit twice. At 16 lanes the read and the write of ``E``, the nak bit, the nak id and the
second-nak register must be at most one cycle apart, or the later flit must
see the earlier one's result through a bypass. At 8 lanes flits are four
cycles apart and the same pipeline passes. The rxcheck design meets this by
making the whole decision in one cycle.

**The replay timeout has a lower bound.** ``pipe_short_timeout`` sets the
timer one cycle below the ack round trip and gets a replay with no error on
the link. In the model the smallest timeout that never fires on a clean link
is the lane delay both ways plus the rxcheck depth plus one flit time (9
cycles at 16 lanes and 11 at 8 lanes with the model's delays). A short timeout
does not lose data, but every replay counts towards the retrain limit. The
specification's reset value of 256 cycles is well above the real round trip
at both widths.

Decisions
---------

The architecture leaves the points below open, and the models were written
with these choices. The specification "Replay and receive check" makes the
same ones except where a point says otherwise.

* A sequenced flit is ahead when ``(S - E) mod 256`` is 1 to 127 and behind
  when it is 128 to 255. With a window of 64 both sides have room to spare.
  The model uses the tightest case, a window of half the number space.
* The sender remembers the nak id of every ack in the window, with or without
  the nak bit. A nak whose id differs starts one replay. Learning the id only
  from naks also passes the checks (run by hand) but leaves more work to the
  timer.
* A nak that names ``W`` (after a damaged null or time flit with nothing
  outstanding) sends nothing again. It must not count towards the retrain
  limit either, or a quiet link with errors on its null flits would ask for a
  retrain. The specification does not yet say which way it counts.
* The architecture says that a bad or ahead flit starts a nak only when none
  is outstanding, which alone gives no second nak when the replayed flit is
  lost again. The specification adds the rule that an ahead flit no
  further ahead than the last one starts a new nak. The message model lets
  any good ahead flit start a new nak while one is outstanding, so its safety
  results hold for any such rule. The pipeline model uses the exact rule.
* A flit with a good first half delivers its ack and nak even when its second
  half is bad.
* Null and time flits behave alike for replay. Time flits come from the
  packer, so neither goes out while a replay runs.
* A retrain loses everything on the lanes, keeps every other state, and both
  senders replay from their oldest outstanding flit when the link returns.

What the models leave out
-------------------------

* Link initialisation and flush (``ls_link_init``, ``ls_flush``, reset of
  one die). Both start a new session from number 0, which the models take as
  their start state.
* The count of replays without progress and the retrain request. The message
  model may retrain in any state, which covers every point at which the
  request can arrive.
* The credit classes beyond one, the rule that a return goes to the class
  with the most units waiting, and the limit of 31 units per return.
* PHY ready gaps and the lane stalls they cause in the pipeline model.
* Retrain in the pipeline model, and data from B to A in both models.
* The deterministic late bit, launch times and the contents of slots.
* Real latencies. The lanes take two cycles each way, so the cycle counts in
  the counterexamples are those of the model.
* Wide distances. With numbers modulo 4 an ahead flit is always one ahead, so
  the second-nak rule of the pipeline model fires on every second ahead flit
  after a nak, and its distance compare is not really exercised.
