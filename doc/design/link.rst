Link unit design
================

The link unit is small next to the flit layer. It has no memories and no wide
datapath, and nearly all of its time is spent waiting for sideband frames,
which take 296 cycles each at the default bit time. We therefore built it for
clarity and short logic paths rather than speed. The rules it implements are
in the link specification (Link training and sideband). This page explains
how the logic does it.

=========================  ==================================================
Module                     Job
=========================  ==================================================
``abd_link``               wrapper, connects the ltsm to the sideband
``abd_ltsm``               state machine, lane modes and maps, training
                           replies and their store
``abd_ltsm_request``       the training request channel (tag, resend, limit)
``abd_ltsm_map``           lane judgement after the test and the map scan
``abd_sideband``           frame arbiter, receive dispatch, register window
``abd_sideband_tx``        frame serializer
``abd_sideband_rx``        synchronizer, frame deserializer and check
``abd_sideband_crc8``      serial CRC-8, shared by transmit and receive
=========================  ==================================================

Sideband frames
---------------

The transmitter is a 64-bit shift register, an 8-bit cycle counter and a 7-bit
bit counter. At the end of each bit time it puts the next bit on ``line_reg``,
so ``sb_tx`` comes straight from a flop. The CRC is computed serially, one bit
per bit time, while the message bits go out, and its eight bits follow from a
small shift register. A frame takes 74 bit times and two idle cycles, 298
cycles at the default bit time. ``s_ready`` is low in the cycle of ``done``,
which gives the second idle cycle whatever the arbiter does.

After reset the transmitter sends its break with the same counters. A
``break_reg`` flag, set in reset, keeps ``s_ready`` low while the bit counter
runs to 76 with the line low and on to 78 with it high. ``sb_tx`` is
``rst_n && line_reg``, so the line is low from the first cycle of reset, not
from the first clock edge in it. We took this one gate on the output path over
a flop, because a reset can start without a clock edge before it.

The receiver runs the line through ``abd_sync`` (reset value 1, the idle
level). A low level in idle starts the bit counter with the first low cycle
counted, the start bit is checked in its middle, and every later bit is
sampled ``bit_time`` cycles after the previous one. All 72 message and CRC
bits go through the serial CRC, so a good frame leaves a zero remainder, and
the check at the stop bit is a compare with zero. A message is delivered
three cycles after the middle of its stop bit on the line (two synchronizer
stages and the output register), which at the default bit time is about when
the sender's frame ends.

A low stop bit sends the receiver to ``ST_STOP_LOW``, which reuses the cycle
counter for one more bit time. A high cycle there is a bit error (``error``,
back to idle), and a full bit time low is a break (``brk``, one cycle). The
receiver then waits in ``ST_ARM_LOW`` and ``ST_ARM_HIGH``, which count runs of
one level in whole bit times with the cycle and bit counters. They are also
the states after reset. ``long_low_reg`` records a low run of 75 bit times (or
a break), after which one bit time high arms the receiver; without it the
receiver needs 75 bit times high. For example, after a reset of the far die
alone at bit time 4, our receiver finishes the cut frame with zeros, its stop
sample is low, the line is still low 4 cycles later, and ``sb_break`` reaches
the ltsm about 300 cycles after the far reset began (more when the reset cut a
frame). The ltsm then takes the same path as for an SBINIT request without
``heard`` (``far_break`` next to ``far_restart``), but it does not answer, and
``heard_reg`` stays clear on the way into RESET.

The bit time is registered once and clamped to at least 3. With 2 cycles a
bit the sample falls in the last cycle of the bit, and a far clock 100 ppm
fast moves it into the next one. A free-running tick of one pulse per bit time
drives every timeout in the unit, so all protocol timeouts scale with the bit
time and stay a fixed number of frames long.

Arbiter and register window
---------------------------

Four sources share the transmitter in fixed priority: training reply,
training request, register reply, register request. ``inflight_reg`` remembers
which source owns the frame on the line, so that its ``done`` goes back to the
right place. Replies go first because the far die's timer is running on them.
Starvation is not a concern, because each source has at most one message
outstanding and the ltsm sends a training request only when the previous one
has been answered.

The register requester holds one request, its 4-bit tag, a 9-bit resend
timer counted in bit times, a 3-bit send count, a sent flag, a flush flag and
the 3-bit give-up count. The send count doubles as the marker of a request
that has not gone out yet. While it is zero, the message mux puts the stored
tag plus one on the line and the flush flag follows the give-up count, and
both are registered when the arbiter takes the first frame. That way a request
that waits for the session holds neither a tag nor a flush choice, and an
SBINIT in the meantime simply sends it as the first request of the new
session. The timer only runs while the request has been sent, is not queued
for a resend and is not on the line, so it measures 256 bit times from the
end of every frame. A reply is matched only after the first frame has ended,
which keeps a late reply from an earlier session from completing a new
request whose tag happens to match.

The responder holds the stored tag and reply, a pending flag while the local
registers unit is working, a queued flag for the reply and the
``sb_ra_req_*`` output registers. A flush writes its own tag with a zero reply
into the same registers, clears the store valid flag and queues the reply.
An access that is still pending then finishes into nothing, because its
result is written only while the store is valid.

Session numbers add three small registers: ``session_reg`` (our own number,
stepped by ``lt_restart``), ``far_session_reg`` (the number we stamp on new
requests) and ``heard_reg`` (set by any SBINIT message since reset). The
sideband fills bits 55:52 of the ltsm's SBINIT messages on their way into the
transmit mux, so the ltsm never sees session numbers. The requester registers
its stamp together with the tag at the first send (``rq_stamp_reg``), and a
reply matches only on tag and stamp. The responder compares the received stamp
with ``session_reg`` next to the tag compare. A mismatch fills a one-entry
refusal holder (tag and stamp of the request), which the register reply
source sends after the stored reply. The refusal is built in the transmit mux
with our current session number in its data bits, so a refusal that waits
across an SBINIT entry is dropped with the store rather than sent with a stale
number. Sessions add 26 flops to the register window.

The restart has two sources with different effects. ``lt_restart`` (we
entered SBINIT) empties the store, drops a queued reply and refusal, steps the
session number, ends a sent request with an error and restarts the tag and
the give-up count. A received SBINIT request does the same to the store and
the request, but it keeps the tag and adds the failed request to the give-up
count, and it takes the far session number from the message. Restarting the tag there would
be unsafe. The far die can still have one SBINIT request on the line after it
has left SBINIT and run one of our requests, and a restarted tag would then
meet that request's tag in the far store.

Training state machine
----------------------

``abd_ltsm`` is written as one combinational next-state block and one
sequential block that runs the entry actions of the next state whenever
``state_next`` differs from ``state_reg``. Most decisions are kept as flags
that messages set in any state (far die heard, far test started, far map
held, own map answered, aligned, far aligned request pending), and the
next-state block only looks at flags and one-cycle events. That way a message
that arrives a little early, for example a map request while we still run our
own lane test, is simply remembered.

The training request channel (``abd_ltsm_request``) is a copy of the register
requester with a cancel input and a failure pulse instead of an error
response. It is cancelled on entry to every state except MAP and DESKEW, so a
request from an old state never completes a new one. The training responder
stays in ``abd_ltsm``, because its replies depend on the state. It keeps one
stored tag, the reply type for that tag and one reply slot. A reply that finds
the slot busy is dropped, and the far die resends. When the store is emptied
(``rs_store_empty``, a received SBINIT request or our own SBINIT entry) a test,
map or aligned reply that still waits in the slot is dropped too
(``rs_drop``), and the SBINIT reply of that cycle may take its place. The slot
can wait up to one frame behind the line, which is long enough for our own
SBINIT entry to arrive, for example when the back-off in FAILED ends while a
repeated test request is being answered from the store. The aligned reply is the
one reply that can wait. The aligned request is stored with a pending flag,
and the reply is put in the slot once our own receiver is aligned. When that
reply leaves the line the ltsm enters ACTIVE, which keeps the two dies' mode
changes a few cycles apart.

A software retrain request is refused when it does not lead into RETRAIN.
``retrain_refused`` compares ``state_reg`` and ``state_next`` in the cycle of
``cfg_retrain_req``, and ``retrain_drop_reg`` turns it into the one-cycle
``ev_retrain_drop`` in the next cycle, the same cycle in which
``ev_retrain`` would have pulsed.

A response error from the AXI slave side (``as_rsp_err``) is handled as a far
SBINIT request. ``rsp_restart`` is the pulse gated by ACTIVE or RETRAIN, and
it sits next to ``far_restart`` in the next-state block, so the die goes to
RESET with ``ls_flush``, waits the 16 cycles and enters SBINIT with its own
SBINIT request. The heard flag is loaded from ``far_restart`` on the way into
RESET and stays clear, so the request goes out with ``heard`` = 0 and the
far die leaves ACTIVE or RETRAIN on it as after a reset of ours. We take the
link down here because after a malformed descriptor the receive check
classes some response slots idle, their credit never comes back and the far
master can stall. Only a flush clears that, and the AXI slave side's error
state ends with it as well. The cost is the stream and deterministic traffic
in flight, which is acceptable for a protocol fault of the far side. In the
other states the flit layer is down, nothing needs a flush and the pulse is
ignored.

Retrains that make no progress end the same way. ``stuck_restart`` is high in
ACTIVE when ``rp_no_progress`` from the replay unit meets ``rp_retrain_req``,
``cfg_retrain_req`` or a new map request and no lane failure of either die
(``lane_failure``) is seen, and it sits next to ``rsp_restart`` in the
next-state block. ``link_fail_reg`` turns it into ``ev_link_fail`` in the
first RESET cycle, together with ``ls_flush``. A lane failure is left out on
purpose, because a dying lane is the one cause that a retrain does cure, and
it keeps the repair on its two-message path.

Our own lane failure is ``lane_failed``, a failed lane of ``ls_rx_map``. The
far die's lane failure only reaches us as its map request, and we recognise
it by the map (``far_lane_failed``): a new map request whose lane map,
reversal or width differs from the transmit map we use. Nothing else changes
a map in RETRAIN, because the far die picks its map again only after removing
failed lanes, and a follower sends no map request unless its own map changed.
The compare is 20 bits of the received message against registers, off the
state register's critical path.

Map requests are run only in LANETEST, MAP, DESKEW, ACTIVE and RETRAIN
(``map_state``). The stored-reply path is gated the same way for map
requests, so a resend that arrives in RESET or FAILED with the stored tag is
not answered from the store. Without the gate a far die in RETRAIN could take
our stored map reply while our lanes are ``OFF`` and go on aligning until its
retrain timeout or our SBINIT request. In SBINIT the store never holds a map
reply, because entering SBINIT empties it.

At bit time 4 with the Python lane model (``response_error_takes_link_down``),
the far die flushed 319 cycles after a pulse in ACTIVE, when our SBINIT
request arrived, and both dies were in ACTIVE again 4,301 cycles after the
pulse. After a pulse in RETRAIN our request waited behind a frame already on
the line, so the far die flushed after 598 cycles, and both dies were back
after 4,557 cycles. Through the lane units with a lane fail limit of 2
(``response_error_through_lane_units``) the far deskew failed the lanes first.
The far die flushed 292 cycles after the pulse on its way through RETRAIN into
FAILED, and both dies were in ACTIVE 8,786 cycles after the pulse, once its
back-off had ended. With the top-level defaults (limit 3, marker period 256)
a lane fails no earlier than about 512 cycles after our lanes stop, so only a
request delayed by a frame on our line should lose that race. We have not run
a pulse in the two-adapter testbench.

The lane test runs on the cycle counter. The far die's test request starts a
128-cycle settle time, then ``ls_test_clear`` is pulsed and 512 cycles later
``abd_ltsm_map`` is asked to judge the lanes. The map module takes one cycle
to register the per-lane verdicts for both orientations, one cycle for two
18-bit popcounts, one cycle to choose the orientation, one cycle to count the
good lanes and set the target width, and 18 cycles to walk the lanes from 0 to
17 and pick the lowest good ones. So a map is ready 22 cycles after the
request. A rescan in RETRAIN skips the first three steps and takes 20 cycles.
We walk the lanes instead of computing a priority selection in one cycle
because the time is free here and the logic stays a 5-bit counter and a
compare.

Repair timeline
---------------

The repair path is two messages each way, and nothing else on it costs more
than a few tens of cycles. The figures below were measured by the
``repair_and_degrade``, ``repair_at_bit_time_2`` and ``repair_at_bit_time_6``
tests in ``dv/unit/link/test_link.py``, from the first cycle of
``dk_lane_failed`` to the cycle in which both dies are in ACTIVE, with the
Python lane model aligning 30 to 90 cycles after the receiver enters
``ALIGN``. ``repair_and_degrade`` logs the start of every frame on the
sideband wires, and the first table gives those starts at bit time 4.

=============================================  ==================
Event                                          Cycle
=============================================  ==================
``dk_lane_failed`` on a mapped lane            0
map request starts on the line (after rescan)  25
map reply starts                               324
aligned request starts                         622
aligned reply starts                           923
both dies in ACTIVE                            1,222
=============================================  ==================

==========  ==============  =========================
Bit time    Repair cycles   Test
==========  ==============  =========================
2 (acts 3)  926             ``repair_at_bit_time_2``
4           1,222           ``repair_and_degrade``
6           1,811           ``repair_at_bit_time_6``
==========  ==============  =========================

The repair time is close to ``296 * bit_time + 40`` cycles, so the 2,000-cycle
target holds for bit times up to 6. The far die's receiver aligns while its
map reply is on the line, and ours while the far die's aligned request is on
the line, so alignment never adds to the total as long as it takes less than a
frame. A full training takes 3,746 cycles from reset at bit time 4
(``train_clean``), and 3,695 cycles through the real lane units
(``train_through_lane_units``). The break after reset accounts for about 300
of them.

Timing and size
---------------

Every path is short. The longest runs from the received message register
through a 4-bit type compare and a tag compare to ``state_next``, then to the
``enter`` compare and the enables of the ltsm flops, about ten gate levels.
The map module's popcounts are registered on both sides. The register window
adds a 4-bit increment in front of the transmit mux and 4-bit tag and session
compares behind the receive register, which are short next to that path. The unit has
no RAM.

==============================================  ============================
``make -C syn synth-unit UNIT=abd_link``        ASAP7, slow corner, 3.0 ns
==============================================  ============================
cells                                           4,310
flops                                           680
worst setup slack                               +1,445 ps, from
                                                ``dk_lane_failed[13]`` to the
                                                ltsm request send count,
                                                depth 13
==============================================  ============================

Verification
------------

The bound checkers (``rtl/checkers/abd_ltsm_chk.sv`` and
``abd_sideband_chk.sv``) check that everything is quiet in reset, that the
status outputs follow the state, that ``ls_link_init``, ``ls_flush`` and the
events are single pulses at the right moments, that maps hold while the lanes
use them and have the right width in ACTIVE, that one frame is on the line at
a time and the line idles high, that every register request gets exactly one
response within its bound while the session is open, and that only one local
access is open. For the register tag they check that a new request takes the
next tag and a resend repeats it (``a_tag_step``, ``a_tag_repeat``), that a
request other than a flush is at most 7 tags past the last matching reply or
our own SBINIT (``a_tag_window``), that a flush goes out exactly when
the give-up count is 7, and that a flush empties the store and runs no
access. For sessions they check that a request is stamped with the far session
number at its first send and keeps the stamp (``a_stamp_first``,
``a_stamp_repeat``), that SBINIT messages carry our session number
(``a_sbinit_session``), and that only a request with our number, received
after we heard the far die, runs (``a_run_in_session``). The ltsm checker adds
``a_retrain_refused`` (``ev_retrain_drop`` exactly when a request does not
start a retrain), ``a_rsp_err_restart`` (``as_rsp_err`` in ACTIVE or RETRAIN
is followed by RESET and ``ls_flush``), ``a_stuck_restart`` and
``a_link_fail_cause`` (a retrain cause other than a lane failure at
``rp_no_progress`` in ACTIVE is followed by RESET, ``ls_flush`` and
``ev_link_fail``, and ``ev_link_fail`` has no other reason), ``a_far_repair``
(a far lane failure in ACTIVE leads into RETRAIN without ``ev_link_fail``),
``a_map_ignored`` (no map reply for a map request in RESET, SBINIT or FAILED)
``a_stale_rsp_dropped`` (a test, map or aligned reply waiting in the slot
is gone after the store is emptied), and ``a_break_reset`` (a break in
LANETEST to RETRAIN is followed by RESET with ``heard`` clear). For the line,
the sideband checker asserts that ``sb_tx`` is low in reset and in the break
(``a_break_low``), high for the 2 bit times after it (``a_guard_high``), that
no frame starts before then (``a_no_frame_in_break``), that two idle cycles
follow every frame (``a_idle_between_frames``), that a break event comes
exactly one bit time after a low stop sample with the line low throughout and
without ``ev_sb_err`` (``a_break_after_stop``, ``a_break_no_error``), and that
the receiver takes a start bit only when a model of the arming rule says it is
armed (``a_start_when_armed``). These line checks assume one bit time since
reset and switch off after a later change of it. A planted fault (``ls_link_init`` held for two cycles) was caught by
``a_init_on_entry`` in ``train_clean``.

The SymbiYosys proof in ``formal/sideband`` (``make -C formal sideband``,
k-induction of depth 6) puts the sideband against a far requester model that
sends copies of its current or last request, flushes included, each with any
session stamp, with the frame layer replaced by free inputs. Our session opens
and closes at will and our die can be reset at any time, so copies of an old
request can arrive in a new session. The model keeps two facts of the real
pair: a copy sent before an SBINIT request or reply of the far die never
arrives after it, and we enter SBINIT fewer than 15 times between a run and a
later copy of the same request. It proves that no register request runs twice
on our responder, and for our own requester the same tag rules as the
checkers (one step per new request, resends repeat the tag, a request that is
not a flush at most 7 tags past the last matching reply other than a refusal,
or our own SBINIT). Copies of the RTL without the stamp compare or without
the heard check fail the proof. The cover task reaches a run after an earlier
run and an SBINIT entry, and a refused copy of a request that ran.

All tests run with the checkers bound and ``--assert``.

===============================================  ====================================================
Test (``dv/unit/link``)                          What it shows
===============================================  ====================================================
``test_sideband: frames_at_bit_time_2``,         frames decoded from the line by an independent model,
``_3``, ``_4``, ``_7``, ``_255``                 CRC against the Python CRC-8, frame length; at 2
                                                 (acting as 3), 3 and 4 with one cycle of the line
                                                 lost in every frame, as a far clock running fast
``frame_cut_by_reset``                           a frame cut at every bit by transmitter resets of 1
                                                 and 300 cycles is dropped without ``ev_sb_err``, the
                                                 far side sees one break and takes the next frame
``receiver_reset_in_far_frames``                 receiver resets of 1 to 100 cycles inside back to
                                                 back far frames, no frame taken that was not sent
``both_dies_reset``                              both reset together, no error and no break; resets
                                                 0 to 100 bit times apart, nothing false taken
``stop_error_then_frame``                        a low stop bit with the next frame 2 cycles later,
                                                 one ``ev_sb_err``, no break, the next frame taken,
                                                 at bit times 3, 4 and 255
``crc_errors_dropped_and_counted``               flipped data, CRC and stop bits and an unknown
                                                 type dropped, one ``ev_sb_err`` each
``lost_reply_runs_once``                         lost reply to a counted write, answered from the
                                                 store, write runs once; five sends then error
``reset_one_side_restarts_tags``                 after a reset of one die its first request (same tag
                                                 as the stored one) runs; a far request in flight
                                                 ends in error; request in the first cycle after reset
``resend_after_restart_not_run_again``           a resend reaching a die after its own SBINIT is
                                                 dropped, the requester ends in error, the write ran
                                                 once
``test_sideband_clocks:``                        3,000 requests back to back from a, whose clock runs
``stream_bit_time_2_fast``                       100 ppm fast of b's (each channel on its own clock,
                                                 line to line), arrive once, in order and exact,
                                                 without ``ev_sb_err``
``stream_bit_time_3_fast``, ``_4_fast``,         the same at bit times 3 and 4, and with a's clock
``_2_slow``, ``_3_slow``, ``_4_slow``            100 ppm slow
``reset_cuts_frames``                            1,000 frames of a cut at a random bit by a reset of a
                                                 for 1 to 16 cycles, each followed by a whole frame
                                                 once a takes one; b delivers exactly the whole frames
``test_sideband_window:``                        every send of a write lost, then a write to the same
``given_up_request_not_answered_from_store``     register takes effect; every send of a read lost,
                                                 then reads of another and the same register run
``tag_wraps_past_15``                            40 requests with lost frames, tags 1 to 15 then 0,
                                                 resends repeat the tag
``resends_answered_from_store``                  four replies lost, the write runs once and the fifth
                                                 copy is answered from the store
``seven_give_ups_send_flush``                    seven give-ups bring a flush that reopens the window,
                                                 a lost flush and a far SBINIT leave the count at 7,
                                                 our own SBINIT clears it
``reset_of_one_die``                             reset of the requester after 17 requests and after
                                                 seven give-ups, reset of the responder mid-count
                                                 and after seven give-ups
``random_losses_against_model``                  60 random accesses with 30 or 90 percent frame loss
                                                 and random SBINITs of either die (43 error
                                                 responses and 7 flushes with seed 56)
``far_sbinit_after_far_session_opened``          a far SBINIT request arriving after the far die ran
                                                 our write fails it, keeps the tag and counts
``queued_reply_dropped_with_store``              a reply queued behind training frames is dropped when
                                                 our SBINIT request empties the store
``flush_drops_queued_reply``                     a flush arriving while the stored reply waits behind
                                                 training frames replaces it with the flush reply
``unsent_request_waits_for_session``             a request taken in SBINIT waits eight resend periods
                                                 and a far SBINIT unsent, then runs with tag 1
``resend_across_far_sbinit_refused``             a resend on the line while the far die goes through
                                                 SBINIT and reopens is refused, the write runs once
``stale_session_refused_and_learned``            with the far SBINIT requests lost, the resend and a
                                                 new request with the old stamp are refused, the
                                                 refusal gives the new number
``resend_across_far_reset_dropped``              a resend across a far reset, with the far number back
                                                 on its stamp, is dropped until the far die hears us
``test_link: train_clean``                       training to ACTIVE on 16 lanes, state sequence
``train_with_failed_lanes_and_reversal``         one dead and two noisy lanes, reversal found
``train_three_failed_lanes_gives_8``             three bad lanes give 8 lanes in that direction only
``lost_sideband_messages_only_delay``            six frames dropped or corrupted during training
``repair_and_degrade``                           four lane failures in ACTIVE, the fourth degrades to 8
``reset_of_one_die``                             survivor sees one break and flushes, both train
                                                 again, no frame error and no FAILED
``far_break_in_every_state``                     a far reset in SBINIT is ignored, in LANETEST, MAP,
                                                 DESKEW, ACTIVE and RETRAIN it leads to RESET
``both_dies_reset_together``                     trains again with no frame error and no break
``retrain_on_request``                           software and replay retrain requests
``training_failure_backs_off``                   11 dead lanes fail training, both dies back off, a
                                                 healed channel trains
``remote_registers_across_training``             register window in LANETEST and ACTIVE, far reset
                                                 with a write in flight
``resets_at_random_points``                      six resets of either die at random points
``clocks_100ppm_apart``                          die B 100 ppm slow: training, repair, far reset
``random_events``                                ten resets, retrain requests and lane failures at
                                                 random times, frames lost and corrupted, 100 ppm
``repair_at_bit_time_2``, ``_6``                 repair time at other bit times
``test_link_events:``                            ``cfg_retrain_req`` in SBINIT, LANETEST, as a
``retrain_request_refused_outside_active``       three-cycle level and in RETRAIN pulses
                                                 ``ev_retrain_drop`` once per cycle, not in ACTIVE
``waiting_reply_dropped_with_training_store``    a test reply answered from the store near the end of
                                                 the back-off waits behind a register request and is
                                                 not sent after SBINIT entry
``sbinit_reply_dropped_behind_error_message``    an SBINIT request in FAILED while the error message
                                                 waits for the line gets no reply, the next one does
``response_error_takes_link_down``               ``as_rsp_err`` in RESET, SBINIT, LANETEST, MAP and
                                                 DESKEW changes nothing. In ACTIVE and in RETRAIN
                                                 both dies flush and train again from SBINIT, with
                                                 no retrain or training failure counted
``response_error_ignored_in_failed``             ``as_rsp_err`` in FAILED neither ends the back-off
                                                 nor flushes
``no_progress_takes_link_down``                  with ``rp_no_progress`` high, requests in RESET and
                                                 training change nothing, a replay or software
                                                 request, one with ``as_rsp_err`` and a far map
                                                 request in ACTIVE take the link down with one
                                                 ``ev_link_fail``, a lane failure repairs
``no_progress_ignored_in_failed``                the level and requests in FAILED change nothing
``far_repair_at_no_progress``                    with ``rp_no_progress`` high on A, two lanes of B's
                                                 receiver fail and A follows each repair, once with
                                                 its replay and software requests in the cycle of
                                                 B's map request, no flush or ``ev_link_fail``,
                                                 1,222 cycles each; a far software retrain then
                                                 takes the link down
``map_request_outside_training``                 a repeated map request in RESET, new and repeated
                                                 ones in SBINIT and FAILED get no reply and leave
                                                 the transmit map, training goes on
``test_link_lanes: train_through_lane_units``    with ``abd_lane_tx``, ``abd_deskew`` and
                                                 ``abd_lane_rx``: reversal, skew 0 to 2, dead lane
``three_dead_lanes_through_lane_units``          8 lanes one way through the lane units
``repair_through_lane_units``                    a mapped lane dies, deskew reports it after two
                                                 marker periods, repaired twice
``retrain_and_far_reset_through_lane_units``     software retrain and a reset of one die
``random_events_through_lane_units``             eight resets, retrain requests and lane deaths at
                                                 random times
``response_error_through_lane_units``            ``as_rsp_err`` in ACTIVE, the far deskew fails the
                                                 lanes first and the far die flushes on its way
                                                 through RETRAIN into FAILED, both train again
                                                 after its back-off
===============================================  ====================================================

In ``test_sideband_window`` the expected responses, far accesses and request
tags come from ``sb_window_model.py``, a message-level model of the register
window written from the specification, which also checks on its own that no
request is answered from the store of another. Every test there runs at bit
time 2 to keep the resend periods short.

In ``test_sideband`` and ``test_link`` a Python lane model stands in for the
lane units with the rules of the lanes specification as far as the ltsm sees
them. It does not model skew or the content of lane words. Each die has its
own clock there, and the clocks are equal except in ``clocks_100ppm_apart``.
``test_link_lanes`` puts the real lane units of each die between the ltsm and
a Python channel (reversal, per-lane skew, dead lanes) with a marker period of
256 and a lane failure limit of 2, and no flit layer, so the lanes carry
filler only. There a lane that dies in ACTIVE is reported about 270 cycles
later, and the link is back in ACTIVE about 1,490 cycles after the lane died.
