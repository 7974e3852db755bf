Deterministic class and time verification
==========================================

These tests check the deterministic class, time sync, event timers and the
remote register window of two complete adapters from their ports. They use
the two-adapter testbench of the document Top-level verification and add a
reference model of the deterministic class (``dv/lib/abd_tb_det.py``). AXI
traffic from both hosts runs against the AXI reference model in every test,
so nothing that the deterministic class or a time event does may disturb it.

Targets
-------

The requirements give these targets, and the tests below are checked against
them as written.

+-------------------------------+------------------------------------------------------------+
| Quantity                      | Target                                                     |
+===============================+============================================================+
| Deterministic latency, shared | zero variation over 10,000 events while the other classes  |
| reference clock               | run at full random load with maximum skew and one CRC      |
|                               | error per 500 flits                                        |
+-------------------------------+------------------------------------------------------------+
| Deterministic latency, clocks | within one cycle of L                                      |
| 100 ppm apart                 |                                                            |
+-------------------------------+------------------------------------------------------------+
| Time lock                     | within 20,000 cycles                                       |
+-------------------------------+------------------------------------------------------------+
| Offset between the dies'      | within one cycle (3 ns) after lock, clocks 100 ppm apart   |
| counters                      |                                                            |
+-------------------------------+------------------------------------------------------------+

We read "maximum skew" as the largest lane-to-lane skew the deskew takes (two
words), and "both lane counts" as 16 lanes and 8 lanes in both directions.

Reference model
---------------

The model follows the release rule of the specification. A message accepted
on one die gets the release time ``launch + 48 * L``, where the launch is that
die's monotonic time in the acceptance cycle rounded up to 1/16 ns and L is
the sending die's committed L in that cycle. The receiver must release it in
its first cycle whose monotonic time reaches the release time.

The master's monotonic time advances by exactly 3 ns a cycle and nothing but
reset moves it, so the model anchors it once on one master edge after lock and
predicts every later value. The slave is locked to the same line. With a
shared clock the slave's time equals the master's at every edge, so the model
predicts each release to the cycle (acceptance cycle plus L). With the clocks
100 ppm apart the model places the release on the master's time line and
allows one cycle either way.

The model also counts the latency of each message in the receiver's cycles,
from the receiver's first edge at or after the acceptance to the release.
With a shared clock every message must show exactly L, and with the clocks
100 ppm apart L - 1 to L + 1.

Commits of L are taken from the APB signals of each die. A write to
``DET_COMMIT`` whose access phase ends on edge ``n`` gives the new L to every
message accepted from edge ``n + 2`` on. Every accepted message must be due at
least 8 cycles after the one its die accepted before it (the release floor),
and after a lowering of L the first message must be due no more than 16
cycles after the last one, so the port is closed no longer than the floor
needs.

Each release is compared with the head of the far die's queue, so a lost,
duplicated or reordered message fails at once. A release away from the model's
cycle fails, except in the tests marked lenient below, where a message may
come later only with ``m_det_late`` set, never earlier, and an on-time message
must not carry the flag. ``STAT_DET_LATE`` must rise by the number of late
releases the model saw.

For the statistics, the channel logs the word of every bit error it injects and
a flit monitor on the same lanes labels each word as a marker, a flit or
another word. ``STAT_CRC_ERR`` must equal the number of flits hit (plus any hit
word that is neither) and ``STAT_MARKER_ERR`` the markers hit. Every nak that
a receiver starts toggles its nak id, so ``STAT_NAK_SENT`` must equal the
number of id changes in the headers on its lanes. ``STAT_REPLAY`` of the sender
must equal the id changes that come with the nak bit set, plus its own
timeouts. We count id changes rather than nak bits because a nak started by a
damaged null flit can end before the next header is filled in, so no flit
ever shows it and the far side does not replay.

Error placement
---------------

In the load tests errors are injected one per 500 flits, at a random word of
each block of 1,000 words (2,000 at 8 lanes), never within 250 words of the
previous error. This keeps the rate of the target and places one error in each
replay window. Errors at fully random words at the same rate are covered by
separate tests, because two of them can then fall inside one replay window.

The specification gives L no replay budget. For two errors inside one replay
window it promises the following, and the tests check each point.

* No message is released before its release time, which is fixed at
  acceptance.
* A message is released exactly in the first cycle that reaches its release
  time when it arrives without the late bit at least 6 cycles before that
  cycle and the two messages ahead of it are out of the way. Any other message
  is released later, with ``m_det_late`` set and one ``ev_det_late`` pulse,
  and ``STAT_DET_LATE`` counts it once. It must come no later than its arrival
  plus 6 cycles or the release ahead of it plus 3, whichever is later, but the
  arrival cycle cannot be seen at the ports, so the tests do not check this
  bound.
* A replayed flit lost again costs a second nak with a new id and a second
  replay, or a timeout when no later flit shows the loss. The replay unit sets
  the late bit of a flit that leaves after its release time, and the receiver
  drops copies it already has, so a message is never delivered twice.

From the second point it follows that the messages sent after the replays
have ended arrive in time and are released on their cycle again. The tests
take the first flit on the sender's lanes that was never sent before, after
the last resent flit, as the end of the replays, and require every message
accepted from then on to be on its cycle without the flag.

At L = 96 one replay fits, with a smallest slack of 15 to 28 cycles at full
load, but two replays of one window do not, and a few messages are then late
by up to 13 cycles. With L = 128 the same random errors leave every message on
its cycle (``test_top_det_load_clustered_l128``).

Hand-over wait in the packer
----------------------------

The L = 96 budget gives a deterministic message 8 cycles at 16 lanes and 4
cycles at 8 lanes from its acceptance at the packer to the hand-over of the
flit that carries it to the replay unit (packing specification, section Slot
14). The three long load tests measure this wait in both dies with a probe
(``dv/lib/abd_tb_handover.py``) that reads the packer's ports inside
``u_die_a`` and ``u_die_b`` by hierarchy on every edge of that die's clock.

A message is accepted in a cycle with ``dt_valid`` and ``pk_dt_ready`` high,
and the probe notes its ``dt_deadline``. It is handed over in the first cycle
with ``pk_flit_valid`` and ``rp_flit_ready`` high, ``pk_flit_kind`` sequenced
and that deadline on ``pk_flit_deadline``. The wait is the difference of the
two cycle numbers, so a message that goes into a flit already offered and
handed over in the next cycle waits 1 cycle. A replay is sent from the replay
RAM and never passes this port again, so each message is counted at its first
hand-over only. A deadline of 0 is legal, and then the det bit of the header
decides. Every message must be handed over once and in order, and a flit whose
deadline no waiting message has fails the test.

The bound assumes that the replay unit takes a flit every second cycle at 16
lanes and every fourth cycle at 8 lanes. In steady flow ``rp_flit_ready`` is
therefore never low for more than one cycle in a row at 16 lanes, or three at
8 lanes. The probe records the stretches in which the replay unit falls
behind that rate, and a message whose wait overlaps one of them is logged
under its cause but not held to the bound:

* a longer run of ``rp_flit_ready`` low, which markers, PHY ready gaps,
  replays and retrains cause,
* ``rp_full`` high,
* a time flit handed over, because the packer sends it ahead of every
  sequenced flit not yet offered.

After a retrain from 16 to 8 lanes, the packer may still hold two flits
planned at 16 lanes (one offered and one being built). The 4-cycle bound
therefore applies only to messages accepted after the third sequenced flit
handed over at 8 lanes. In ``test_top_det_load_8`` the messages start 3,000
cycles after the last retrain, so none is excluded for this reason.

Every other message must meet the bound. ``test_top_det_load_16`` and
``test_top_det_load_ppm`` fail on a breach. ``test_top_det_load_8`` logs its
breaches without failing, because it passed before the probe existed and the
packer breaches the bound at 8 lanes (see Known failures).
``test_top_det_handover_8`` runs the same 8-lane load with 1,000 messages each
way and fails on a breach, as an expected failure.

For each die the log gives the distribution of the wait for all messages, for
the messages held to the bound and for each excluded cause. It also gives the
largest wait less the cycles that the replay unit lost in it (low cycles
beyond steady flow, ``rp_full`` cycles and one flit time per time flit). No
figure of the specification applies to that value, so it is not checked.
A breach is logged with one letter a cycle from 8 cycles before the acceptance
to the hand-over, with ``|`` before the acceptance cycle. ``S`` and ``T`` are
sequenced and time flits handed over, ``o`` a flit offered while the replay
unit is not ready, ``r`` the replay unit ready with nothing offered, ``F``
``rp_full`` and ``.`` neither.

The probe also counts the sequenced flits from ``ls_link_init``, as the packer
does, and reports how many reserved flits (count a multiple of four) went out
without a message between the first acceptance and the last hand-over of a
message. ``dv/top/test_tb_handover.py`` checks the probe itself against
scripted port values, a breach and each exclusion included.

Tests
-----

All tests are in ``dv/top/test_top_det.py``, except the remote window test
across a far SBINIT, which sits with the other far-side fault tests in
``dv/top/test_top_faults.py``, and the stream, link event and time tests of
``dv/top/test_top_class_rules.py``. Each runs from Verilator's random initial state
with every bound checker and a cycle watchdog. Under ``make test`` they are
built with coverage counters and each run writes its own coverage data file,
like every other test. The load of
every load test is AXI both ways with random bursts and backpressure and all
four stream classes at random valid and ready, with the deterministic port
offering a message in every cycle, so it runs at its full rate. In
``test_top_det_load_16`` sequenced flits took 93% of the flit times each way,
about the share the packer reaches under saturated traffic.

+-----------------------------------+-------------------------------------------------------------+
| Test                              | Stimulus and checks                                         |
+===================================+=============================================================+
| test_top_det_load_16              | 10,000 messages each way at 16 lanes under the load,        |
|                                   | random skew of 0 to 2 words on every lane (both ends of the |
|                                   | range used), one CRC error per 500 flits each way, spaced.  |
|                                   | Every release on the model's cycle, latency exactly L for   |
|                                   | every message, none late, statistics as above. Hand-over    |
|                                   | wait in the packer of at most 8 cycles in both dies.        |
+-----------------------------------+-------------------------------------------------------------+
| test_top_det_load_8               | The same after three lanes fail in each direction under     |
|                                   | load, so both directions run at 8 lanes. 4,500 messages     |
|                                   | each way, 10,000 with ``ABD_DET_COUNT=10000``. Hand-over    |
|                                   | wait logged against 4 cycles, not checked.                  |
+-----------------------------------+-------------------------------------------------------------+
| test_top_det_handover_8           | The 8-lane load of test_top_det_load_8 with 1,000 messages  |
|                                   | each way. Hand-over wait of at most 4 cycles, expected      |
|                                   | failure.                                                    |
+-----------------------------------+-------------------------------------------------------------+
| test_top_det_load_ppm             | The same as test_top_det_load_16 with die b's clock 100 ppm |
|                                   | slower, 10,000 messages each way. Every release within one  |
|                                   | cycle of the model and latency within one cycle of L.       |
|                                   | Hand-over wait of at most 8 cycles in die cycles.           |
+-----------------------------------+-------------------------------------------------------------+
| test_top_det_load_clustered       | 2,500 messages each way under the same load with errors at  |
|                                   | fully random words (one per 500 flits), lenient.            |
+-----------------------------------+-------------------------------------------------------------+
| test_top_det_load_clustered_l128  | The same errors with L = 128 committed on both dies. Zero   |
|                                   | variation is required.                                      |
+-----------------------------------+-------------------------------------------------------------+
| test_top_det_double_error         | Two errors placed inside one replay window, each way, under |
|                                   | AXI load with messages at the full rate: a flit and its     |
|                                   | first replayed copy, a flit and a later flit of the same    |
|                                   | replay, and a flit and the first far flit that carries the  |
|                                   | nak for it. Lenient, two replays for the two losses in one  |
|                                   | direction, every late message inside a round, and every     |
|                                   | message accepted after the end of the replays on its cycle. |
+-----------------------------------+-------------------------------------------------------------+
| test_top_det_filler_error         | One bit flipped in the first word of the filler slot that a |
|                                   | replay start leaves on a's lanes, three times. Lenient, no  |
|                                   | checker may fire, replays matching the naks.                |
+-----------------------------------+-------------------------------------------------------------+
| test_top_det_commit               | Commits on both dies in mid-traffic to 150, 40, 255, 32,    |
|                                   | 200 and 96 (two of them 100 cycles apart) and to 64, 255,   |
|                                   | 120, 32 and 96. No message early, none on time but flagged  |
|                                   | late, every message on its own L, the release floor kept    |
|                                   | after a lowering, ``DET_L[15:8]`` showing the new L. Two    |
|                                   | more cases lower L twice back to back (255, 100, 32) and go |
|                                   | from 255 to 32 with the clocks 100 ppm apart.               |
+-----------------------------------+-------------------------------------------------------------+
| test_top_time_hold                | Clocks 100 ppm apart, skew on one direction only. Lock      |
|                                   | within 20,000 cycles of link up, then 100,000 cycles of     |
|                                   | AXI traffic with one CRC error per 500 flits and six        |
|                                   | damaged time flits (one, two in a row, one with the flit    |
|                                   | after it). The offset between the dies' ``tp_time`` stays   |
|                                   | within 3 ns, ``tp_locked`` never falls, ``TIME_OFFSET``     |
|                                   | reads within 3 ns.                                          |
+-----------------------------------+-------------------------------------------------------------+
| test_top_time_load                | Clocks 100 ppm apart, random skew both ways, the full load  |
|                                   | with the deterministic class from lock on, one CRC error    |
|                                   | per 500 flits at random words from link up, and a mapped    |
|                                   | lane from a failing halfway through a window of 40,000      |
|                                   | cycles, so the link retrains onto a spare. Lock within      |
|                                   | 20,000 cycles of link up, offset within 3 ns at every edge  |
|                                   | from lock to the end, ``tp_locked`` never falls, one repair |
|                                   | and one retrain, deterministic messages lenient. Two cases: |
|                                   | a as the time master, and b, whose clock is the slow one.   |
+-----------------------------------+-------------------------------------------------------------+
| test_top_time_step_events         | Seven timers armed on both dies, by the timing port and by  |
|                                   | ``EVT_CTRL``, one in the past and one cancelled. The master |
|                                   | steps forward over one, steps back below two that fired,    |
|                                   | and is set past another. Every ``tp_event`` pulse on the    |
|                                   | model's cycle and once, the master's ``tp_time`` checked    |
|                                   | every cycle, the slave's offset always one the master had,  |
|                                   | deterministic messages at full rate still on their cycle.   |
+-----------------------------------+-------------------------------------------------------------+
| test_top_det_corner               | ``seq_wrap_replay``: flit 255 and its replay damaged.       |
|                                   | ``nak_during_retrain``: a retrain of a 0 to 10 cycles after |
|                                   | a nak from b leaves its lanes. ``lane_fail_det_pending``: a |
|                                   | lane from a fails with messages pending both ways.          |
|                                   | ``lost_ack_timeout``: 300 words from b damaged, so a times  |
|                                   | out. Lenient, statistics against the model.                 |
+-----------------------------------+-------------------------------------------------------------+
| test_top_remote_registers         | Remote reads and writes of SCRATCH and ID under traffic,    |
|                                   | the far window refused, an access during a retrain, a       |
|                                   | remote ``STAT_CLEAR`` with its reply lost and with its      |
|                                   | request damaged (the far counter falls once), and a read    |
|                                   | refused with ``err`` while the far die is held in reset.    |
+-----------------------------------+-------------------------------------------------------------+
| test_top_remote_clear_across\_    | A remote ``STAT_CLEAR`` whose replies are all lost, resent  |
| sbinit                            | while b fails training and falls back to SBINIT. The access |
|                                   | ends with ``err``, b's counters are cleared exactly once,   |
|                                   | and the events b counted after the clear are still there    |
|                                   | once the link is back (Top-level verification, section      |
|                                   | Far-side faults and refused requests).                      |
+-----------------------------------+-------------------------------------------------------------+
| test_top_write_rate               | 600 writes of 256 bytes from a alone, steady rate against   |
|                                   | the 64 bytes a cycle of the W port.                         |
+-----------------------------------+-------------------------------------------------------------+
| test_top_stream_reset             | b's stream consumer stalled until its buffers are full,     |
|                                   | then a reset alone. Messages b held come out in order,      |
|                                   | then every message sent after the reset, none lost.         |
+-----------------------------------+-------------------------------------------------------------+
| test_top_stream_head_of_line      | Four stream classes both ways with per-class valid and      |
|                                   | ready chances redrawn every 400 cycles, some sinks held     |
|                                   | off. Then every class saturated into held-off sinks at once |
|                                   | with nothing else on the link: the same plateau of          |
|                                   | outstanding messages for every class and direction, at      |
|                                   | least 128 plus 2. Then each class in turn saturated into a  |
|                                   | held-off sink on both dies beside the other three           |
|                                   | saturated: every message once and in order, held data       |
|                                   | stable, nothing delivered while held, the other three       |
|                                   | together at least 97% of their rate with that class idle    |
|                                   | and none below half its share, the held class never past    |
|                                   | the reference plateau. ``stream_head_of_line_8`` does the   |
|                                   | same after three lanes fail each way, at 8 lanes.           |
+-----------------------------------+-------------------------------------------------------------+
| test_top_stream_weights           | All four classes saturated both ways with stream weights 1, |
|                                   | 2, 3, 4 and then 4, 0, 2, 1 in ARB_WEIGHT. Each weighted    |
|                                   | class gets its share of the stream slots within 20% of its  |
|                                   | weight over the sum, a class of weight 0 nothing beside     |
|                                   | saturated weighted classes.                                 |
+-----------------------------------+-------------------------------------------------------------+
| test_top_stream_held_axi          | 200 random AXI requests each way alone, then 200 more with  |
|                                   | all four classes saturated into held-off sinks on both      |
|                                   | dies. The AXI model as in every test, the held classes at   |
|                                   | their plateau throughout, AXI no more than 25% slower.      |
+-----------------------------------+-------------------------------------------------------------+
| test_top_stream_credits_reset     | Class 0 from a into a held-off sink at b: plateau with b    |
|                                   | empty, then 50 messages held in b and one die reset alone   |
|                                   | while the other classes run at random. Reset of a: the 50   |
|                                   | come out, and the new plateau plus 50 equals the first one. |
|                                   | Reset of b: the 50 are lost and the new plateau equals the  |
|                                   | first. At most one gap per class, no duplicate, every       |
|                                   | message the reset die took after its reset delivered, and   |
|                                   | the survivor's last two before the link was back.           |
|                                   | ``stream_credits_retrains`` and ``stream_credits_degrade``: |
|                                   | the plateaus of every class held at once, before and after  |
|                                   | four software retrains or three lanes lost each way under   |
|                                   | random stream traffic, must be equal.                       |
+-----------------------------------+-------------------------------------------------------------+
| test_top_det_link_events          | Full load and messages at the full rate both ways.          |
|                                   | ``det_degrade_in_traffic``: two lanes from a repaired, then |
|                                   | a third fails in mid-traffic, so a sends at 8 lanes (skew   |
|                                   | 0, 1, 2 repeated). ``det_retrain_l255``: L = 255 on both    |
|                                   | dies and a software retrain of a. STATUS polled back to     |
|                                   | back: no acceptance while a die is out of ACTIVE or         |
|                                   | unlocked, acceptance gaps exactly 8 before the event and 8  |
|                                   | or 16 (at 8 lanes) from 600 cycles after the return, every  |
|                                   | message from then on on its cycle, late only with the flag, |
|                                   | STAT_DET_LATE equal to the late releases, one retrain each, |
|                                   | ``tp_locked`` never low, visible times equal.               |
|                                   | ``det_release_buffer_full``: L = 255 over a one-cycle       |
|                                   | channel with nothing else on the link, 1,200 messages each  |
|                                   | way, 32 in flight or held, latency exactly L, gaps exactly  |
|                                   | 8, STAT_DET_SLACK 0xFFFF before the first arrival, then     |
|                                   | writes of L below 32 refused with PSLVERR and the committed |
|                                   | L unchanged. ``det_l32_errors``: L = 32 under the load with |
|                                   | one bit error per 1,000 words at random, 1,500 messages     |
|                                   | each way, late only with the flag and never early,          |
|                                   | STAT_DET_LATE equal to the late releases.                   |
|                                   | ``det_reset_slave_paused`` and ``det_reset_master_paused``: |
|                                   | L = 255, b or a reset alone, both senders quiet until both  |
|                                   | dies are locked again. Only messages around the reset lost, |
|                                   | none that the reset die held released after its reset, none |
|                                   | that the survivor held after it left ACTIVE, every message  |
|                                   | accepted 600 cycles after the relock on its cycle.          |
|                                   | ``det_load_8_ppm``: the load of test_top_det_load_8 with    |
|                                   | die b's clock 100 ppm slow, 1,000 messages each way,        |
|                                   | latency within one cycle of L.                              |
+-----------------------------------+-------------------------------------------------------------+
| test_top_det_reset_slave          | ``det_reset_slave_l255``: the slave reset of                |
|                                   | ``det_reset_slave_paused`` with both senders offering       |
|                                   | throughout.                                                 |
+-----------------------------------+-------------------------------------------------------------+
| test_top_det_reset_master         | ``det_reset_master_l255``: the master reset of              |
|                                   | ``det_reset_master_paused`` with both senders offering      |
|                                   | throughout.                                                 |
+-----------------------------------+-------------------------------------------------------------+
| test_top_det_degrade_skew_change  | The degrade case with random skew, where the 8 lanes left   |
|                                   | from a all have skew 1 or 2. Expected failure (strict).     |
+-----------------------------------+-------------------------------------------------------------+
| test_top_time_ppm                 | ``time_steps_ppm``: b's clock 100 ppm fast, full load and   |
|                                   | messages at the full rate, the master stepped forward and   |
|                                   | back, set, stepped by 3 cycles and given a set with a step, |
|                                   | the slave stepped and set by software, eight timers armed   |
|                                   | on each die around these changes. The master's ``tp_time``  |
|                                   | checked every edge, every ``tp_event`` pulse on the cycle   |
|                                   | its own die's visible time gives and once (one timer left   |
|                                   | pending), the slave following within 372 cycles, the        |
|                                   | visible offset within 3 ns outside the follow windows (the  |
|                                   | slave's own writes included), lock within 20,000 cycles,    |
|                                   | ``tp_locked`` never low, latency within one cycle of L,     |
|                                   | gaps 8 at a and 8 or 9 at b. ``time_relock_ppm``: lock,     |
|                                   | then the slave and then the master reset alone, each time   |
|                                   | lock within 20,000 cycles of link up, the offset within 3   |
|                                   | ns for 5,000 cycles, and DET_L, STAT_DET_LATE and           |
|                                   | STAT_DET_SLACK at their reset values. Both cases check that |
|                                   | ``s_det_ready`` is never high while ``tp_locked`` is low.   |
+-----------------------------------+-------------------------------------------------------------+

``ABD_DET_COUNT`` sets the number of messages of the three long load tests,
and ``ABD_SOAK`` multiplies it by four.

Link losses and time rules
--------------------------

``dv/top/test_top_det_loss.py`` and ``dv/top/test_top_time_rules.py`` check
the rules of the deterministic specification (Link loss, Reset) and of the
time unit specification (Path correction, Lock) with both dies under AXI
traffic, the four stream classes and the deterministic class at its full rate
both ways. Their testbenches are ``dv/top/tb_det_loss.py`` and
``dv/top/tb_time_rules.py``.

**Loss count.** The model keeps every accepted message in the far die's queue.
A release may skip messages, and the skipped ones are kept as never released,
but it must come in acceptance order, once, never early and, when after its
cycle, with ``m_det_late``. After the loss every source stops and the link
drains, so a message still in the queue then is never released too. Without a
reset, ``STAT_DET_DROP`` of the sending die must equal the number of its
messages never released, and ``IRQ_STATUS`` bit 10 must be set exactly when
that number is not 0. The specification allows two kinds of exceptions at a
reset of die X, which the ports cannot tell apart from a miscount. The test
therefore bounds the survivor's count from below by the messages never
released less those X could have held at its reset (release time after the
reset), and from above by the messages never released plus those X released
in the 100 cycles before its reset. The 100 cycles are a bound of the test,
not of the specification. X must count nothing, and every message of
X never released must have been accepted in the 100 cycles before its reset.
A read of ``STAT_DET_DROP`` answered with PSLVERR fails the test as well.

**Servo steps over held releases.** A locked slave steps its base only on a
measurement above eight cycles (time unit specification, sections Servo and
Lock), so the test sets b's ``TIME_INC`` 10% low while locked at L = 200.
b's base falls about 25 cycles behind in one sync interval, and the next
measurement steps it forward. This model works on each die's own base, read
from ``tp_time`` at every edge. The launch is the sender's base at
acceptance, and a message is due in the receiver's first cycle whose base
reaches its release time. A release before that cycle fails, a release after
it must carry the flag and a release on it must not, except that every
message due or released in b's step cycle must be flagged. ``STAT_DET_LATE``
must match the flags. The second case sets the increment 10% high, so the
step goes back and only delays the releases it passes.

**Lane map changes.** The skew of ``test_top_det_degrade_skew_change``
(lanes left from a after its degrade all skewed by a word or two, a lane of
skew 0 kept from b) and six lane failures alternating between the dies: two
repairs each way, then a degrade each way. The model is lenient. Messages
held through a retrain are late with the flag, every other release must be on
the model's cycle, every message accepted from 600 cycles after each return
must be exactly on it, the visible times must be equal at every edge, and
``tp_locked`` must never fall. ``path_both_maps`` fails a lane from each die
at once, three times, so every retrain changes both maps. The 100 ppm cases
(``test_top_time_path_lane_changes[path_lane_changes_ppm]`` with three lanes
from a and one from b, and ``test_top_time_path_both_maps_ppm`` with the pairs
of ``path_both_maps``) allow one cycle either way.

**Roles and lock loss.** The role cases move the master role from a to b,
one die at a time, in both orders, about 1,770 cycles apart. Once the far
die's next time flit has had time to arrive, both ``tp_locked`` must be low
and neither ``s_det_ready`` may be high until the second write, and both dies
must lock again afterwards with every later message on its cycle. The
interval cases write 0 to ``SYNC_INTERVAL`` of one die. That die's
``tp_locked`` must fall exactly two edges after the access phase of the write
(the port sees the value in the next cycle and the lock falls in the cycle
after),
the far die's must fall 16 intervals after its last good measurement (the test
allows from one interval and 200 cycles before that to 200 cycles after), and
neither port may be open after its lock fell. ``time_flits_dropped`` damages
every time flit both ways in the channel (the flit monitor flips a header bit,
so the receiver drops the flit) and expects both locks to fall 16 intervals
after the last measurement. Each case then restores the interval or the time
flits and requires every message accepted after the relock on its cycle. In
every case no message may be released early, or late without its flag, and no
port may be open while its ``tp_locked`` is low.

+----------------------------------------------+----------------------------------------------+
| Test                                         | Loss or event                                |
+==============================================+==============================================+
| test_top_det_loss[loss_retrain_limit_a]      | a's lane 6 damaged in every sequenced flit   |
|                                              | until three retrains take the link down      |
|                                              | (replay timeout 160, limits 2 and 3). b goes |
|                                              | down on a's SBINIT request.                  |
+----------------------------------------------+----------------------------------------------+
| test_top_det_loss[loss_malformed_a]          | An R descriptor from a with a follow count   |
|                                              | one too large. b drops the link, and a goes  |
|                                              | down on b's SBINIT request.                  |
+----------------------------------------------+----------------------------------------------+
| test_top_det_loss[loss_reset_b], [_reset_a]  | A reset of one die alone.                    |
+----------------------------------------------+----------------------------------------------+
| test_top_time_step_over_held                 | b's increment 10% low at L = 200, so its     |
| [step_over_held], [step_back_over_held]      | base steps forward, or 10% high, so it steps |
|                                              | back.                                        |
+----------------------------------------------+----------------------------------------------+
| test_top_time_path_lane_changes              | Six lane failures one at a time, shared      |
| [path_lane_changes], [_ppm],                 | clock. Four from a and b, b 100 ppm slow.    |
| [path_both_maps]                             | Three pairs, one lane from each die at once, |
|                                              | so one retrain changes both maps.            |
+----------------------------------------------+----------------------------------------------+
| test_top_time_path_both_maps_ppm             | The three pairs with b 100 ppm slow,         |
|                                              | expected failure.                            |
+----------------------------------------------+----------------------------------------------+
| test_top_time_role_move                      | a's role cleared and b's set, in either      |
| [two_masters_b_first], [two_slaves_a_first]  | order.                                       |
+----------------------------------------------+----------------------------------------------+
| test_top_time_lock_loss                      | ``SYNC_INTERVAL`` of b or of a written to 0, |
| [sync_zero_slave], [sync_zero_master],       | every time flit damaged both ways at the     |
| [time_flits_dropped], [_short]               | reset interval and at 64 (which acts as      |
|                                              | 128).                                        |
+----------------------------------------------+----------------------------------------------+
| test_top_time_master_reset                   | a, the master, reset alone for 3 cycles, ten |
|                                              | times, b's replay timeout at 128 and its     |
|                                              | sync interval due 250 to 340 cycles after    |
|                                              | the reset, while b replays toward a. a's     |
|                                              | s_det_ready must stay low until b is locked  |
|                                              | in the new link.                             |
+----------------------------------------------+----------------------------------------------+
| test_top_time_repairs_opposite               | b 100 ppm slow, messages at 0.7 of the port  |
| [repairs_opposite_ppm], [_late],             | rate. b's lane 6 and a's lane 0 fail 1,715   |
| [_random_1] to [_random_3]                   | cycles apart, b's lane 9 and a's lane 4      |
|                                              | 2,523 apart, and in each of three runs two   |
|                                              | seeded pairs 700 to 2,000 apart. The offset  |
|                                              | must stay within 3 ns while both dies are    |
|                                              | locked.                                      |
+----------------------------------------------+----------------------------------------------+

The loss cases also read ``STAT_DET_DROP`` when each die is back in ACTIVE,
which must equal the final count, because the counts of a loss are complete
70 cycles after the die leaves SBINIT. The retrain limit and malformed
descriptor cases run with either die as the cause, so each die also goes down
on the far die's SBINIT request. A retrain that fails is not among them.

These tests were run on this tree, which holds the loss count unit and the
new time rules, and for comparison on the tree before both. Each case takes 7 to 17 s of simulation wall time on
the shared machine.

+----------------------------------+-----------------------------------+-------------------------------+
| Case                             | This tree                         | Tree before the loss count    |
+==================================+===================================+===============================+
| loss_retrain_limit_a,            | pass, the cause counts 26 (27),   | fail, the counters read 0     |
| loss_retrain_limit_b             | the other die 0, equal to the     |                               |
|                                  | messages never released, bit 10   |                               |
|                                  | set where a count was made        |                               |
+----------------------------------+-----------------------------------+-------------------------------+
| loss_malformed_a,                | pass, the responder counts 22     | fail, the counters read 0     |
| loss_malformed_b                 | (21), the other die 1             |                               |
+----------------------------------+-----------------------------------+-------------------------------+
| loss_reset_b, loss_reset_a       | pass, the survivor counts 23 (21) | fail, the survivor reads 0    |
|                                  | of 31 (30) never released, 8 (9)  |                               |
|                                  | held by the reset die, the reset  |                               |
|                                  | die counts 0                      |                               |
+----------------------------------+-----------------------------------+-------------------------------+
| step_over_held                   | pass, b steps 69.6 ns forward,    | fail, the message released in |
|                                  | 3 messages flagged late, none     | the step cycle has no flag    |
|                                  | early                             |                               |
+----------------------------------+-----------------------------------+-------------------------------+
| step_back_over_held              | pass, b steps 63.4 ns back, no    | pass                          |
|                                  | release flagged                   |                               |
+----------------------------------+-----------------------------------+-------------------------------+
| path_lane_changes,               | pass, every message outside the   | fail, messages from a one     |
| path_both_maps                   | retrains 96 cycles after its      | cycle late without the flag   |
|                                  | acceptance, visible times equal   | after a's degrade             |
+----------------------------------+-----------------------------------+-------------------------------+
| path_lane_changes_ppm            | pass, L - 1 to L + 1 receiver     | pass                          |
|                                  | cycles                            |                               |
+----------------------------------+-----------------------------------+-------------------------------+
| path_both_maps_ppm               | fail, from about 1,800 cycles     | pass                          |
|                                  | after the third retrain b         |                               |
|                                  | releases a's messages 2 cycles    |                               |
|                                  | early and a releases b's 2 cycles |                               |
|                                  | late without the flag             |                               |
+----------------------------------+-----------------------------------+-------------------------------+
| two_masters_b_first,             | pass, both ports closed until the | fail, both dies stay locked   |
| two_slaves_a_first               | second write, both locked again   | with their ports open         |
|                                  | 929 cycles after it               |                               |
+----------------------------------+-----------------------------------+-------------------------------+
| sync_zero_slave,                 | pass, the writing die unlocked 2  | fail, neither lock falls      |
| sync_zero_master                 | edges after the access phase, the |                               |
|                                  | far die 3,966 and 3,967 cycles    |                               |
|                                  | after it                          |                               |
+----------------------------------+-----------------------------------+-------------------------------+
| time_flits_dropped, _short       | pass, both locks fall 3,970       | fail, neither lock falls      |
|                                  | cycles (interval 256) and 1,984   |                               |
|                                  | to 1,987 cycles (64) after the    |                               |
|                                  | time flits were first damaged     |                               |
+----------------------------------+-----------------------------------+-------------------------------+

On the tree with the loss count unit but without the new time rules the six
loss cases and both step cases pass, the two 100 ppm path cases pass, and the other eight time cases
fail as in the right column. The runs used the build without coverage
counters, and ``make test`` was not run.

Messages held in a retrain are released late with the flag, 1,500 to 1,900
cycles after their cycle in the lane change cases.

Results
-------

The figures below come from single runs of ``python3 -m pytest -s -q
top/test_top_det.py::<test>`` in ``dv`` (``top/test_top_class_rules.py`` for
the rows measured by its tests), two at a time, on a machine shared
with other builds (load average 17 to 30 on 8 cores). The simulator got from a
third of a core to nearly a whole one, so the run times below also give the
CPU time, which is close to what a run takes on an idle machine.

+-------------------------------------+--------------------------------------+------------------------------------+
| Quantity                            | Result                               | Measured by                        |
+=====================================+======================================+====================================+
| Deterministic latency, shared clock,| 96 cycles for every message, none    | test_top_det_load_16               |
| full load, 16 lanes, 10,000 each way| late, 80 CRC errors each way, one    |                                    |
|                                     | replay each, smallest slack 28 cycles|                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| The same at 8 lanes both ways,      | 96 cycles for every message, none    | test_top_det_load_8 with           |
| 10,000 messages each way            | late, 80 and 79 CRC errors, smallest | ``ABD_DET_COUNT=10000``            |
|                                     | slack 17 and 15 cycles               |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| Clocks 100 ppm apart, 10,000        | L - 1 to L + 1 receiver cycles, -1   | test_top_det_load_ppm              |
| messages each way                   | to +1 cycle from the model, none     |                                    |
|                                     | late, smallest slack 25 and 26       |                                    |
|                                     | cycles                               |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| Errors at random words, L = 96,     | 6 messages each way late by 3 to 13  | test_top_det_load_clustered        |
| 2,500 messages each way             | cycles, each flagged and counted     |                                    |
|                                     | once, none early, 3 replay windows   |                                    |
|                                     | with two errors                      |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| The same errors with L = 128        | 128 cycles for every message, none   | test_top_det_load_clustered_l128   |
|                                     | late, smallest slack 24 cycles,      |                                    |
|                                     | 3 replay windows with two errors     |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| Two errors placed in one replay     | 2 to 5 messages late by 1 to 12      | test_top_det_double_error          |
| window, L = 96                      | cycles when both losses are in one   |                                    |
|                                     | direction, none when the nak is      |                                    |
|                                     | lost, each flagged and counted once, |                                    |
|                                     | 2 replays and no timeout, new flits  |                                    |
|                                     | 116 to 120 cycles after the first    |                                    |
|                                     | loss, every one of the 178 to 182    |                                    |
|                                     | messages accepted after that on its  |                                    |
|                                     | cycle                                |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| Commits of L in mid-traffic, 32 to  | every message released on its own    | test_top_det_commit                |
| 255, shared clock and 100 ppm       | L, none late, the port open again    |                                    |
|                                     | on the cycle the floor allows        |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| Time lock after link up, 100 ppm,   | 1,307 cycles                         | test_top_time_load                 |
| full load and CRC errors            |                                      |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| Offset between the dies from lock   | -0.77 to +1.47 ns, ``TIME_OFFSET``   | test_top_time_load                 |
| over 40,000 cycles, full load, CRC  | reads 1 and -2 ns at the end,        |                                    |
| errors, lane repair, 100 ppm        | ``tp_locked`` never low              |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| Late messages around that repair    | 15 and 31, all flagged and counted,  | test_top_time_load                 |
|                                     | late by up to 1,638 cycles           |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| Time lock after link up, 100 ppm,   | 1,305 cycles                         | test_top_time_hold                 |
| AXI traffic only                    |                                      |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| Offset over 100,000 cycles, AXI     | -0.96 to +1.50 ns                    | test_top_time_hold                 |
| traffic, errors, damaged time flits |                                      |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| Slave following a master step or set| 100 to 269 cycles                    | test_top_time_step_events          |
+-------------------------------------+--------------------------------------+------------------------------------+
| Remote access under traffic, with a | 616 to 618 cycles, 1,948 cycles      | test_top_remote_registers          |
| lost or damaged frame, refused at a | (one clear), 4,853 cycles            |                                    |
| far reset                           |                                      |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| Late messages after a lane repair   | 43 (7 and 36), all flagged and       | test_top_det_corner                |
|                                     | counted                              | [lane_fail_det_pending]            |
+-------------------------------------+--------------------------------------+------------------------------------+
| Time lock, b's clock 100 ppm fast,  | 1,309 cycles after link up           | test_top_time_ppm [time_steps_ppm] |
| full load, software steps           |                                      |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| Offset outside the follow windows,  | -1.45 to +0.70 ns, ``TIME_OFFSET``   | test_top_time_ppm [time_steps_ppm] |
| same run                            | reads 0 and -1 ns, latency L - 1 to  |                                    |
|                                     | L + 1                                |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| Slave following a master step or    | 51 to 187 cycles                     | test_top_time_ppm [time_steps_ppm] |
| set, 100 ppm                        |                                      |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| Lock again after a reset of the     | 1,812 cycles after link up each      | test_top_time_ppm                  |
| slave, then of the master, 100 ppm  | time, offset -1.63 to +0.22 ns       | [time_relock_ppm]                  |
+-------------------------------------+--------------------------------------+------------------------------------+
| Release buffer near full, L = 255,  | 32 messages in flight or held, 255   | test_top_det_link_events           |
| one-cycle channel                   | cycles for every message, smallest   | [det_release_buffer_full]          |
|                                     | slack 237 cycles                     |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| Degrade to 8 lanes in mid-traffic   | ACTIVE again 1,965 cycles after the  | test_top_det_link_events           |
|                                     | lane failed, 26 and 6 messages late, | [det_degrade_in_traffic]           |
|                                     | all flagged and counted, the rest 96 |                                    |
|                                     | cycles                               |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| Software retrain at L = 255 in      | ACTIVE again after 1,229 cycles, 22  | test_top_det_link_events           |
| mid-traffic                         | and 2 messages late, all flagged and | [det_retrain_l255]                 |
|                                     | counted, the rest 255 cycles         |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| Messages outstanding when a stream  | 134 for every class both ways, and   | test_top_stream_head_of_line,      |
| class is held off                   | 84 more after a reset of a with 50   | test_top_stream_credits_reset      |
|                                     | held in b                            |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| Clocks 100 ppm apart at 8 lanes     | L to L + 1 (a) and L - 1 to L (b)    | test_top_det_link_events           |
| both ways, full load, 1,000         | receiver cycles, none late, smallest | [det_load_8_ppm]                   |
| messages each way                   | slack 14 cycles                      |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+
| Three stream classes saturated      | 1.82 messages a cycle together, as   | test_top_stream_head_of_line       |
| beside a held-off one               | with that class idle                 |                                    |
+-------------------------------------+--------------------------------------+------------------------------------+

Hand-over wait
~~~~~~~~~~~~~~

The hand-over figures come from runs of the three load tests and of
``test_top_det_handover_8``, two at a time with ``-n 2`` at a load average of
25 to 40, on this tree (the planner of two runs a decision) and on the tree
before it (one run a decision). This tree was run twice, before and after the
planner's buffers took each decision a cycle late, with the same figures to
the cycle. "Held to the bound" counts the messages whose
wait the replay unit did not disturb. The excluded column gives the messages
whose wait overlaps a hold of the replay unit or a time flit, and the largest
of their waits. The last column gives the reserved flits that went out without
a message, from the first acceptance to the last hand-over of a message.

=====================  ===  =====  ============  ====  ====  ==========  ==============
Test                   Die  Bound  Held to the   Max   Over  Excluded,   Reserved flits
                                   bound                     max         sent empty
=====================  ===  =====  ============  ====  ====  ==========  ==============
test_top_det_load_16   a    8      9,394         7     0     606, 50     20 of 9,521
test_top_det_load_16   b    8      9,401         7     0     599, 50     15 of 9,513
test_top_det_load_ppm  a    8      9,407         7     0     593, 50     15 of 9,515
test_top_det_load_ppm  b    8      9,392         7     0     608, 49     17 of 9,517
test_top_det_load_8    a    4      4,285         5     34    215, 47     3,228 of 4,314
test_top_det_load_8    b    4      4,217         5     34    283, 51     3,145 of 4,309
=====================  ===  =====  ============  ====  ====  ==========  ==============

At 16 lanes the waits held to the bound spread evenly from 0 to 7 cycles (788,
1,320, 1,109, 1,080, 1,393, 1,551, 1,041 and 1,112 messages for die a of
``test_top_det_load_16``). A message whose wait includes a marker or a PHY
gap waits up to 10 cycles, and one behind a replay up to 50. The wait less the
cycles that the replay unit lost is at most 7 in every die. Only 15 to 20
reserved slots a die go out empty at the full rate, and about 500 messages a
die go into flits opened for them. In the same runs every message kept its
latency of exactly L (L - 1 to L + 1 receiver cycles at 100 ppm), none was
late, and the smallest slack was 24 cycles at 16 lanes, 16 at 8 lanes and 21
to 23 at 100 ppm.

At 8 lanes 5 and 6 messages wait 4 cycles, and 34 in each die wait 5, which
breaches the bound. ``test_top_det_handover_8`` sees 7 and 9 such breaches
with 1,000 messages each way. In most of them a flit is offered in the
acceptance cycle while the replay unit is not ready, and it is handed over in
the next cycle without the message, for example ``oooooS..|oS..oS``. The
message then goes into the flit after it. Most follow a hold of the replay
unit (a marker) that ended 3 cycles before the acceptance. Three quarters of
the reserved slots go out empty at 8 lanes.

With one run a decision, the same tests gave these figures.

=====================  ===  =====  ============  ====  ====  ==========  ==============
Test                   Die  Bound  Held to the   Max   Over  Excluded,   Reserved flits
                                   bound                     max         sent empty
=====================  ===  =====  ============  ====  ====  ==========  ==============
test_top_det_load_16   a    8      9,505         6     0     495, 46     3,050 of 8,890
test_top_det_load_16   b    8      9,473         6     0     527, 44     2,902 of 8,860
test_top_det_load_ppm  a    8      9,532         6     0     468, 46     2,989 of 8,871
test_top_det_load_ppm  b    8      9,513         6     0     487, 45     3,037 of 8,868
test_top_det_load_8    a    4      4,403         5     24    97, 46      3,148 of 4,314
test_top_det_load_8    b    4      4,394         5     34    106, 47     3,242 of 4,308
=====================  ===  =====  ============  ====  ====  ==========  ==============

That planner kept every wait at 16 lanes within 6 cycles, but about a third
of the reserved slots went out empty, because a message took slot 14 of the
oldest flit rather than of the next reserved one. At 8 lanes its breaches fall
on the same acceptance cycles, with the flit not yet offered in the
acceptance cycle (``oooooS..|.S...S``). ``test_top_det_handover_8`` saw 9 and
5 breaches.

The rows for the commit, time hold, step, remote register and write rate
tests were not run again on this tree and repeat the figures of their last
run. ``test_top_write_rate`` measured 64.1 bytes a cycle (3.99 cycles a
256-byte write) in that run.

Run times
---------

=========================================  ==========  ==========
Test                                       CPU time    Wall time
=========================================  ==========  ==========
test_top_det_load_16, 10,000 each way      5 min 38 s  7 min 27 s
test_top_det_load_ppm, 10,000 each way                 11 min 17 s
test_top_det_load_8, 10,000 each way       8 min 48 s  16 min 41 s
test_top_det_load_8, 4,500 each way                    8 min 22 s
test_top_det_handover_8                                3 min 26 s
test_top_time_load                         3 min 32 s  11 min 3 s
test_top_det_double_error                  49 s        2 min 32 s
test_top_det_load_clustered and _l128      1 min 27 s  3 min 20 s
=========================================  ==========  ==========

For the four tests that measure the hand-over wait, the wall time is the
simulation time that cocotb reports in the last runs on this tree, two at a
time at a load average of about 32. The CPU time of ``test_top_det_load_16`` comes
from two runs alone on the tree before, one after the other, in which the
probe added 13 s (5 min 25 s of CPU without it and 5 min 38 s with it). CPU
time was not measured for the other three, and the other rows come from
earlier runs without the probe.

The 8-lane test does not fit in five minutes at 10,000 messages, so it sends
4,500 by default, which is about the most that does. The 100 ppm test runs
slower than the 16-lane one because the two clocks no longer share edges. It
keeps the 10,000 messages of the target at six minutes, where about 7,500
would fit in five.

With the clocks apart, a message is accepted on an edge of one clock and
released on an edge of the other, so the time from edge to edge carries up to
one cycle of rounding on top of any offset between the dies. We therefore
count the latency in receiver cycles as above. In time the same run gives
L - 0.41 to L + 1.41 cycles of 3 ns from the acceptance edge to the release
edge.

Known failures
--------------

``test_top_det_filler_error`` and ``test_top_time_load[time_load_master_slow]``
used to stop at the ``a_flit_pairs`` assertion of ``abd_lane_rx_chk``, when the
lanes page restarted the first and second beat alternation at every marker.
The lane receiver now labels every beat by its place in its flit slot, counted
from the marker, and neither test is marked as an expected failure.
``test_top_det_filler_error`` passed in a run on this tree with the bound
checkers and coverage counters on, and so did
``test_top_det_corner[lane_fail_det_pending]``. ``time_load_master_slow`` was
not run again.

Because each beat carries the CRC of its own half, a first beat held from one
flit and the second beat of the next pass both checks, and their header comes
out of the first flit. ``test_top_lone_second_beat`` (Top-level verification,
section Far-side faults and refused requests) builds that case on the lanes.
On this tree the far die takes such a flit and a write lands with wrong data.

``test_top_det_handover_8`` is an expected failure (strict). At 8 lanes the
packer hands over some messages 5 cycles after their acceptance, against the
4 cycles of the packing specification. It happens when a flit without the
message is handed over in the cycle after the acceptance, mostly a flit that
was already offered in the acceptance cycle and could have taken the message
in slot 14. The planner of one run a decision did the same with a flit built
in the acceptance cycle. ``test_top_det_load_8`` logs the same breaches and
passes on its latency checks, which L = 96 still meets with a smallest slack
of 16 cycles.

The target of zero variation at one CRC error per 500 flits holds at the
default L = 96 only when the errors are spaced one replay window apart. With
errors at fully random words a few messages are late, as the specification
allows, and L = 128 removes them in the runs above.

``test_top_det_degrade_skew_change`` is an expected failure (strict). With
random lane skew (seed 471) the 8 lanes left from a after the degrade all
have a skew of one or two words, while the lanes from b still include one of
skew 0. The arrival stamp of a time flit comes from the earliest mapped lane,
so the path from a to b is one cycle longer than the path back, and the servo
moves b's base about 1.5 ns behind a's with a shared clock. From about 550
cycles after the return every message from a is released 97 cycles after
its acceptance without the late flag (161 of 543). The time unit
specification says the offset is exactly zero with a shared clock, and the
target asks for zero latency variation. ``det_degrade_in_traffic`` keeps a
lane of skew 0 in every map and passes.

``test_top_time_path_both_maps_ppm`` failed on the path correction that took
a change of both lane maps from the offset jump, which at 100 ppm can be a
whole cycle off. With the arrival stamps held on the earliest lane of the
link-up map (lane specification, Arrival stamp) no retrain moves a stamp, the
time unit learns no path, and the case passes, as do
``test_top_time_repairs_opposite`` and ``test_top_time_master_reset``.

``test_top_det_reset_slave`` and ``test_top_det_reset_master`` failed when
they were written. After a reset of the slave die alone, the master's port
opened as soon as the link was back, while the slave locked again only about
1,800 cycles later and released the messages of that window on its own base,
65 of them 42 to 188 cycles early and without the late flag. After a reset of
the master alone, the slave still ran on the old master line, released 31
messages 42 cycles late without the flag, and its release buffer overflowed
(``a_no_overflow``). Since the time flits carry the sender's lock and the
send queue waits for the far die's lock (time unit specification, Servo),
both cases pass.

Not covered
-----------

The 8-lane test runs 10,000 messages only when ``ABD_DET_COUNT`` asks for
it. The hand-over wait is not measured in the clustered-error, double-error,
commit and time tests. ``det_degrade_in_traffic`` retrains from 16 to 8
lanes while messages are sent, but without the hand-over probe, so the
exclusion of flits planned at 16 lanes has been checked only by
``dv/top/test_tb_handover.py``. The flit monitor does not follow 8-lane frames, so the 8-lane test checks only
that the CRC count does not exceed the errors injected. The double-error test
places the second loss on a replayed copy or on the nak, and leaves a second
loss on a new flit sent right after the replay to the random-error tests.
Three or more errors in one window are not placed on purpose. The time test
with the slow clock as master stops at the checker above, so its offset has
not been measured.

The plateau of a stream class held beside three saturated classes is only
checked not to pass the plateau with every class held. In one run at 8 lanes
(``ABD_TB_SEED=2``) it stayed one or two messages short for as long as the
other classes ran and reached the full plateau once they stopped, and the
receive buffer then held 126 messages. The ports do not show whether the
sender's packer or the credit return held the last units back.
