Design review
=============

The architecture was reviewed before design work started, against the
requirements and the plan alone. Each finding below was shown with a concrete
case and the plan was changed as given. A second reading of the plan
added cases R1 to R6. The last column names the test or run that covers each
row. Where a test at the top level does not exist yet, the row says so. This
page records no test results; the README lists them.

Unit tests are named as ``file::pytest function (cocotb test)``.

Findings of the review
----------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The receiver repeats its nak in every flit until the named flit comes
       back, about 24 flits. A sender that rewinds on each copy sends the flit
       24 times, makes everything behind it late and soon hits the replay
       limit. If each rewind restarts the read pipeline the flit never leaves.
     - serious
     - A nak id in the header toggles for every new nak, and the sender acts
       once per id. Replays are counted as started, not as naks seen. The
       replay timer covers a missed id change.
     - ``dv/unit/replay/test_replay.py::test_replay`` (``single_errors``,
       ``replay_fails_again``, ``replay_fails_again_idle``),
       ``dv/top/test_top_errors.py::test_top_crc_single``, and ``make model``
       ("Replay protocol models"). No late deterministic message under one
       error: ``dv/unit/det/test_det.py::test_det`` (``det_shared_clock``,
       model link with replays). At the top level
       ``dv/top/test_top_det.py::test_top_det_load_16`` (one CRC error per
       1,000 words each way, one replay each, no late message) and
       ``test_top_det_corner[seq_wrap_replay]``.
   * - 2
     - Two writes from the host with one ID become two AXI IDs at the far
       side when the tag is used as the ID. The far memory completes them in
       either order and the address keeps the older data.
     - serious
     - AW and AR carry the host ID and the master side issues with it. A
       per-ID queue of tags maps responses back.
     - ``dv/top/test_top_axi.py::test_top_axi_same_id``,
       ``dv/unit/axi_slave/test_axi_slave.py::test_axi_slave``
       (``same_id_same_address``)
   * - 3
     - A legal 256-byte burst of 32 narrow beats does not fit a reorder entry
       of four full beats, and 256 one-byte write beats would need 16 KB of W
       buffer.
     - serious
     - Only active bytes travel and are stored, at most 16 slots a burst.
       Buffers are indexed by byte offset and byte lanes are rebuilt from
       address, size and burst type.
     - ``dv/top/test_top_axi.py::test_top_axi_narrow``,
       ``dv/unit/axi_master/test_axi_master.py::test_axi_master``
       (``every_size_and_burst``)
   * - 4
     - With two words of skew in one direction only, deskew delays one path
       by two cycles and the offset estimate is a full cycle off. A PHY gap
       between stamp and wire adds another cycle to one side.
     - serious
     - The send stamp is taken when the PHY takes the first word and sent in
       the next time flit. The receive stamp is the arrival on the earliest
       lane.
     - The lane units provide both stamps (``dv/unit/lane/test_lane.py``).
       ``dv/unit/time/test_time.py::test_time`` (``lock_100ppm``) runs the
       exchange with two cycles of one-sided deskew wait and PHY gaps.
       ``dv/top/test_top_det.py::test_top_time_hold`` (skew in one direction
       only, clocks 100 ppm apart) at the top level.
   * - 5
     - With a shared clock the locked offset sits near zero, so servo noise
       moves releases between L and L+1. A launch time truncated to the
       field can release a message a cycle early.
     - serious
     - Exact stamps (row 4) and a servo dead band below half a cycle hold the
       offset still. The launch time is rounded up.
     - ``dv/unit/time/test_time.py::test_time`` (``lock_shared_clock``,
       offset exactly 0) and ``dv/unit/det/test_det.py::test_det``
       (``det_shared_clock``, 10,000 messages, one latency). The top-level
       target run is ``dv/top/test_top_det.py::test_top_det_load_16`` (full
       random load, maximum skew, spaced CRC errors at one per 500 flits).
       Errors at fully random positions make a few messages late
       (``test_top_det_load_clustered``, README known issues).
   * - 6
     - After a reset of die A, die B returns its full buffer sizes as
       credits while its W buffer and a stalled stream buffer are still
       occupied, so A sends into space that is not free.
     - serious
     - After link initialisation the receiver returns credits for free
       entries only, and occupied entries return theirs as they drain.
       Partly unpacked messages are dropped and a started W burst ends with
       all strobes low.
     - ``dv/unit/credit/test_credit.py::test_credit``
       (``link_init_occupied``, ``flush_in_traffic``),
       ``dv/top/test_top_errors.py::test_top_reset_a`` and
       ``test_top_reset_b``. A stalled stream consumer at the reset is
       covered only by ``dv/unit/stream/test_stream.py::test_stream``
       (``stalled_master_fills_buffer``, ``flush_under_traffic``).
   * - 7
     - A step back of the time counter holds pending deterministic messages
       while new ones arrive and the release buffer overflows. A step forward
       releases several at once without a late flag. A message held through a
       long retrain compares as a future time after the launch field wraps.
     - serious
     - Deadlines are kept on a monotonic time base that never steps. A
       message delivered after its deadline is flagged late, and the sender
       sets the late bit on one whose release time has passed. The port
       accepts only while ACTIVE and locked.
     - The late bit on send and replay is covered by
       ``dv/unit/replay/test_replay.py::test_replay`` (``late_bit``), late
       paths of the release buffer by ``dv/unit/det/test_det.py::test_det``
       (``det_late_paths``), events across steps by
       ``dv/unit/time/test_time.py::test_time`` (``events_across_steps``).
       At the top level ``dv/top/test_top_det.py::test_top_time_step_events``
       and ``test_top_det_corner[lane_fail_det_pending]``.
   * - 8
     - A remote write to the time-step control is resent after its reply is
       lost and the far die steps twice. A remote clear-on-read loses counts
       the same way.
     - serious
     - A one-bit request tag. The responder keeps the last tag and reply and
       answers a repeat from the store.
     - ``dv/unit/link/test_sideband.py::test_sideband``
       (``lost_reply_runs_once``)
   * - 9
     - Three deterministic messages accepted back to back wait for three
       reserved slots, and a replay of other traffic lets six reserved slots
       pass unused, so the backlog never drains at full rate.
     - serious
     - The port takes at most one message per four flit times, and a waiting
       message takes slot 14 of any sequenced flit. Slot 14 stays reserved in
       every fourth flit.
     - Slot 14 handling in ``dv/unit/packer/test_packer.py::test_packer``
       (``slot14_reserved_and_taken``), the port rate limit in
       ``dv/unit/det/test_det.py::test_det`` (``det_rate_limit``), and
       ``dv/top/test_top_det.py::test_top_det_load_16`` at the top level.
   * - 10
     - At 8 lanes a flit takes four cycles, the reserved-slot wait grows to
       16 cycles and one replay needs about 99 cycles, more than L = 96.
     - serious
     - With row 9 the wait is one flit time. The specification gives the
       8-lane budget.
     - ``dv/unit/packer/test_packer.py::test_packer`` (``eight_lanes``, a
       message waits at most 3 cycles at 8 lanes) and
       ``dv/top/test_top_det.py::test_top_det_load_8`` (8 lanes after lane
       failures, CRC errors, L = 96, no late message).
   * - 11
     - Unaligned 256-byte writes carry two strobe slots each, and with reads
       in the same mix payload falls to 85.8% of raw.
     - serious
     - AW carries the first and last byte offsets, and strobe slots travel
       only for strobes that are not one contiguous range.
     - ``dv/top/test_top_axi.py::test_top_axi_strobes`` for the rule.
       ``dv/top/test_top_lanes.py::test_lanes_efficiency`` measures both
       mixes (README measured results).
   * - 12
     - One return field a flit shared by eight classes adds up to 7 flits to
       the 55-cycle credit round trip, so a 256-slot W buffer covers only 57
       cycles and writes run at about 82% of the port rate.
     - serious
     - The return goes to the class with the most units waiting. Buffers
       cover at least 70 cycles, the W buffer holds 320 slots, and the
       specification states the measured round trip.
     - ``dv/unit/credit/test_credit.py::test_credit``
       (``most_waiting_offer``), ``dv/top/test_top_rate.py``
       (``test_top_write_bandwidth``, ``test_top_read_bandwidth``,
       ``test_top_stream_rate``) and
       ``dv/top/test_top_det.py::test_top_write_rate``.
   * - 13
     - The 32-entry release buffer exceeds 4,096 bits and becomes a
       single-port RAM, where a release read on an exact cycle can meet an
       arrival write, and the receive path cannot stall.
     - minor
     - The head entry is prefetched into flops.
     - ``dv/unit/det/test_det.py::test_det`` (``det_l255_full_rate``).

Cases of the second reading
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Markers carry no protection. At one error per 500 flits a marker is
       hit about every 0.8 ms, and if one bad marker fails a lane, three hits
       use up both spares and drop a healthy link to 8 lanes.
     - serious
     - A lane fails only after ``cfg_lane_fail_limit`` bad markers in a row
       (3 by default). Alignment and reseeding go on from the expected marker
       position, and each bad marker is counted.
     - ``dv/unit/lane/test_lane.py::test_lane`` (``lane_marker_errors``),
       ``dv/top/test_top_lanes.py::test_lanes_marker_errors``
   * - R2
     - Die B resets while die A's AW queue holds an AW with only part of its
       W data. A new burst after training is matched to the old AW, so wrong
       data reach its address and every later write is shifted.
     - serious
     - At a link flush the master side keeps queued AWs whose W data is
       complete, discards the first incomplete one with everything behind it
       and its data, and ends issued bursts with strobes low, so new W data
       start at a burst boundary.
     - ``dv/unit/axi_master/test_axi_master.py::test_axi_master``
       (``flush_case_two``, ``flush_random``)
   * - R3
     - After a reset of die B alone its request tag restarts, and if its
       first request reuses the tag of its last one before the reset, die A
       answers from its store and never runs it. About half of all resets
       would hang or take a stale reply.
     - serious
     - The SBINIT request has no tag and can be repeated. Entering SBINIT, or
       receiving its request, restarts the tags and empties the stores on both
       dies.
     - ``dv/unit/link/test_sideband.py::test_sideband``
       (``reset_one_side_restarts_tags``, ``resend_after_restart_not_run_again``)
   * - R4
     - A deterministic message sent on time and replayed after a long repair
       keeps late = 0. Its launch field has wrapped, so the receiver reads
       the deadline as 484 ns ahead, holds it another 161 cycles and
       delivers it as on time.
     - serious
     - The replay unit keeps the full deadline of each stored flit beside the
       RAM and sets the late bit again whenever the flit leaves.
     - ``dv/unit/replay/test_replay.py::test_replay`` (``late_bit``) and
       ``dv/unit/det/test_det.py::test_det`` (``det_late_paths``), and
       ``dv/top/test_top_det.py::test_top_det_corner[lane_fail_det_pending]``
       end to end through a lane repair.
   * - R5
     - Software steps the master's time by 1,000 ns. Until the slave follows,
       messages are launched 1,000 ns ahead of the slave's clock, wait 429
       cycles instead of 96 without a late flag and can overflow the release
       buffer. A step back releases messages early.
     - serious
     - Launch stamps and deadlines use the monotonic base, which the servo
       keeps in step across the dies and which is never stepped after lock.
       Set and step act only on an offset added for the visible time.
     - ``dv/unit/time/test_time.py::test_time`` (``master_step``: the step
       reaches the slave's visible time and the monotonic base does not
       move), and ``dv/top/test_top_det.py::test_top_time_step_events``
       with messages pending at the top level.
   * - R6
     - Each time flit carries the departure stamp of the one before. When one
       time flit is damaged, the next exchange pairs a departure and an
       arrival of different flits, and the offset is off by 128 cycles.
     - serious
     - Time flits are numbered and each stamp carries the number of its
       flit, so a set of stamps is used only when all numbers match.
     - ``dv/unit/time/test_time.py::test_time`` (``lost_time_flit``).

Review of the flit organisation by source and of the release field
------------------------------------------------------------------

Runs typed by source, the self-describing response stream, the wide W and
response ports, the release time in the header, the commit of L on the
sending die and the registered ``rp_flit_ready`` were reviewed against the
requirements and the changed rules alone, before their RTL. The review
worked split response runs, replays from the middle of a run, flushes,
reserved slots inside runs, commits of L in both directions and the one-replay
budget at both lane counts. The six findings are below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - L is 255 and a message is accepted with release 255. Commits to 100
       and then 32 one cycle apart open the port after 69 cycles under a
       plain L1 - L2 hold, and the next message is due at 188, behind the
       first in the release FIFO, so it leaves 68 cycles late.
     - serious
     - The send queue keeps the release time of the last message it took and
       accepts a new one only when its release is at least 8 cycles later
       (16 at 8 lanes). This replaces the hold.
     - ``dv/unit/det/test_det.py::test_det`` (``det_commit_burst``) and
       ``dv/top/test_top_det.py::test_top_det_commit[det_commit_back_to_back]``.
   * - F2
     - A descriptor with a follow count of 9 and two of its data slots leave
       just before the link is lost. If the master side still offers the
       other seven data slots after the flush, the far side parses the first
       as a descriptor, makes false entries for live tags and leaves a read
       without RLAST.
     - serious
     - On ``ls_flush`` the master side drops every queued response slot and
       the data still owed to a descriptor, and drops the AXI responses of
       transactions issued before the flush. The slave side ends every
       outstanding tag with SLVERR.
     - ``dv/unit/axi_master/test_axi_master.py::test_axi_master``
       (``flush_between_descriptor_and_data``) and
       ``dv/unit/axi_slave/test_axi_slave.py::test_axi_slave``
       (``flush_mid_response``), and at the top level
       ``dv/top/test_top_link_window.py::test_top_window_link_lost[read_reset_requester]``.
   * - F3
     - A message is held through a 1,000-cycle repair and arrives 2,800 ns
       after its release time, outside the recovery window of the 16-bit
       field, and would be held another 431 cycles without a late flag.
     - serious
     - Already the rule: the replay unit sets the late bit from the full
       deadline on every send, so such a message arrives flagged late and is
       released at once.
     - ``dv/top/test_top_det.py::test_top_det_corner[lane_fail_det_pending]``
       (held messages come out flagged late and counted).
   * - F4
     - After a 255 to 32 commit a blocked source offers every cycle. Messages
       taken in consecutive cycles would queue behind one slot 14 a flit, and
       two releases one cycle apart can share a receiver cycle at 100 ppm.
     - serious
     - Covered by the send queue's rate of one message per four flit times
       and the floor of F1, which keep releases at least 8 cycles apart.
     - ``dv/top/test_top_det.py::test_top_det_commit[det_commit_ppm]``.
   * - F5
     - If link initialisation cleared the receiver's response count while the
       sender replays a flit that continues a descriptor's data, the first
       data slot would be parsed as a descriptor.
     - minor
     - The count is cleared exactly when the expected sequence number is
       reset (flush, and link initialisation after a full training). A
       retrain keeps it.
     - ``dv/top/test_top_link_window.py::test_top_window_link_kept``
       (repair, degrade and retrains placed right after a flit that leaves an
       R descriptor's data owed).
   * - F6
     - At 8 lanes a flit handed over in the cycle a nak arrives could go out
       ahead of the replay and push the first replayed beat past 6 cycles.
     - minor
     - Such a flit is written to the replay RAM and goes out in its turn
       within the replay.
     - ``dv/unit/replay/test_replay.py::test_replay`` (``nak_offsets_16``,
       ``nak_offsets_8``). The 8-lane restart misses 6 cycles (README known
       issues).

Review of the register window tags
----------------------------------

A register request given up after five sends used to toggle the one-bit tag,
so the far die could answer the next request from the stored reply of an older
one. The proposed fix (a 4-bit register tag that steps on each first send, and
at most seven give-ups in a row) was reviewed against the requirements and the
changed rules alone, before its RTL. The review worked lost requests and
replies, late replies, crossing resends, resets and SBINIT in mid-request, tag
wrap and the two channels sharing the line. The four findings are below. The
cases named are in ``dv/unit/link/test_sideband_window.py::test_sideband_window``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - The far die leaves SBINIT while its last SBINIT request is still on the
       line and runs a new request of ours on its emptied store. That SBINIT
       request then reaches us, fails the request and restarts our tag, so our
       next request carries the tag the far die has just stored and is answered
       with the wrong reply.
     - serious
     - Receiving an SBINIT request keeps the register tag, and the request it
       fails counts as a give-up. Not adopted: an SBINIT tag that would stop a
       resend sent before the SBINIT from running a second time on the emptied
       store. That limit is stated in the link specification and listed in the
       README.
     - ``far_sbinit_after_far_session_opened``, and ``make formal``
       (sideband proof, which fails on a copy with the old tag restart).
   * - S2
     - Seven give-ups in a row during a burst of sideband errors would close
       the register window until a reset, because nothing else makes a die
       enter SBINIT while training is idle.
     - serious
     - While seven give-ups stand, the next request is replaced by a flush,
       which the far die always runs. It empties the far store and its reply
       clears the count.
     - ``seven_give_ups_send_flush``,
       ``dv/top/test_top_det.py::test_top_remote_registers_giveup``.
   * - S3
     - A reply waiting behind a training frame when the far store is emptied
       is sent later and can match our next request.
     - serious
     - Emptying a store drops its unsent reply, and a request matches replies
       only from its first send on.
     - ``queued_reply_dropped_with_store``, ``flush_drops_queued_reply``.
   * - S4
     - The rules did not say whether a request accepted while the session is
       closed is given up, or whether it counts toward the seven.
     - minor
     - The resend timer starts at the first send. An unsent request waits for
       the session and is never given up.
     - ``unsent_request_waits_for_session``.

Review of the paired planning decisions
---------------------------------------

The planner change that lets one decision place a lead run and a second run
behind it was reviewed against the flit format and packing specifications
and the new planning rules alone, before its RTL. It was built first as a
general second run and shipped as a control run ahead of a flit's first run
(packer design, Planner). The review worked three runs in every flit, a
source running dry, slot 14 claimed late at both lane counts, credit
returning in a run, flushes with two flits planned, link initialisation and
``ls_active`` low between decisions. P1 to P5 are the findings, and P6 was
found afterwards by a new unit test.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - At 8 lanes a flit whose third run can be filled only a cycle after its
       second decision (slots arriving in h+3 after the flit ahead left in h)
       takes a third decision, is offered from h+5 and leaves in h+8. A
       message that claimed it in h+1 waits 7 cycles against 4.
     - serious
     - At 8 lanes a flit is closed by any decision two or more cycles after
       the last sequenced hand-over, so it never waits for slots that would
       make it miss the next hand-over (packing specification, Arbitration).
       The same close at 16 lanes, at the decision in the cycle the flit
       ahead leaves, was tried and dropped: without a second run per decision
       it sent short flits and lowered ``test_lanes_efficiency[mixed]`` to
       82.6%.
     - Assertion ``a_eight_lane_deadline`` in ``abd_packer_chk``, and
       ``dv/unit/packer/test_packer.py::test_packer`` (``eight_lanes``,
       ``eight_lanes_bursty``). No test produced the late third decision
       itself: with the close removed, ``eight_lanes_bursty`` still passed.
   * - P2
     - The credit the planner works from was written as ``cr_avail`` of the
       previous cycle less the flits planned and not handed over. A flit
       handed over in the previous cycle is in neither, so a model following
       the text would place its units twice.
     - minor
     - The text now subtracts every flit whose use that ``cr_avail`` value
       does not yet show, which is what the planner does (``held_reg`` drops
       a hand-over one cycle late, with ``credit_reg``). No RTL change.
     - Assertion ``a_held`` in ``abd_packer_chk``, the credit model of
       ``test_packer`` (``credits_tight``, ``random_traffic``).
   * - P3
     - After a retrain from 16 to 8 lanes up to two flits planned at 16 lanes
       are handed over at 8 lanes. They have no tentative slot 14, so a
       message that comes while they leave waits up to 7 cycles.
     - minor
     - None in the RTL: the case needs a lane failure and a message in the
       few cycles after the retrain, and the replay that follows a retrain
       delays messages anyway. The packing specification states that the
       8-lane bound holds once the first flit planned at 8 lanes is handed
       over.
     - Not covered by a test.
   * - P4
     - At 8 lanes the tentative slot 14 can be a run of its own (W 0 to 9,
       response 10 to 13, stream 2 at 14). When a message takes the slot,
       ``b1`` is already 14 and the run keeps the type stream 2 while holding
       no slot, which the rule "a run that is not used has type idle" does
       not allow.
     - minor
     - None in the RTL (changing the type of an offered flit would need the
       offer-stability check relaxed). The packing specification says that a
       run emptied this way keeps its type, and the receiver takes runs by
       their bounds, so it reads no slot from it.
     - ``test_packer`` decoder, which takes runs by their bounds
       (``eight_lanes``, ``eight_lanes_bursty``).
   * - P5
     - The rules did not say whether a message accepted in a decision cycle
       already claims the flit of that decision.
     - minor
     - The planner counts a message as waiting from the cycle after it is
       accepted. In the acceptance cycle it goes only into a flit whose slot
       14 is already free, as the packing specification now says.
     - ``test_packer`` (``latency``, ``slot14_reserved_and_taken``).
   * - P6
     - A message placed into a flit register in the same cycle as the first
       run of a new flit is written there saw the tentative-slot flag left by
       the register's previous flit, and the payload count of the flit came
       out one low (14 reported, 15 carried). Found by ``eight_lanes`` after
       the change and by ``eight_lanes_bursty`` on the previous planner too.
     - minor
     - The out stage ignores the old tentative flag of a register that a run
       is written into in the same cycle, for the payload count and for the
       release of the tentative slot.
     - ``test_packer`` (``eight_lanes``, ``eight_lanes_bursty``).

Review of the response error state of the AXI slave side
---------------------------------------------------------

An R descriptor whose follow count did not match its data was flagged, but
only the reads the bridge was sure of ended with SLVERR. The rule that
replaced it, a response error state from the first malformed descriptor to
the next flush, was reviewed against the requirements and the rule alone
before its RTL. A1 is the weakness itself and A2 to A6 the findings of that
review. The fix of A3 takes the link down on ``as_rsp_err``. At the top level
``dv/top/test_top_faults.py::test_top_rsp_malformed`` corrupts the follow
count of an R descriptor on the far die's packer port and checks that no
read returns OKAY with data the far die did not send for it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - An R descriptor's follow count is wrong. The receive check splits the
       response stream by that count, so behind the descriptor R data is
       taken for descriptors and descriptors for R data. The bridge ended
       only the reads it was sure of with SLVERR, and the other reads of the
       descriptor, or reads completed by data parsed as a descriptor, could
       return wrong data with OKAY. A count too large swallowed later
       descriptors, whose reads then never completed.
     - serious
     - The bridge stops using the response stream at the first malformed
       descriptor (AXI slave specification, Malformed R descriptors). A read
       whose data all arrived ahead of it, and a write whose B entry did, end
       normally, and every other outstanding or new request ends with SLVERR
       until ``ls_flush``. Later slots are dropped with their credits
       returned. B descriptors wait for every R descriptor ahead of them to
       be checked. ``as_rsp_err`` pulses once.
     - ``dv/unit/axi_slave/test_axi_slave.py::test_axi_slave``
       (``malformed_follow``, ``malformed_first``, ``malformed_mid_stream``,
       ``malformed_flit_boundary``, slot classes from the receive check's
       parse of the true stream), and at the top level
       ``dv/top/test_top_faults.py::test_top_rsp_malformed``.
   * - A2
     - A descriptor of twelve single-slot reads with a follow count of 10
       arrives in one flit. The first read has all its data at the first
       entry and leaves with OKAY, and the count is found short eleven
       cycles later at the last entry, when the read can no longer be ended
       with SLVERR.
     - serious
     - A read completed by a record of the descriptor being unpacked is held
       in a 64-bit mask until the descriptor's last entry has been checked,
       and a good verdict releases it. At most eleven cycles, none for
       256-byte reads.
     - ``malformed_held`` in ``test_axi_slave``, assertion "held read
       released before its descriptor was checked" in
       ``abd_axi_slave_reorder_chk``.
   * - A3
     - After a wrong follow count the receive check classes a response-run
       slot at a descriptor position whose type is neither 3 nor 4 as idle.
       The slot never reaches the bridge and its credit is never returned.
       A far master that keeps miscounting, for example sending each
       256-byte burst as a descriptor with a follow count of 6 and 16 data
       slots, loses 10 units a burst and uses up the 448 response units
       after about 45 bursts. It then holds ``m_axi_rready`` low with reads
       outstanding, and only a reset of one die ends the error state. A
       retrain does not.
     - serious
     - The link unit takes the link down on ``as_rsp_err`` in ACTIVE and
       RETRAIN as on a far SBINIT request: RESET and ``ls_flush`` in the
       next cycle, then SBINIT, whose request takes the far die through
       RESET and its own ``ls_flush``. The flush restores the credits, frees
       the far master and ends the error state, and AXI reopens after one
       training without software. In other states the pulse is ignored. No
       retrain or training failure is counted (link specification, Link
       loss, far reset and failure). Assertion ``a_rsp_err_restart`` in
       ``abd_ltsm_chk``.
     - ``dv/unit/link/test_link_events.py::test_link_events``
       (``response_error_takes_link_down``,
       ``response_error_ignored_in_failed``),
       ``dv/unit/link/test_link_lanes.py::test_link_lanes``
       (``response_error_through_lane_units``), and at the top level
       ``dv/top/test_top_faults.py::test_top_rsp_malformed`` (both dies lose
       the link and train again, and the new link answers normally).
   * - A4
     - The last entry of a malformed descriptor is checked in the cycle of
       ``ls_flush``, or a descriptor received before the flush is checked
       after it, and the new link comes up with every request refused.
     - minor
     - ``ls_flush`` wins in its own cycle (no ``as_rsp_err``, no arming), and
       the flush empties the descriptor queues with the staging buffer, so
       nothing received before it is checked after it.
     - ``malformed_at_flush`` in ``test_axi_slave`` (flush driven in the
       cycle of the check, no ``as_rsp_err``, normal traffic after it).
   * - A5
     - An AW accepted before the error state whose W burst is still arriving
       is neither queued for the packer nor new, and the rule did not say
       whether it is sent.
     - minor
     - It is not sent. Entering the state marks every write without a B
       entry with an error, and the write buffer drops a burst whose tag is
       marked when its last beat arrives, as after a flush. A burst that was
       complete before is still sent.
     - Not checked. The testbench accepts both for a request ended by the
       error state.
   * - A6
     - The AXI slave specification said that the other reads of a malformed
       descriptor end normally and that ``as_rsp_err`` pulses for every
       malformed descriptor, and the register page counted malformed
       descriptors received, so a model written from them fails on the
       second one.
     - minor
     - The AXI slave specification gives the new rule and one pulse per
       entry into the state. The register page defines ``STAT_RSP_ERR`` as
       one count per entry into the response error state, that is the
       first malformed descriptor since reset or the last flush, and says
       that the link then trains again from SBINIT.
     - ``dv/unit/axi_slave/test_axi_slave.py::test_axi_slave``
       (``malformed_mid_stream``, ``malformed_held``: one ``as_rsp_err``
       per entry into the state) and
       ``dv/unit/regs/test_regs.py::test_regs`` (each ``ev_rsp_err`` pulse
       counts one in ``STAT_RSP_ERR``). No test reads ``STAT_RSP_ERR``
       after two malformed descriptors between two adapters.

Review of the register window sessions and the link refusals
-------------------------------------------------------------

Three weaknesses of the link unit were fixed at their cause: a register
resend that could run again on the far die's new session, a training reply
sent after its store was emptied, and a software retrain request dropped
without a trace outside ACTIVE. The changed rules (session numbers with a
refusal, the training reply drop and the refused retrain pulse) were reviewed
against the link specification alone, before the RTL of the session rule. The
review worked resends across a far SBINIT, lost SBINIT messages, resets of
either die, flushes with a stale stamp, tag wrap, late refusals and retrain
requests in every state. The rows W1 to W3 are the weaknesses and L1 to L3 the
findings of that review. The cases named are in
``dv/unit/link/test_sideband_window.py::test_sideband_window_session`` and
``dv/unit/link/test_link_events.py::test_link_events``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - A write runs on the far die and its reply is lost. The resend is on the
       line when the far die enters SBINIT, and the far session opens again
       before it arrives. The resend finds the emptied store and runs a
       second time, although the requester has already ended the write with
       an error.
     - serious
     - Register requests carry a 4-bit stamp of the far die's session number,
       taken at the first send. The responder runs only its own number and
       refuses any other with a refusal that carries its number, which ends
       the request with an error and tells the requester the new number.
     - ``resend_across_far_sbinit_refused``,
       ``stale_session_refused_and_learned``, and ``make formal`` (sideband
       proof, which lets the session open at will and fails on a copy of the
       RTL without the stamp compare). At the top level
       ``dv/top/test_top_faults.py::test_top_remote_clear_across_sbinit``
       sends a remote ``STAT_CLEAR`` whose resend is in flight across the far
       die's SBINIT and checks that it ends with an error and clears once.
       Between two adapters the resend always reaches the far die while it
       is still in SBINIT, so that test also passes without the fix.
   * - W2
     - A test, map or aligned reply waits in the training reply slot behind a
       frame when the die enters SBINIT, and is sent afterwards. It can carry
       the tag of the far die's first training request after its own restart
       and answer it.
     - serious
     - Emptying the training store also drops a test, map or aligned reply
       that has not started on the line. An SBINIT reply or an error message
       is kept.
     - ``waiting_reply_dropped_with_training_store``, and the checker
       assertion ``a_stale_rsp_dropped``.
   * - W3
     - Software writes CTRL[1] while the link is in RETRAIN or training. The
       request is ignored and nothing shows it, so STAT_RETRAIN_DROP stays 0.
     - minor
     - ``ev_retrain_drop`` pulses once for every cycle of
       ``cfg_retrain_req`` that does not lead into RETRAIN, and the
       registers count it.
     - ``retrain_request_refused_outside_active``, the checker assertion
       ``a_retrain_refused``,
       ``dv/unit/regs/test_regs.py::test_regs``
       (``drop_counters_and_response_error_irq``), and at the top level
       ``dv/top/test_top_faults.py::test_top_retrain_outside_active``.
   * - L1
     - The session number restarts at reset. The far die in session 1 runs a
       write whose reply is lost, is reset, enters SBINIT in session 1 again
       and opens its session before the resend arrives, which then runs a
       second time.
     - serious
     - A die serves the register window only after it has heard an SBINIT
       request or reply of the far die since its reset. Every copy that
       arrives after that message was first sent after it, because the line
       keeps order and the far die's SBINIT messages end its sent request.
     - ``resend_across_far_reset_dropped``, and ``make formal`` (sideband
       proof with resets of our die at any time, which fails on a copy of
       the RTL without the heard check).
   * - L2
     - The rules did not say where an SBINIT reply goes when the reply slot
       holds a kept SBINIT reply or an error message, for example in FAILED
       with the error message waiting.
     - minor
     - Such an SBINIT reply is dropped, as any reply that finds the slot
       taken, and the far die resends its SBINIT request one resend period
       later. Stated in the link specification.
     - ``sbinit_reply_dropped_behind_error_message`` (the error message
       case; the case of a kept SBINIT reply needs two SBINIT requests less
       than a frame apart, which the line cannot carry, and has no test).
   * - L3
     - The register page counted a CTRL[1] write "while the link is not in
       ACTIVE", but the link decides in the cycle of the pulse, one cycle
       after the access phase. A lane failure in the access cycle takes the
       link to RETRAIN in the pulse cycle, so the write is refused while the
       register page says it was made in ACTIVE.
     - minor
     - The register page now says that the state in the cycle of the
       ``cfg_retrain_req`` pulse decides.
     - ``retrain_request_refused_outside_active`` (request in RETRAIN), and
       the checker assertion ``a_retrain_refused``, which states the rule
       cycle by cycle.

Review of the beat labelling at the lane receiver
-------------------------------------------------

A top-level test found that one bit error in a filler word made the lane
receiver deliver it as a beat, so the alternation of first and second beats
was off by one until the next marker. Each beat carries the CRC of its own
half, so every mispaired flit passed both CRCs and its header was taken from
slot data. Two rule changes were reviewed against the requirements and the
changed rules alone, before their RTL. The first, a complemented CRC on the
second beat with pairing by CRC class, was dropped after its review (rows C1
to C3). The second, labelling each beat by its position in its flit slot,
was adopted (rows C4 to C8). A lone second beat behind a filler first beat
(C9) was fixed later, and its rule was reviewed the same way (C10, C11).

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - With beats paired by CRC class, a first beat held while the next two
       beats are damaged pairs with the second beat of a later flit, and the
       mixed flit is accepted.
     - serious
     - The CRC change was not adopted. Beats are labelled by slot position
       instead (C4).
     - Not applicable.
   * - C2
     - Without pairing by CRC class, a complemented second CRC turns every
       flit up to the next marker into a CRC error after one damaged filler
       word, which costs more than the one replay that L covers.
     - serious
     - As C1.
     - Not applicable.
   * - C3
     - At 8 lanes an all-zero half beat of a real flit would be dropped as
       filler if filler were decided per word.
     - serious
     - Not a fault of the design. At 8 lanes the receiver pairs words into
       beats by their count from the marker and drops a beat only when both
       words are zero.
     - ``dv/unit/lane/test_lane.py::test_lane`` (``lane_filler_error`` at 8
       lanes).
   * - C4
     - One damaged filler word shifts the beat labels until the next marker,
       and mispaired flits pass both CRCs.
     - serious
     - Each beat is labelled first or second by its position in its flit
       slot, counted from the marker with filler words included. A damaged
       filler word costs only its own slot.
     - ``lane_filler_error`` (both positions, 16 and 8 lanes),
       ``dv/top/test_top_det.py::test_top_det_filler_error``.
   * - C5
     - A lone second beat (its slot's first beat was filler) completes a
       first beat that the receive check still holds from another slot.
     - serious
     - Delivery restarts with a first beat whenever the receiver enters DATA
       mode, and a second beat is delivered only behind the first beat of its
       own slot (C9).
     - As C9.
   * - C6
     - A marker period that is not a whole number of slots leaves a partial
       slot before the marker.
     - minor
     - Not a fault. The period has its two low bits cleared, so every frame
       is a whole number of slots at both widths.
     - Not applicable.
   * - C7
     - A filler word with four particular bit errors passes the CRC. If it
       follows a first beat whose second went out as filler, the flit is
       accepted with a wrong second half.
     - minor
     - Fixed by C9. The damaged word is dropped at the lane receiver and
       never reaches the receive check.
     - As C9.
   * - C8
     - The rules did not say whether a first beat replaced by the next first
       beat starts a nak when its CRC is bad.
     - minor
     - Already the rule of the receive check (replay specification): a held
       first beat replaced by the next first beat is dropped with no event.
     - No check counts it. In ``test_top_det_filler_error`` three damaged
       filler words started no nak (three naks for the three flits the test
       damages).
   * - C9
     - Inside a data frame the lane receiver delivers a second beat whose
       first beat was filler, and the receive check pairs it with a first
       beat held from an earlier slot whose own second beat went out as
       filler. A filler word with four particular bit errors passes the CRC
       of the second half, so the mixed flit can be accepted.
     - serious
     - The lane receiver delivers a second beat only behind the first beat
       of its own slot. A second beat that is not filler and follows a filler
       first beat is dropped and gives one ``ev_beat_drop`` pulse, counted in
       ``STAT_BEAT_DROP`` (lanes specification, Lane receive).
     - ``dv/unit/lane/test_lane.py::test_lane`` (``lane_filler_first_beat``,
       forced filler first beat with a valid second beat at 16 and 8 lanes,
       and ``lane_filler_error``, a damaged second filler word dropped and
       counted), assertions ``a_second_after_first`` and ``a_drop_exact`` in
       ``abd_lane_rx_chk``, and at the top level
       ``dv/top/test_top_faults.py::test_top_lone_second_beat``.
   * - C10
     - The lanes specification still described a damaged second filler word
       as a stray second beat delivered to the receive check, and its Signals
       table had no ``ev_beat_drop``, so a model written from it expects a
       beat that the receiver no longer gives.
     - minor
     - The Lane receive section, the errors table, the Reset section and the
       Signals table give the new rule, ``ev_beat_drop`` and its timing of 3
       cycles after the last word of the beat on the latest lane. The receive
       check keeps dropping a second beat without a first as a defence.
     - ``lane_filler_error`` and ``lane_filler_first_beat`` check every pulse
       against the specification's timing.
   * - C11
     - At 8 lanes the receiver can enter DATA between the two words of a
       first beat, and the rule did not say which words decide that the first
       beat was filler.
     - minor
     - Every word of the first beat is tested, in ALIGN mode as in DATA
       mode, so a slot that starts in ALIGN with filler and ends in DATA with
       a non-filler second beat gives one pulse.
     - ``dv/unit/lane/test_lane.py::test_lane``
       (``lane_entry_between_beats``, entry between the two words of the
       first beat at 8 lanes and between the beats at 16 and 8 lanes, each
       with a filler and with a real first beat), and ``a_drop_exact`` in
       ``abd_lane_rx_chk`` in every lane test.

Review of the packing-rate revision
-----------------------------------

The packer revision that plans every flit of up to three runs within one flit
time (architecture, section Packing rate) was reviewed against the packing
specification and the packer design page before its RTL. The review worked
a deterministic message arriving while the flit ahead waits for hand-over,
credit held and returned a unit at a time, the 8-lane schedule and the
payload budget at the full deterministic rate. Rows 14 to 17 continue the
numbering of the first review, and the plan was changed as given in each.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 14
     - At 16 lanes the next flit is planned while a flit waits for hand-over.
       When the waiting flit ends with the first slot of a stream 1 message
       and slots 1 to 3 of that message are already planned into the next
       flit, a deterministic message that takes slot 14 pushes slot 0 into a
       later flit, behind its own successors. The receiver assembles the
       message from the wrong slots, every later stream 1 message is shifted
       and the message is never charged. An R descriptor or an AW in slot 14
       sends its R data or W data to the wrong request in the same way.
     - serious
     - No tentative slot at 16 lanes. Whether a flit leaves slot 14 free is
       settled when it opens: every reserved flit does, and so does a flit
       opened while a message waits (packing specification, Slot 14). The
       tentative slot stays at 8 lanes, where the next flit opens only after
       the hand-over.
     - ``dv/unit/packer/test_packer_review.py::test_packer_review``
       (``slot14_message_behind_waiting_flit``, messages accepted in both
       cycles of a flit time while slot 14 of the waiting flit is a stream
       message start, an R descriptor, an AW or a run of its own, with the
       far side assembling every message and an offered flit never giving up
       its slot 14 at 16 lanes), and at the top level
       ``dv/top/test_top_det.py::test_top_det_load_16`` with the 8-cycle
       hand-over bound.
   * - 15
     - The placeable count was loaded from the held credit units, which take
       the units of a decision only at the end of the cycle after it. With 2
       AW units and nothing held, the decision at h-1 places two AW, the
       count loaded for h+1 still shows two, and the decision at h+1 places
       two more on no credit. The far AW queue overflows.
     - serious
     - The count is loaded from the held units plus the units of the
       registered run record, and the previous decision is then subtracted.
       ``ls_flush`` and ``ls_link_init`` clear the run record.
     - ``test_packer_review`` (``credit_zero_one_two_units``, every class at
       zero, one and two units with returns held back and then given one
       unit at a time, ``credit_all_classes_one_unit``, and
       ``credit_after_flush``, flushes while the source places its last
       units). Its credit check fails any flit charged beyond the units that
       a decision before the hand-over could see.
   * - 16
     - At 8 lanes a flit opens after the flit ahead is handed over in h. With
       four decisions a flit, the decisions in h+3 and h+4 are offered from
       h+5 or later, so the flit misses h+4 and a message accepted in h+1
       waits 7 cycles against 4. Opening the flit earlier brings finding 14
       back at 8 lanes.
     - serious
     - The 8-lane schedule stays as it was, with two decisions of two runs
       each and the tentative slot 14.
     - ``test_packer_review`` (``handover_bound_8_lanes``,
       ``three_runs_every_flit_time_8_lanes``), and
       ``dv/unit/packer/test_packer.py::test_packer``
       (``three_runs_eight_lanes``, ``eight_lanes``).
   * - 17
     - With deterministic messages at the full rate, each message accepted
       while a flit without a reservation is the oldest not handed over takes
       that flit's slot 14. The messages land in flits 5, 9 and 13, and the
       reserved slots of flits 8, 12 and 16 go out empty, 1.5 points of raw.
       Markers, time flits and PHY gaps take another 1.1 points, which
       leaves 3 to 4.5 points for descriptors, strobes and gaps, not 6.
     - serious
     - A waiting message goes into the next reserved flit whenever that flit
       is handed over within 8 cycles of acceptance, and otherwise into a
       flit opened for it. The architecture restates the payload budget.
     - ``test_packer_review`` (``reserved_slots_at_full_rate``, every message
       checked against that rule, reserved slots sent empty counted), and
       ``dv/top/test_top_lanes.py::test_lanes_efficiency[mixed]``, which
       reports the reserved slots sent empty.

Review of the replay count through a retrain
--------------------------------------------

A top-level link test saw one burst of bit errors cost three retrains on each
die. The burst failed a lane on one die, which retrained to repair it, and
the other die came back from that retrain with its count of replays without
progress already at the limit, so its first replay asked for a second
retrain and the first die then asked for a third. The new rule restarts the
count whenever ``ls_retrain`` is high and never lets the replay that a
return starts ask for a retrain. It was reviewed against the requirements
and the changed rules alone, before its RTL. The review worked persistent
errors, a replay-limit retrain, a software retrain with replays pending, a
nak and a lost ack across a retrain, both dies retraining at once, a refused
and a timed-out retrain and a sequence-number wrap, and found them sound.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - The rule did not say what happens when a replay starts in the first
       cycle of RETRAIN with the count at the limit, so a model could pulse
       ``rp_retrain_req`` outside ACTIVE and count a refused retrain.
     - minor
     - The replay specification states that no replay starts while
       ``ls_retrain`` is high, which the design already did (a replay needs
       ``ls_active`` high and ``ls_retrain`` low).
     - ``dv/unit/replay/test_replay.py::test_replay``
       (``retrain_restarts_count``, ``nak_during_retrain``).
   * - D2
     - With ``REPLAY_LIMIT`` at 0 every replay asks for a retrain, including
       the replay that the return from a retrain starts, so the link retrains
       again in its first ACTIVE cycle and no flit gets through.
     - minor
     - The replay started by a return never pulses ``rp_retrain_req``, so a
       limit of 0 retrains at every nak or timer replay but leaves a
       replay timeout of traffic after each retrain.
     - Argued from the rule, no test with a limit of 0.
   * - D3
     - Errors that a retrain does not cure (a lane whose markers and lane
       test pass but whose data fails) retrain the link every replay limit
       times the timeout plus one retrain, for ever, with only
       ``STAT_RETRAIN`` to show it. This was so before the change too.
     - minor
     - Fixed later by the retrain limit (section Review of the retrain
       limit, row E1).
     - As E1.
   * - D4
     - A retrain that times out fails training and flushes the flit layer,
       losing the flits in flight.
     - minor
     - None. This is the link loss of the link specification, handled as
       specified for every class (outstanding slave-side requests end with
       SLVERR).
     - ``dv/top/test_top_link_window.py::test_top_window_link_lost``.
   * - D5
     - The case itself: a repair retrain during an error burst chained into
       two replay-limit retrains on each die.
     - serious
     - The count restarts while ``ls_retrain`` is high.
     - ``retrain_restarts_count`` (a retrain with the count at the limit,
       no retrain request after the return), and at the top level
       ``dv/top/test_top_link_window.py::test_top_window_link_kept``
       (``replay_limit_host_a``, ``replay_limit_host_b``), which expect
       exactly two retrains on each die.

The replay protocol itself was also checked with the Murphi models described
in the design document "Replay protocol models". They found no fault in the
rules of the architecture once its open points were settled, and the four RTL
pitfalls they showed are kept as directed cases for the replay testbench.

Review of the retrain limit
---------------------------

Row D3 above left a fault that no retrain cures (a lane whose markers and
lane test pass while its data words are corrupted) retraining the link for
ever, so AXI requests that the far die never answered waited for ever. The
first rule counted the replay unit's own retrain requests since ``A`` last
moved and took the link down at the fourth one in a row. It was reviewed
against the requirements and the rules alone, before its RTL. The review
worked a one-way fault, errors both ways, intermittent errors, lane and
software retrains in mid-sequence, meetings with the other link-down causes,
limits of 0 and 255 with the timer off, acks during a retrain, naks with
nothing outstanding and the effect on every class. E1 is the fault itself
and E2 to E15 the findings. The adopted rule counts every entry into RETRAIN
made with flits outstanding and raises ``rp_no_progress`` at
``REPLAY_LIMIT[11:8]`` (3 after reset). While it is high the link unit takes
the link down on any retrain cause other than a lane failure (replay
specification, Acting on acks and naks, and link specification, Link loss,
far reset and failure). The tests named are in
``dv/unit/replay/test_replay.py::test_replay``,
``dv/unit/link/test_link_events.py::test_link_events`` and
``dv/unit/regs/test_regs.py::test_regs``, and the top-level test of the
fault is ``dv/top/test_top_retrain_limit.py``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A fault that no retrain cures retrains the link for ever, and AXI
       requests that the far die never answered wait for ever (row D3).
     - serious
     - Three retrains without progress raise ``rp_no_progress``, and the
       fourth retrain cause takes the link down. Both dies train again from
       SBINIT and every outstanding request ends at the flush.
     - ``retrain_limit_no_progress`` (three retrains, the level with the
       third, the fourth request with it high, twice),
       ``no_progress_takes_link_down``, and the assertions
       ``a_stuck_restart`` and ``a_link_fail_cause`` in ``abd_ltsm_chk``.
   * - E2
     - Software or the far die retrains more often than the replay limit is
       reached. Each retrain restarts the replay count, the count of the
       replay unit's own requests never moves, and the link retrains for
       ever.
     - serious
     - Every entry into RETRAIN with flits outstanding counts, whatever its
       cause, and at the level a replay-limit request, a software request and
       a far map request all take the link down. A lane failure still
       retrains, so a repair keeps its budget. A far map request with a
       changed map was later made a lane failure (row B2).
     - ``retrain_count_any_cause`` (outside retrains every 210 cycles),
       ``no_progress_takes_link_down`` (software request, far map request,
       lane failure). No test writes ``CTRL[1]`` on every timeout interrupt
       at the top level.
   * - E3
     - With errors both ways each die counted only its own requests, so the
       counts split, the loss came after 4 to 7 rounds and who asked
       depended on sideband timing.
     - serious
     - Fixed by E2. Both dies count the same retrain entries, and a cause on
       either die at the level takes the link down.
     - No test with errors in both directions.
   * - E4
     - An ack that moves ``A`` arrives on the flit that carries a new nak,
       and the rules did not say whether the replay it starts is decided on
       the old counts, so a replay that proves progress could take the link
       down.
     - serious
     - A replay that starts in the cycle ``A`` moves is the first since the
       move and asks for nothing, and the retrain count is 0 after that
       cycle (a retrain entered then counts as the first).
     - ``progress_in_replay_cycle`` (ack and new nak on one flit with both
       counts at their limits).
   * - E5
     - A limit read as an equality fails for a limit of 0 after a retrain
       and for a limit written below the count.
     - minor
     - Both limits are compared "at or above", as the RTL already did for
       the replay limit.
     - ``retrain_limit_values`` (retrain limit written below the count). No
       test lowers ``cfg_replay_limit`` below the replay count.
   * - E6
     - The count of replays to a loss was wrong for a limit of 0, and the
       rule did not say that the return replay never takes the link down.
     - minor
     - The replay specification gives the sequence at the defaults. The
       return replay never asks for a retrain, as before, and a retrain limit
       of 0 takes the link down at the first retrain cause with flits
       outstanding.
     - ``retrain_limit_values`` (limit 0: the level follows the outstanding
       flits). No test with a replay limit of 0.
   * - E7
     - With the replay timer off a lost nak or ack starts no replay, so the
       bound does not hold.
     - minor
     - None in the design. The replay specification states that the bound
       needs a nonzero timeout. Fixed later by the timer floor (section
       Review of the bounded waits, row B1).
     - As B1.
   * - E8
     - Deterministic messages dropped by the loss are neither delivered,
       flagged late nor counted.
     - serious
     - Not changed. This happens at every link loss, and it is left as a
       known issue.
     - No test.
   * - E9
     - A fault that persists takes the link down about every 15,000 cycles
       for ever, and nothing tells software that this is the cause.
     - minor
     - The period is stated in the replay specification. Each loss pulses
       ``ev_link_fail``, which sets ``IRQ_STATUS[9]`` and counts in
       ``STAT_LINK_FAIL``.
     - ``link_fail_counter`` (bit 9, counter, clear and saturation),
       ``retrain_limit_no_progress`` (two losses in a row).
   * - E10
     - The far die can retrain in the cycles before our SBINIT request
       arrives and send a map request to a die in RESET or SBINIT.
     - minor
     - Not changed. Left as a known issue. Fixed later (section Review of
       the bounded waits, row B3).
     - As B3.
   * - E11
     - The rules did not say what ``STAT_LINK_FAIL`` counts when the loss
       meets a far SBINIT request or ``as_rsp_err``, or when it is ignored.
     - minor
     - ``ev_link_fail`` pulses whenever the level and a cause meet in ACTIVE,
       also when another cause takes the link down in that cycle, and never
       outside ACTIVE.
     - ``no_progress_takes_link_down`` (with ``as_rsp_err``),
       ``no_progress_ignored_in_failed``, ``link_fail_counter`` (event in
       the clear cycle).
   * - E12
     - The rules did not say whether the replay of the request that leads
       to the loss starts and is counted.
     - minor
     - It starts and is counted in ``ev_replay`` (and ``ev_timeout``) as
       usual, and the flush one cycle later drops it.
     - ``retrain_limit_no_progress`` (rounds of exactly 4 replays, the
       request's replay included).
   * - E13
     - A nak naming ``W`` "starts" a replay for the replay count but not for
       ``STAT_REPLAY``.
     - minor
     - The replay specification now says that a nak or a timer expiry with
       nothing outstanding starts no replay and is not counted, which the
       RTL already did.
     - No new test.
   * - E14
     - The rules did not say whether a far SBINIT request that meets the
       loss still counts as heard.
     - minor
     - Not changed. The link specification already sends ``heard`` once an
       SBINIT request was received, counting the request that sent the die
       to RESET, and the RTL loads the flag from it on entry.
     - No test.
   * - E15
     - A link that gets one flit through per round, and an ack during a
       retrain, clear the counts.
     - none
     - Intended. The replay specification says that the rules bound only a
       link with no progress at all.
     - ``retrain_count_any_cause`` (progress clears the level). No test of an
       ack in the first cycle of a retrain.

The review also proposed the retrain limit as a register field rather than
a parameter, so that software and tests can set it, and an interrupt bit of
its own. Both were taken: ``REPLAY_LIMIT[11:8]`` and ``IRQ_STATUS[9]``
(``link_fail_counter``, ``retrain_limit_values``).

Review of the bounded waits
---------------------------

Three cases of the retrain limit review were left open (rows E7 and E10, and
a far repair at the level, which row E2 took down with the other far
retrains). The rules below close them. They were written into the
specification and reviewed against the requirements and the changed rules
alone, before their RTL. The review worked the floor with byte strobes, the
rounds with every ack lost, far lane failures alone and in the cycle of each
other retrain cause, repairs started by both dies at once, the number of
repairs before a training failure, map requests resent across our link loss
and our SBINIT request lost on the sideband. It found no loss, hang or lost
repair, and the three minor faults B4 to B6. The tests named are in
``dv/unit/regs/test_regs.py::test_regs``,
``dv/unit/replay/test_replay_timer.py::test_replay_timer`` and
``dv/unit/link/test_link_events.py::test_link_events``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - ``REPLAY_TIMEOUT`` written with 0 turns the replay timer off. With
       every ack lost no replay starts, the replay and retrain limits are
       never reached, and the sender waits for ever with flits outstanding
       (row E7).
     - serious
     - The register keeps and reads back any value, but values below 128
       drive ``cfg_replay_timeout`` with 128 (Registers, Configuration
       outputs, and row B4). Existing tests write 0 and read it back, so a
       refused write was not an option.
     - ``replay_timeout_floor`` (0, 127, 128, 129 and byte strobes, by APB
       and from the far die, the port one cycle after the access phase),
       ``every_ack_lost_at_floor`` (a replay every 128 cycles, rounds of 9,
       three retrains raise the level, the fourth request at the level).
   * - B2
     - Our ``rp_no_progress`` is high and a mapped lane of the far die's
       receiver fails. Its repair reaches us as a map request, which took
       the link down, so a lane failure cost a full training whenever the
       other direction made no progress.
     - serious
     - A map request with a new tag whose bits 19:0 differ from our
       transmit map is a far lane failure and retrains at the level like our
       own. Only a lane failure changes the map, and each repair removes a
       lane until SBINIT, so at most 10 can follow at the level.
     - ``far_repair_at_no_progress`` (far lane failure at the level, alone
       and in the cycle of a replay and a software request, repaired without
       ``ev_link_fail``; a far software retrain at the level still takes the
       link down).
   * - B3
     - A far map request can reach a die in RESET or SBINIT (row E10). In
       RESET the store may still hold the reply to that tag and answer it,
       so the far die would align against lanes that are ``OFF``.
     - minor
     - A map request in RESET, SBINIT or FAILED is ignored, also when it
       repeats the stored tag. The far die leaves RETRAIN on our SBINIT
       request, our error message or its retrain timeout.
     - ``map_request_outside_training`` (new and repeated tags in RESET,
       SBINIT and FAILED: no reply, transmit map unchanged, training goes
       on).
   * - B4
     - The first floor was 64. A link round trip of 64 cycles, which the
       design must handle, with the register at 0 gives timer replays on a
       healthy link, and two replays for each CRC error.
     - minor
     - The floor is 128, twice that round trip. No existing test writes a
       value from 64 to 127.
     - ``floor_above_round_trip`` (32 cycles of channel each way, single
       flits after idle gaps and forced CRC errors, at 16- and 8-lane
       pacing: no timer replay, one replay per error).
   * - B5
     - "Expires on reaching" the timeout, read as an equality, never
       expires when a write lowers the timeout below the count, so a lost
       last ack would wait until the count wrapped.
     - minor
     - The replay specification now says the timer expires in the first
       cycle in which its count is at or above ``cfg_replay_timeout``. The
       RTL already compared so.
     - ``lowered_timeout_expires`` (last ack of a burst lost, timeout
       lowered from 256 to the floor with the count between 129 and 255).
   * - B6
     - ``REPLAY_LIMIT`` fields of 0 turn every retrain cause under load into
       a link loss, or every replay into a retrain.
     - minor
     - Not changed. Both meanings were already specified and are tested
       (rows E5 and E6), and the registers specification now says that the
       two fields have no floor.
     - ``dv/unit/replay/test_replay.py::test_replay``
       (``retrain_limit_values``, retrain limit 0), and at the top level
       ``dv/top/test_top_retrain_limit.py`` (``limit_zero_a``). No test with
       a replay limit of 0.

The review also noted that a test or aligned request repeating the stored
tag is still answered from the store in RESET and FAILED. It found no harm,
because the far die is taken down by our SBINIT request, and the link
specification now says so.

Faults found by the soak test
-----------------------------

The top-level soak test found two faults of the time unit. Both were fixed
in the RTL, and the time specification now states the two send rules
that had been left unclear (when an interval can end, and which flit a
departure stamp belongs to).

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A sync interval that ended in the cycle ``ls_active`` fell raised
       ``tm_tx_req`` in the next cycle, with the link already down. The
       checker ``a_req_needs_link`` was right, because the counter does not
       run while ``ls_active`` is low. The packer held the flit through the
       retrain, so nothing was lost at the ports.
     - minor
     - The interval end is gated with ``ls_active``.
     - ``dv/unit/time/test_time.py::test_time``
       (``interval_end_at_link_drop``),
       ``dv/top/test_top_soak.py::test_top_soak`` (``soak_701``).
   * - T2
     - A replay after a timeout at 8 lanes kept a time flit back for longer
       than a sync interval, so the next time flit was handed over before
       the held one's departure stamp came. That stamp was paired with the
       newer flit, and the slave measured +13.5 ns with a shared clock,
       slewed its base and released a deterministic message a cycle late
       without the late flag.
     - serious
     - No request is raised while the last time flit's departure stamp is
       owed. The wait ends with the stamp or when ``ls_active`` falls, since
       the replay unit then drops a time flit that has not started.
     - ``held_time_flit`` (a master's time flit held 300 cycles, offset
       stays 0), ``test_top_soak`` (``soak_703``).

The two send rules behind T1 and T2 were reviewed against the requirements
and the time specification alone after their RTL was written, not before.
The review worked held time flits at 8 and 16 lanes, link stops between
hand-over and stamp, retrains, lost time flits in a row, 100 ppm, a master
and slave swap and software steps, and found no serious fault. The rows
below are the minor ones.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T3
     - The owed-stamp rule is safe only if a time flit still waiting in a
       hand-over slot of the replay unit is dropped when the link stops.
       If it were kept, the next time flit could again be paired with its
       stamp after the retrain.
     - minor
     - None needed. The replay unit frees a time slot in every cycle in
       which it is not running, unless the slot's second beat is owed to
       the lane (read in the RTL).
     - No test of a link stop with a time flit waiting in its slot.
   * - T4
     - A stamp that arrives in the cycle ``ls_active`` falls, or a hand-over
       in that cycle, could leave a stamp owed until the next link stop.
     - minor
     - None. The packer offers nothing while ``ls_active`` is low, and an
       owed stamp is given up when ``ls_active`` falls.
     - No test.
   * - T5
     - A slave whose time flits are all lost keeps ``tm_locked`` high with
       no measurement at all, so its offset can drift past one cycle after
       about 100,000 cycles at 100 ppm.
     - minor
     - Row N5.
     - As row N5.
   * - T6
     - After a lane repair, or across a servo step, one measurement can mix
       stamps taken before and after it. Its error is at most one cycle.
     - minor
     - Row N2.
     - As row N2.

Review of the far lock for the deterministic port
-------------------------------------------------

Top-level tests found that a die's deterministic port opened as soon as the
die itself was locked. After a reset of the slave alone, the master's
messages reached a slave that had not yet stepped to the master's base and
were released up to 188 cycles early. After a reset of the master alone,
they reached a slave still on the old base, came out late without the flag
and overflowed its release buffer. The new rule puts the sender's lock in
bit 11 of every time flit, keeps the far die's flag in the time unit
(``tm_far_locked``) and lets the send queue take messages only while both
dies are locked. It was reviewed against the requirements and the changed
rules alone, before its RTL. The rows below take the review's findings with
what the rest of the specification already says about them.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - Both dies leave reset together. The master's port now opens one sync
       interval after the slave locks, instead of at link up.
     - note
     - None needed. Nothing is released early.
     - ``dv/unit/time/test_time.py::test_time`` (``retrain_and_link_loss``
       checks the flag on both dies); the top-level deterministic tests wait
       for both locks.
   * - K2
     - Messages accepted before a reset of the slave, still queued, waiting
       for an ack or on the wire, could reach the slave after the link is
       back and be released on its unlocked base.
     - serious, if it could happen
     - None needed. A far die's reset alone is always a link loss (Link,
       Link loss, far reset and failure), and a link loss drops every queued,
       unacknowledged and held message. Stated in the time specification.
     - ``test_top_det_reset_slave`` and ``test_top_det_reset_master`` in
       ``dv/top/test_top_class_rules.py``.
   * - K3
     - The same after a reset of the master, with the slave's messages on the
       old base.
     - serious, if it could happen
     - As K2.
     - As K2.
   * - K4
     - A lost time flit delays the flag by an interval. A flit with a bad CRC
       or a replayed duplicate could set or clear it wrongly.
     - minor
     - None needed. Only a time flit with good CRCs (``rx_time_valid``)
       touches the flag, and time flits are never stored or replayed.
     - No test of a corrupted flag bit.
   * - K5
     - A retrain keeps both locks and both flags, and replayed messages come
       out late with the flag.
     - note
     - None.
     - Existing retrain tests of the deterministic class.
   * - K6
     - The slave's forward step skips release times of messages already in
       its release buffer, which are then released in the step cycle without
       the late flag. This is older than the far lock.
     - serious
     - Fixed by row G3.
     - As row G3.
   * - K7
     - Software that moves the master role writes ``cfg_time_master`` on
       one die first, and both dies can then be master with both ports open
       and no servo. This is older than the far lock.
     - serious
     - Row N3.
     - As row N3.
   * - K8
     - ``cfg_sync_interval`` written to 0 while locked freezes the slave's
       lock and both far flags, so both ports stay open without measurements.
       This is older than the far lock.
     - serious
     - Row N4.
     - As row N4.
   * - K9
     - A very large sync interval delays lock and the port by as much.
     - minor
     - None.
     - No test.
   * - K10
     - A far die that never sets bit 11 keeps our port closed for ever.
     - note
     - None. Both dies run this design.
     - No test.
   * - K11
     - No register shows ``tm_far_locked``, so a closed port cannot be told
       apart from a slave that is not yet locked on the far die.
     - minor
     - None yet. The far die's STATUS shows its own lock.
     - No test.

Review of the deterministic loss count
--------------------------------------

A link loss used to drop every deterministic message queued, waiting in the
packer, waiting for an ack or held in the release buffer, and none of them was
flagged or counted. The new rule keeps the release buffer through a loss,
counts what the sending die drops in ``STAT_DET_DROP`` and settles the flits
whose ack the sender had not seen with a report of the far receiver in the
next SBINIT request (Deterministic class, Link loss). A servo step that skips
release times now flags the messages released in the step cycle. Rows G1 to
G5 were written with the rule. The rule was then reviewed against the
requirements and the changed rules alone, while its RTL was written, and
rows G6 to G8 take that review's findings.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - A link loss drops messages from the send queue, the packer, the replay
       window and the release buffer, and none is flagged or counted.
     - serious
     - The release buffer has no flush and releases what it holds on its
       cycles. The send queue and the packer count their messages at the
       flush, and the replay window is settled by the far die's report.
     - ``dv/unit/det/test_det.py::test_det`` (``det_flush``) and
       ``dv/unit/det/test_det_loss.py::test_det_loss``
       (``det_loss_count``). No top-level test yet.
   * - G2
     - A flit that the far die accepted but whose ack the sender had not
       seen when the link went down. The sender cannot tell whether its
       message was released, so counting it or not can both be wrong.
     - serious
     - The far die keeps the sequence number it expected at its flush and
       sends it in its SBINIT requests. The sender keeps its unacknowledged
       range and a flag per entry through the flush and counts the flagged
       flits from the reported number on.
     - ``dv/unit/det/test_det_loss.py::test_det_loss`` (``det_loss_count``,
       every settling rule against a model). No top-level test yet.
   * - G3
     - A forward servo step skips release times of held messages, which are
       then released in the step cycle without the late flag (row K6).
     - serious
     - A message released in a cycle whose ``tm_mono`` includes a step is
       flagged late. The time unit marks that cycle with ``tm_mono_step``.
     - ``dv/unit/det/test_det.py::test_det`` (``det_time_step``). No
       top-level test yet.
   * - G4
     - A reset of one die loses what it holds, its counts and its report,
       so the far die counts every unacknowledged message, also those the
       reset die had already released.
     - note
     - None possible. The specification lists exactly the messages lost
       and those both released and counted, so a test can check the sum.
     - ``dv/unit/det/test_det_loss.py::test_det_loss`` (reset while a range
       is pending, report after reset). No top-level test yet.
   * - G5
     - A far die that stays silent for a whole SBINIT of ours never sends
       its report.
     - minor
     - The sender stops waiting when it leaves SBINIT and counts the whole
       range. A report that comes later is ignored, and what the far die had
       released is then also counted.
     - ``dv/unit/det/test_det_loss.py::test_det_loss`` (the bound, and a
       report after it).
   * - G6
     - The rule did not say that the receiver takes nothing in its flush
       cycle and after it. A flit of the lost link that completes at the
       receiver then, for example after the receiver restarted at 0 while
       the far window crosses 0, would be released and also counted by the
       sender.
     - serious
     - The receiver already refuses a flit in the flush cycle, since the
       clear wins. The loss count unit now keeps slot 14 messages from the
       release buffer from the cycle after the flush up to the next
       ``ls_link_init``, so the report stays exact, and the specification
       says both.
     - ``dv/unit/det/test_det_loss.py::test_det_loss`` (``det_loss_count``
       checks ``dl_det_valid`` in every cycle against the model). No
       top-level test yet.
   * - G7
     - A far die that ends in FAILED sends no SBINIT request, so the bound
       could count messages it had released.
     - minor
     - None needed in the RTL. The far die's back-off in FAILED (1,024 bit
       times) ends within our SBINIT, which lasts at least the 8 sends of
       our request, and it sends its SBINIT request, with its report, on
       entering SBINIT. The specification now gives this reasoning and
       names the cases that do reach the bound (far die held in reset,
       unpowered, or losing every frame). Carrying the report in the error
       message as well was not done, because that message can be lost too.
     - No top-level test yet. A case with the far die's receive direction
       failed down to FAILED, error message delivered and corrupted, is
       the suggested test.
   * - G8
     - A step of the sending die's own time leaves the release times it has
       already stamped on the base that the step corrected, so those
       messages can be released early or late on the far die without the
       flag.
     - minor
     - None yet. The specification states the limit. Flagging the messages
       still held at a step needs a late mark per replay entry in the
       replay unit. A step means the slave's base was more than 8 cycles
       off and its port closes with the lost lock.
     - No test.

Review of the time rules for the deterministic class
----------------------------------------------------

Rows T5, T6, K7 and K8 and the skew case of the top-level class tests all
let a deterministic message out a cycle early or late without the flag, or
leave both ports open without time sync. The time specification now gives a
path correction that keeps the slave's phase across a change of lane map,
forgets stamps while ``ls_active`` is low, carries the sender's role as the
far role and loses the lock 16 sync intervals after the last good
measurement or at once with an interval of 0. The rules were reviewed
against the requirements and the changed rules alone, before their RTL.
Rows N1 to N6 are the cases the rules were written for, rows N7 to N12 the
review's findings.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - With a shared clock, a degrade leaves the master's 8 lanes all at a
       skew of 1 or 2 words while a lane from the slave keeps 0. The
       exchange reads half a cycle of offset, the slave slews an eighth of a
       cycle back and releases the master's messages a cycle late without
       the flag.
     - serious
     - Path correction. A lane map change while locked marks the path, and
       the first measurement after ACTIVE returns puts the change of the
       path into the correction, without moving the base (see row N10 for
       how the change is found).
     - ``dv/top/test_top_class_rules.py::test_top_det_degrade_skew_change``,
       ``dv/unit/time/test_time_rules.py::test_time_rules``
       (``path_change_shared``, ``path_change_ppm``). The cases named in the
       rows below are in the same test.
   * - N2
     - A measurement just after a retrain can pair stamps from before it
       with stamps from after it (row T6), which would put half a path
       change into the relearning jump.
     - serious, with the path correction
     - Stamps are forgotten, and none is recorded, in every cycle with
       ``ls_active`` low.
     - ``path_change_shared`` (the jump must be exactly half the one-way
       change).
   * - N3
     - Software moves the master role one die at a time, so both dies are
       master, or both slave, for a while with both ports open and no
       servo (row K7).
     - serious
     - A die whose far role, from bit 8 of the last far time flit, equals
       its own role is not locked. A die that turns slave takes its last
       measurement as master of a locked slave as its path correction, so
       neither base moves.
     - ``role_move_master_first``, ``role_move_slave_first``.
   * - N4
     - ``cfg_sync_interval`` written to 0 while locked keeps both dies
       locked without measurements (row K8).
     - serious
     - An interval of 0 makes the die unlocked from the next cycle. The far
       die measures nothing from then on and loses its lock 16 intervals
       after its last good measurement.
     - ``interval_zero``.
   * - N5
     - A slave whose time flits are all lost stays locked with no
       measurement (row T5).
     - minor
     - Either die loses its lock 16 intervals after its last good
       measurement, and the slave then needs four measurements again.
     - ``silence_slave``, ``silence_master``.
   * - N6
     - A retrain that keeps both lane maps must not move the path
       correction, or errors of the quantized measurements at 100 ppm would
       add up over the many retrains of a soak.
     - minor
     - Only a map change marks the path, and a change of more than four
       cycles is not taken as a path change.
     - ``path_change_ppm`` (retrain without a map change),
       ``path_change_large`` (nine cycles), ``dv/top/test_top_soak.py``.
   * - N7
     - Both dies master after a link up (or a link loss while software moves
       the role). Each is locked as master until the other's first time
       flit, whose far role closes the port from ``r+3`` but whose lock
       flag sets ``tm_far_locked`` at ``r+2``, so each port is open for one
       cycle between two bases that were never compared.
     - serious
     - A far flit sets ``tm_far_locked`` only when its master flag differs
       from our role, and clears it otherwise.
     - ``both_master_link_up``.
   * - N8
     - The silence count advanced only on interval ends, so retrains that
       keep each ACTIVE window shorter than an interval (software retrains
       every 200 cycles) kept both dies locked with no measurement for as
       long as they went on, and a slave 100 ppm off drifted past a cycle.
     - serious
     - A silence timer counts every cycle with the link up, ACTIVE or
       RETRAIN, and the lock is lost when it reaches 16 intervals (4,096
       cycles at the reset value, 0.4 cycles of drift at 100 ppm). A
       degrade takes about 3,000 cycles from the last measurement before
       it to the first after it, so the lock survives it.
     - ``retrains_short_active``.
   * - N9
     - The offset jump of a relearning measurement also held the slew that
       the measurement before it had started, so the slave slewed the same
       amount again and settled off by it.
     - minor
     - The offset jump is used only when both maps changed, and then only
       to choose between path differences of the parity the round-trip
       change gives, so slews and drift below half a cycle drop out.
       Taking the jump less the last measurement's own slew was tried
       first and was still off by a slew, because a measurement sees each
       slew half in one exchange and half in the next.
     - ``path_change_both_maps`` (with ``P`` = 4 and a slave that slews
       before the change).
   * - N10
     - At 100 ppm each relearning jump also held up to half a cycle of
       phase drift and offset rounding, which ``C`` kept, so two repairs
       and a degrade could leave the slave up to two cycles off.
     - serious
     - When only one map changed, the change of that direction's path is
       the change of the round trip, which the path delay gives without
       the phase. It is rounded to whole cycles and half of it goes into
       ``C``, with the sign of the direction. A retrain that changes both
       maps rounds the offset jump to the parity of that change (row N9).
     - ``path_change_ppm`` (five map changes at 100 ppm).
   * - N11
     - The role move text gave the wrong cycle for the new master's lock.
     - minor
     - The text gives ``r+3``, or ``r+6`` when the new master went silent
       in the meantime.
     - ``role_move_master_first``.
   * - N12
     - A sync interval shorter than a round trip makes every far flit name
       a flit we no longer hold, so no measurement is ever made and the
       silence rule then keeps both ports closed until software writes a
       longer interval.
     - serious
     - Values from 1 to 127 act as 128, above the round trip of a time flit
       with its packer wait.
     - ``short_interval``.

Review of the stale time flit, the stamp tap and the sideband break
-------------------------------------------------------------------

Four faults found between two adapters changed rules of the time unit, the
deskew and the sideband. A time flit built before a link loss went out in
the next link with its old lock flag (row H1). Two repairs in opposite
directions at 100 ppm reached the path correction's both-maps case, which
reads the offset jump and can be a whole cycle wrong (H2). A 2-cycle
sideband bit had no sampling margin (H3), and a frame cut by a reset of its
transmitter could pass the far receiver's checks (H4). The new rules drop a
time request at a link loss, keep every die's arrival stamps on the earliest
lane of the link-up map so that the time unit needs no relearning, raise the
smallest bit time to 3, and send a break after a reset that the far die
takes as a far reset. They were reviewed against the requirements and the
changed rules alone, before their RTL. Rows H5 to H14 are the review's
findings.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - A is master and is reset for 3 cycles while B replays toward it. B's
       time request waits behind the replay and survives the link loss, so
       B's first time flit of the new link carries lock 1 and A opens its
       port about 255 cycles before B is locked. Messages are released
       early or late and B's release buffer overflows.
     - serious
     - A link loss drops the time request and its payload (Time, Sync
       exchange).
     - ``test_top_time_master_reset`` (ten phases of B's interval),
       ``a_req_dropped_at_loss``.
   * - H2
     - B 100 ppm slow. B's transmit lane 6 fails, then A's transmit lane 0
       1,715 cycles later, with no measurement between the retrains. The
       both-maps row takes the path change from the offset jump and sets
       ``C`` to -3 ns, and A later releases one of B's messages 2 cycles
       early.
     - serious
     - Each deskew keeps a per-lane offset from its stamp tap, so arrival
       stamps stay on the earliest lane of the link-up map through every
       retrain. The lane-map relearning is removed and ``C`` changes only
       at a role change (Lanes, Arrival stamp; Time, Path correction).
     - ``test_top_time_repairs_opposite`` (four cases),
       ``test_top_time_path_both_maps_ppm``, ``lane_stamp_tap``.
   * - H3
     - ``SB_BIT_TIME`` 2, far clock 100 ppm fast. The sample falls in the
       last cycle of each bit and a fast transmitter moves later bits
       ahead of it: 42 of 3,000 frames dropped, one misread.
     - serious
     - Values below 3 act as 3. Every sample then lands inside its bit
       with about one cycle of margin either way.
     - ``test_sideband_clocks`` (bit times 2, 3 and 4, fast and slow),
       ``test_top_sideband_ppm``.
   * - H4
     - The transmitting die is reset in mid-frame. The far receiver
       completes the frame with the idle ones, which pass the stop bit and
       the CRC-8 about one time in 256, and may lock onto a zero of the
       next frame. Seven messages never sent were accepted in 1,000 cuts.
     - serious
     - The line is low in reset and for a break of 76 bit times after it.
       A low stop bit with the line still low a bit time later is a break,
       dropped without an error and taken by the ltsm like an SBINIT
       request without ``heard`` (Link, Sideband frame and Link loss).
     - ``test_sideband_clocks[reset_cuts_frames]``,
       ``frame_cut_by_reset``, ``far_break_in_every_state``.
   * - H5
     - After a reset of A alone, B keeps its lock and far lock until its
       own link loss and takes messages that the loss then drops.
     - minor
     - No change. The deterministic loss count already counts them in
       ``STAT_DET_DROP`` (Deterministic class, Link loss), and the break
       now takes B's link down about 76 bit times after A's reset.
     - ``test_top_det_loss`` (reset cases), ``test_top_time_master_reset``.
   * - H6
     - The first form of the stamp rule carried the tap across one pair of
       maps only. Two 8-lane maps in a row can share no lane, and the
       fallback to the largest delay moves the stamped path by up to two
       cycles.
     - minor
     - Every lane keeps its own offset from the tap, valid from the first
       alignment after TEST. A map of 8 lanes or more always shares a lane
       with the 16-lane link-up map.
     - ``lane_stamp_tap`` (degrade to 8 lanes on the latest and on the
       earliest lanes).
   * - H7
     - Lane offsets kept by logical lane follow a spare into the failed
       lane's slot and move the tap by a cycle.
     - minor
     - Offsets, maps and the chosen lane are physical lanes.
     - ``lane_stamp_tap`` (repair onto early and late spares, reversal).
   * - H8
     - A servo step while a far time flit is still in the deskew taps
       leaves a stamp taken before the step with the flit.
     - minor
     - No change. The rule moves no stamp across a step that today's
       taps did not, and the slave steps only before lock.
     - Not tested.
   * - H9
     - A cut frame ends with a low stop bit that is not all low, the
       receiver counts an error and waits for the line high, and the break
       is absorbed without a break event. The far die then learns of the
       reset from the SBINIT request, after its deskew has failed the
       lanes, and can go through FAILED.
     - serious
     - A low stop bit is a break when the line is still low one bit time
       later, whatever the frame held.
     - ``frame_cut_by_reset`` (every bit, resets of 1 and 300 cycles),
       ``test_link`` (no training failure after one-die resets).
   * - H10
     - B is reset shortly after A, cutting B's first SBINIT request, and A
       counts an error.
     - minor
     - As H9, the cut request ends in a break.
     - ``both_dies_reset`` (resets 0 to 100 bit times apart).
   * - H11
     - The receiving die alone is reset inside a far frame, sees two one
       bits as idle and takes a later zero as a start bit.
     - minor
     - After its reset the receiver arms only after 75 bit times high, or
       after 75 bit times low (a far break) and then one bit time high.
     - ``receiver_reset_in_far_frames``.
   * - H12
     - A stop bit hit by a bit error with the next frame 2 cycles behind.
       A full bit time of high before the next start would lose that
       frame.
     - minor
     - The receiver looks for the next start bit from the first high cycle
       after such a stop bit.
     - ``stop_error_then_frame`` (bit times 3, 4 and 255).
   * - H13
     - Five bit errors placed on every one bit of a frame of minimum
       weight, with the line low after it, would read as a break.
     - minor
     - The claim is stated for fewer errors (Link, Sideband frame).
     - Argued, not tested.
   * - H14
     - Dies with different bit times: a far bit 74 or more times longer
       reads as a break, and a die reset alone returns to bit time 4.
     - minor
     - Both dies must use the same bit time, and the specification says
       that a reset restores the reset value.
     - Not tested.
