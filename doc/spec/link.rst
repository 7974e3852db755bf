Link training and sideband
==========================

The two dies train and manage their link over a one-bit sideband in each
direction. Each die's link unit (``abd_link``) holds the link training and
status machine (ltsm), which drives the lane units and tells the flit layer
when flits may flow, and the sideband channel, which carries the training
handshakes, the remote register window and an error message. Every request on
the sideband has a timeout and is resent, so a lost or corrupted message only
delays things. A resent request is not run twice, because the responder
keeps the tag and reply of the last request it ran, and a register request
carries the session of the far die that it was meant for.

Sideband frame
--------------

``sb_tx`` idles high. A message is sent as one frame of 74 bits, each bit
lasting ``cfg_sb_bit_time`` cycles (4 after reset, so a frame takes 296
cycles). Values below 3 act as 3, so that every sample lands inside its bit
with about one cycle of margin when the two clocks are 100 ppm apart. Frames
follow each other with at least two idle cycles between them.

=========  ======  ======================================================
Bit        Level   Content
=========  ======  ======================================================
0          low     start bit
1 to 64    data    message bits 63 down to 0
65 to 72   data    CRC-8 of the 64 message bits, CRC bit 7 first
73         high    stop bit
=========  ======  ======================================================

The CRC is the CRC-8 with polynomial ``0x07`` (x^8 + x^2 + x + 1), initial
value 0, no reflection and no final XOR, computed over the message bits in the
order they are sent. This is the CRC of SMBus packet error checking, and its
check value over the ASCII string ``123456789`` is ``0xF4``. For example the
message ``0x1001000000000000`` is sent with CRC ``0xE8``.

``sb_rx`` is asynchronous and passes through a two-flop synchronizer. A low
level after idle starts a frame. The start bit is sampled again in its middle
and a high level there is taken for a glitch, and the receiver goes back to
idle. Every following bit is sampled once in its middle. A frame with a high
stop bit whose CRC does not match is dropped and pulses ``ev_sb_err`` for one
cycle. A frame with a good CRC and a message type that is not in the table
below is also dropped with one ``ev_sb_err`` pulse. After a frame with a high
stop bit the receiver looks for the next start bit from the middle of the stop
bit. A change of ``cfg_sb_bit_time`` takes effect one cycle later and can
corrupt a frame in flight, which is then recovered by a resend.

A reset cuts whatever frame the die was sending, so the line tells the far die
about it. ``sb_tx`` is low in every cycle with ``rst_n`` low and for 76 bit
times after reset (a break), then high for at least 2 bit times before the
first frame. The receiver handles a frame whose stop bit is low as follows:

* If the line is still low one bit time after the stop-bit sample, the frame
  is a break. It is dropped without ``ev_sb_err``, the ltsm is told (see Link
  loss, far reset and failure), and the receiver takes a start bit only after
  the line has been high for one whole bit time.
* If the line goes high within that bit time, the frame is dropped with one
  ``ev_sb_err`` pulse (a stop bit hit by a bit error), and the receiver looks
  for the next start bit from the first high cycle.

A cut frame has at most 74 bit times left while the break lasts 76, so a cut
frame always ends as a break. Five or more bit errors would have to fall on
the one bits of an ordinary frame, with the line low after it, to look like a
break.

After its own reset the receiver takes no start bit until it is armed. It arms
once the line has been high for 75 bit times in a row, or low for at least 75
bit times in a row and then high for one bit time (the far die's break when
both dies were reset together). A high run inside a frame is at most 72 bit
times and one cycle, so a receiver reset in the middle of far frames never
starts on a zero inside one. A receiver whose reset ends inside a far break,
of which it sees less than 75 bit times, arms on the high run before the far
die's next resend.

Both dies must use the same bit time. A reset restores the reset value 4, so a
die that uses another value loses it at a reset of its own, and the dies do
not understand each other's frames until software writes it again.

Messages
--------

Bits 63:60 of every message hold its type. Training requests and replies
carry a one-bit tag in bit 59 with bits 58:56 zero, and register requests and
replies carry a 4-bit tag in bits 59:56. SBINIT messages and register
messages carry a 4-bit session number in bits 55:52 (see Sessions). Fields not
listed are zero when sent and ignored when received.

======  ================  ===================================================
Type    Name              Fields
======  ================  ===================================================
0x1     SBINIT request    bits 55:52 session of the sender, bit 48
                          ``heard``, bit 49 and bits 47:40 the report of
                          the deterministic class (Deterministic class,
                          Link loss), no tag
0x2     SBINIT reply      bits 55:52 session of the sender, bit 48 echoes
                          ``heard`` of the request, no tag
0x3     test request      tag; the sender transmits the lane test pattern
0x4     test reply        tag
0x5     map request       tag; bits 17:0 lane map, bit 18 reversal, bit 19
                          8-lane width, for the receiver of the message to
                          use as its transmit map
0x6     map reply         tag
0x7     aligned request   tag; the sender's receiver is aligned
0x8     aligned reply     tag; both receivers are aligned
0x9     register request  4-bit tag; bits 55:52 session stamp, bit 49
                          flush, bit 48 write, bits 43:32 register address,
                          bits 31:0 write data (bits 48:0 are zero in a
                          flush)
0xA     register reply    4-bit tag; bits 55:52 session stamp of the request,
                          bit 49 refused, bit 48 error, bits 31:0 read data
                          (in a refusal bits 3:0 hold the session of the
                          sender and the other data bits are zero)
0xB     error             bits 55:48 code (0x01 training failed), no tag,
                          no reply
======  ================  ===================================================

Requests, tags and stored replies
---------------------------------

The sideband carries two independent request channels in each direction, the
training channel of the ltsm and the register window. Each has at most one
request outstanding at a time, its own tag and, on the responding die, its
own store of the last tag and reply.

A requester gives every new request a new tag. The training channel toggles
its one-bit tag. The register window adds one to its 4-bit tag, modulo 16,
when a request is sent for the first time, so the first register request
after a tag restart carries tag 1. If no reply with the same type pair and tag
has arrived 256 bit times after the frame ended, the request is sent again
with the same tag. A training request is sent at most 8 times and a register
request at most 5 times. A reply matches only the outstanding request, and for
the register window only once the first frame of that request has been sent
and only when it carries the tag and the session stamp of that request. Any
other reply is ignored.

A responder runs a request whose tag differs from its stored tag, or any
request while its store is empty, and then stores the tag with the reply. A
request that repeats the stored tag is not run again, and it is answered with
the stored reply. A repeated aligned request whose reply is still pending (see
DESKEW) is not answered until the reply is ready.

The SBINIT request carries no tag and can be repeated without harm. A die
restarts both of its tags and empties both of its stores whenever it enters
SBINIT. It also empties both stores whenever it receives an SBINIT request,
but it keeps its tags then. When a store is emptied, a reply of its channel
that has not started on the line is dropped as well. For the training channel
that is a test, map or aligned reply, while an SBINIT reply or an error
message waiting for the line is kept, and the SBINIT reply to a request
received in that cycle takes the place of the dropped reply. Without the drop
the old reply could carry the tag of the far die's next request after its own
restart and answer it. An SBINIT reply that finds the slot taken by a kept
reply or an error message is dropped, and the far die sends its SBINIT request
again. The first request that a die sends after it enters SBINIT is therefore
always run. This matters after a reset of one die, whose
tag restarts from zero while the other die still holds the last tag it saw.

A die in DESKEW whose aligned reply is dropped this way does not enter ACTIVE
on it. The far die sends its aligned request again, which finds the store
empty and is answered again.

At most one frame is on the line at a time. When the line is free the next
frame is taken in this order: training reply, training request, register
reply, register request.

Register window
---------------

The registers unit offers a request on ``rg_rw_req_*``. It is taken when
``sb_rw_req_ready`` is high, which is whenever no register request is
outstanding, also in the cycle where the previous response is given and in
the first cycle after reset. The request is sent only while the sideband
session is open, that is from the end of SBINIT until the die next enters
SBINIT. Until then it waits, for as long as the session stays closed. The
resend timer starts when the first frame has been sent, so a request is never
given up before it has been sent 5 times. Every accepted request is answered
exactly once on ``sb_rw_rsp_valid`` with ``sb_rw_rsp_rdata`` and
``sb_rw_rsp_err``.

The requester counts give-ups in a row, up to 7. A request counts when it
ends after 5 sends without a matching reply, when it had been sent and is
then failed by a received SBINIT request, and when it is refused (see
Sessions). A matching reply other than a refusal clears the count, and so do
reset and entering SBINIT. Receiving an SBINIT request does
not clear it, because the far die may already have run one of our requests
after its own SBINIT.

While the count is 7, a request is not sent. A flush goes out in its place
instead, as a register request with bit 49 set, the next tag and the normal
resends. The accepted request is answered with an error when the flush is
answered or given up. A flush reply clears the count, so the next request
goes out normally. A flush that is given up leaves the count at 7, and the
next request is replaced by a flush again. Whether a request goes out as a
flush is decided when it is first sent.

================================================  ==========================
Case                                              Response
================================================  ==========================
far die ran the access                            its read data and error
                                                  flag (write data reads 0)
far die refused the request (session stamp        ``err`` = 1, data 0, on the
differs from its session)                         refusal
no matching reply after 5 sends                   ``err`` = 1, data 0, about
                                                  1,650 bit times after the
                                                  first send
count at 7, flush sent in place of the request    ``err`` = 1, data 0, on the
                                                  flush reply or after 5
                                                  sends of the flush
this die enters SBINIT, or receives an SBINIT     ``err`` = 1, data 0, at
request, after the request was first sent         once
the same, before the request was first sent       none yet; the request
                                                  waits for the session
================================================  ==========================

An error response after the request was sent means that the outcome is
unknown. The write may or may not have taken place on the far die.

These rules keep a request from being answered with the stored reply of
another one. The far store holds the tag of the last request that the far die
ran, or it is empty. Every request that we sent after that one has been
counted, unless our own SBINIT emptied the far store in between. So a request
that is not a flush is 1 to 8 tags past the stored tag, and a flush is never
answered from the store. For example, with the far store on tag 14 and seven
requests lost with tags 15 and 0 to 5, the next request goes out as a flush
with tag 6, and the request after it finds the far store empty.

On the far die, a register request that is run gives a one-cycle
``sb_ra_req_valid`` with ``sb_ra_req_write``, ``sb_ra_req_addr`` and
``sb_ra_req_wdata``. The registers unit must answer it exactly once on
``rg_ra_rsp_valid`` one or more cycles later, and the reply is sent back and
stored. Only one local access is open at a time. A new request that arrives
while one is open is dropped and recovered by its resend. A flush is run
whatever the store holds and even while a local access is open. It empties
the store, drops an unsent register reply and is answered with a register
reply that carries the flush tag, with error and data zero. Every copy of a
flush is run. When the store is emptied by SBINIT or by a flush while a local
access is open, the access still completes and its reply is discarded. The
responder serves requests and flushes only while its own session is open and
drops them otherwise.

Sessions
--------

A resend that is still on the line when the far die enters SBINIT can reach
it after its session has opened again. The far store is empty by then, so the
tag alone would let the resend run a second time. Session numbers stop it.

Each die keeps its own session number of 4 bits. It is 0 after reset and goes
up by one, modulo 16, in every entry into SBINIT, and the die sends it in
bits 55:52 of every SBINIT request and SBINIT reply. Each die also keeps the
far session number, which is 0 after reset and takes bits 55:52 of every
SBINIT request or SBINIT reply received, and bits 3:0 of a refusal that
matches the outstanding request. A die has heard the far die once it has
received an SBINIT request or SBINIT reply since its reset. Entering SBINIT
does not change that.

A register request, a flush too, carries a session stamp. The stamp is the
far session number when the request is first sent, and it is kept for every
resend, like the tag and the flush choice. A register reply carries the stamp
of the request it answers. The responder serves a request only while its
session is open and it has heard the far die, and only when the stamp equals
its own session number. While the session is closed or the far die has not
been heard, a request is dropped without an answer. Any other request is
refused. It is not run, the store and an open local access are left alone,
and it is answered with a refusal, which is a register reply with the tag and
stamp of the request, the refused and error bits set and the responder's own
session number in bits 3:0. The responder holds one refusal, and a newer one
replaces a refusal that has not started on the line. Refusals wait behind the
stored reply, and emptying the store drops a refusal that has not started, as
it drops the stored reply.

A requester that receives a refusal for its outstanding request ends the
request with ``err`` = 1 and data 0, takes the far session number from the
refusal and counts a give-up. A refusal does not clear the count. The request
may have run in an earlier session of the far die, so the outcome is unknown
as for any other error. A refusal that matches nothing is ignored.

For example, die A sends a write with tag 3 and stamp 5 to die B, whose
session is 5. B runs it and the reply is lost, so A sends the write again.
While the copy is on the line B enters SBINIT, goes to session 6 and opens
its session again before the copy arrives. B refuses the copy. A has already
ended the write with an error when B's SBINIT request (session 6) arrived, so
it ignores the refusal, and its next request carries stamp 6 and runs. If
every SBINIT request of B is lost, the refusal ends the write instead and
tells A the number 6.

A reset brings the session number back to 0, and after a few entries into
SBINIT it can meet the stamp of a copy sent before the reset. The reset also
clears the heard state, so such a copy is dropped until the die hears the far
die again. Every copy that arrives after the far die's SBINIT request or reply
was first sent after it, because the line keeps order, the far die sends
SBINIT requests only in its own SBINIT, and it sends an SBINIT reply only for
an SBINIT request of ours, which has already ended its sent request. Without
a reset, a stale copy can run only if this die entered SBINIT a multiple of
16 times while the request was outstanding, which is at most about 1,650 bit
times.

Training
--------

The ltsm state is on ``ls_state`` with the ``ABD_LS_*`` codes. After reset it
waits 16 cycles in RESET and enters SBINIT. The table gives the lane modes
that it drives in each state.

========  ==========================  ==========================  ==============
State     ``ls_tx_mode``              ``ls_rx_mode``              Flit layer
========  ==========================  ==========================  ==============
RESET     ``OFF``                     ``OFF``                     idle
SBINIT    ``OFF``                     ``OFF``                     idle
LANETEST  ``TEST``, then ``ALIGN``    ``TEST``                    idle
          once the far map arrives
MAP       as in LANETEST              ``TEST``                    idle
DESKEW    ``ALIGN``                   ``ALIGN``                   idle
ACTIVE    ``DATA``                    ``DATA``                    ``ls_active``
RETRAIN   ``ALIGN``                   ``OFF``, then ``ALIGN``     ``ls_retrain``
                                      when the map exchange
                                      ends
FAILED    ``OFF``                     ``OFF``                     ``ls_failed``
========  ==========================  ==========================  ==============

``ls_rx_map`` and ``ls_tx_map`` are zero from SBINIT until the maps are
chosen. ``ls_rx_map`` never changes while the receiver is in ``ALIGN`` or
``DATA`` and stays there, so deskew sees a new map together with a mode
change. ``ls_tx_map`` never changes in ``DATA``. In RETRAIN a map request can
change it while the transmitter is in ``ALIGN``, which does no harm because
the far receiver stays ``OFF`` until it has our reply.

**SBINIT.** The die sends SBINIT requests with ``heard`` set once it has
received an SBINIT request since it entered RESET, counting the request that
sent it there. It answers every SBINIT request, in every state, with an SBINIT
reply that echoes the request's ``heard`` bit. Only a reply that echoes
``heard`` = 1 answers the die's own request. Until one arrives, the request is
sent again 256 bit times after the previous copy ended, and it is sent at once
when the die first hears the far die. The die moves to LANETEST once it has
received an SBINIT request and either a reply echoing ``heard`` = 1 or a test
request. After 8 sends without such a reply, or after 4,096 bit times in
SBINIT, it fails training.

The echo makes sure that both dies hear each other in the same session. For
example, die B is reset while die A is in its back-off. A answers B's requests
with replies that echo ``heard`` = 0, so B keeps sending. When A's back-off
ends, A's first request (``heard`` = 0) reaches B, and B hears A and at once
sends a request with ``heard`` = 1. A hears B and answers it, and B moves on.
A sends its request again, now with ``heard`` set, and B answers it from
LANETEST. Without the echo rule B's first request would count as answered by
A in its back-off, B would send no more requests, and A would never hear B.

**LANETEST.** On entry the die opens the sideband session, transmits the test
pattern and sends a test request. When it receives the far die's test request
(which may already arrive in SBINIT once an SBINIT request was heard), it
waits 128 cycles, pulses ``ls_test_clear`` and lets the test run for 512
cycles. Then it judges every receive lane ``l``. Lane ``l`` agrees with the
straight orientation when ``dk_lane_seen[l]`` is set, ``lr_test_err`` for the
lane is below 4 and ``dk_lane_id`` of the lane equals ``l``, and with the
reversed one when the same holds with ``17 - l``. The link is reversed when
more lanes agree with the reversed orientation than with the straight one,
and the good lanes are those that agree with the chosen orientation.

**MAP.** With at least 16 good lanes the receiver uses the 16 lowest-numbered
good lanes, with at least 8 it uses the 8 lowest, and with fewer it fails
training. It sets ``ls_rx_map``, ``ls_rx_reverse`` and ``ls_rx_width8``, and
sends a map request with the map in the far transmitter's numbering (bit ``k``
set for transmit lane ``k``, so the receive map is bit-reversed when the link
is reversed) together with the reversal bit and the width. A die that receives
a map request sets ``ls_tx_map``, ``ls_tx_reverse`` and ``ls_tx_width8`` from
it, switches its transmitter to ``ALIGN`` and replies. The die enters DESKEW
once its own map request has been answered and it holds the far die's map. The
two directions can end with different widths, and each direction's width is
chosen by its receiver.

For example, with transmit lanes 0 to 17 of die A arriving on receive lanes 17
to 0 of die B and B's receive lane 3 dead, B picks receive lanes 0 to 2 and 4
to 16 and reverses. It sends the map with transmit lanes 1 to 13 and 15 to 17
set and the reversal bit, and A sends logical lane 0 on transmit lane 17,
which arrives on B's receive lane 0.

**DESKEW.** The receiver aligns in ``ALIGN`` mode. From 4 cycles after entry
the die takes the first cycle with ``dk_aligned`` high as aligned. Once
aligned, it sends an aligned request unless it has already received the far
die's. A die that holds the far die's aligned request answers it with an
aligned reply as soon as it is aligned itself, and it enters ACTIVE in the
cycle where that reply has left the line. A die that receives the reply to its
own aligned request enters ACTIVE at once. Both requests can cross, and the
first of the two events counts.

**ACTIVE.** Lanes are in ``DATA`` mode and ``ls_active`` is high. The first
ACTIVE after SBINIT pulses ``ls_link_init`` for one cycle, in the first cycle
of ACTIVE, and sets ``ls_link_up``. In ACTIVE the die answers an aligned
request from the far die at once.

The two dies enter ACTIVE a few cycles apart when nothing is lost, because one
enters when its reply has left the line and the other when that reply has been
received. When the aligned reply is lost, the replying die is ACTIVE for up to
one resend period (256 bit times plus a frame) before the other. Flits sent in
that window are lost on the lane and recovered by replay.

Retrain and repair
------------------

RETRAIN keeps the flit layer's state. ``ls_active`` is low and ``ls_retrain``
high, ``ls_link_up`` stays high, and ``ls_link_init`` does not pulse when
ACTIVE returns. A die in ACTIVE enters RETRAIN, pulsing ``ev_retrain``, in the
cycle after any of these.

* ``dk_lane_failed[l]`` is set for a lane of ``ls_rx_map``.
* ``rp_retrain_req`` is high.
* ``cfg_retrain_req`` is high.
* A map request with a new tag arrives from the far die.

A map request with a new tag whose bits 19:0 (lane map, reversal and width)
differ from the transmit map in use (``ls_tx_map``, ``ls_tx_reverse`` and
``ls_tx_width8``) is a far lane failure. The far die has removed a lane from its
receive map, which only a lane failure does, and the rules below treat it as
a lane failure. A map request with a new tag that repeats the transmit map comes
from a far retrain for another cause. While ``rp_no_progress`` is high, the
replay request, the software request and such a repeated map take the link
down instead, unless a lane failure of either die meets them (section Link
loss, far reset and failure).

The request inputs are sampled only in ACTIVE, so a level that stays high
starts a new retrain in every ACTIVE cycle. A cycle in which
``cfg_retrain_req`` is high and which does not lead into RETRAIN is a refused
software request: outside ACTIVE, and in ACTIVE when the die leaves for RESET
in that cycle. ``ev_retrain_drop`` then pulses for one cycle, in the next
cycle, once for each such cycle. A software request that meets another
retrain cause in ACTIVE starts that one retrain and is not refused.

On entry the die removes the lanes of ``ls_rx_map`` with ``dk_lane_failed``
set from its good lanes and picks its map again by the MAP rule, without a new
lane test, so a lane once removed comes back only through SBINIT. The die that
started the retrain (the initiator) always sends a map request, also when its
map did not change, so that the far die follows. A die that entered RETRAIN
because of a map request sends one only if its own map changed. A die whose
map exchange is finished (its map request answered, or none needed) puts its
receiver in ``ALIGN`` and aligns as in DESKEW. The initiator does not send an
aligned request unless it also received a map request during this retrain. It
waits for the far die's aligned request and answers it. The other die sends
the aligned request. This keeps the repair path to two messages each way when
only one die's receiver has lost a lane:

=====  =================================  ==================================
Step   Die that found the failure         Far die
=====  =================================  ==================================
1      map request (new map)              enters RETRAIN, takes the new
                                          transmit map, sends map reply,
                                          aligns its receiver
2      aligns after the map reply         sends aligned request when
                                          aligned
3      sends aligned reply, enters        enters ACTIVE on receiving it
       ACTIVE when it has left the line
=====  =================================  ==================================

At the default bit time the repair takes 1,222 cycles from ``dk_lane_failed``
to both dies in ACTIVE, and it stays within 2,000 cycles up to a bit time of
6 (see the design document for the measurements). A lost message on this path
adds one resend period.

``ev_repair`` pulses on the return to ACTIVE when the die's own receive map
changed during the retrain. A retrain that cannot find 8 good lanes fails
training (FAILED). A retrain that is not back in ACTIVE within 2,048 bit
times, or whose training request fails after 8 sends, loses the link and
trains again from RESET.

Link loss, far reset and failure
--------------------------------

The link is lost when training starts again from RESET or fails while
``ls_link_up`` is high. ``ls_flush`` then pulses for one cycle, in the first
cycle of RESET or FAILED, and ``ls_link_up`` falls in the same cycle.

A reset of the far die alone shows up first as its break (section Sideband
frame) and then as its SBINIT request. A die in ACTIVE or RETRAIN that
receives any SBINIT request, or a die in LANETEST, MAP or DESKEW that receives
one without ``heard``, goes to RESET and trains again. An SBINIT request with
``heard`` in LANETEST, MAP or DESKEW is a late copy from the far die's SBINIT
and is only answered.

A break is handled like a received SBINIT request without ``heard``, except
that it is not answered and sets nothing that a request sets (``heard``, the
far session, ``ls_far_report``). In ACTIVE, RETRAIN, LANETEST, MAP and DESKEW
the die goes to RESET in the next cycle, with ``ls_flush`` when
``ls_link_up`` was high, and trains again. In RESET, SBINIT and FAILED the
break is ignored. The surviving die thus hears of a far reset about 76 bit
times after it, plus the rest of a frame that the reset cut, well before its
deskew fails the far die's lanes (513 cycles at least at the defaults). A
reset of one die therefore does not send the other through FAILED at the
default settings.

The far die can enter RETRAIN and send a map request in the cycles before
our SBINIT request reaches it, so a map request can arrive while we are in
RESET or SBINIT, and also in FAILED. In these three states a map request is
ignored. It is not run and not answered, not even from the store when it
repeats the stored tag, and ``ls_tx_map``, ``ls_tx_reverse`` and
``ls_tx_width8`` keep their values. The far die resends it and leaves RETRAIN
on our SBINIT request, on our error message or on its own retrain timeout.
Nothing is lost by ignoring it, because no map request of the current session
can arrive in SBINIT. The far die sends its first one from MAP, which it
reaches only after our test request.

The rule covers map requests only. A test or aligned request that repeats the
stored tag is still answered from the store in RESET and FAILED. A far die
that takes such an aligned reply returns to ACTIVE with our lanes ``OFF`` and
stays there until our SBINIT request arrives, or until its deskew fails the
lanes and its retrain times out, which ends in the same link loss.

The AXI slave side pulses ``as_rsp_err`` when it finds a response stream that
it cannot parse (AXI slave specification, Malformed R descriptors). From then
on response credit can leak until the next flush, so the far master may stall
with reads outstanding. A die in ACTIVE or RETRAIN therefore treats the pulse
like a received SBINIT request. In the next cycle it enters RESET, pulses
``ls_flush`` and drops ``ls_link_up``, and after the RESET wait it trains
again from SBINIT. The pulse takes priority over a retrain cause in the same
cycle. In every other state the flit layer is already down and the pulse is
ignored. The die counts no retrain and no training failure for it, because
``as_rsp_err`` is already counted in STAT_RSP_ERR (Registers, section
Statistics counters).

The far die sees nothing but our SBINIT request, which carries ``heard`` = 0
as after a reset of ours. It goes from ACTIVE or RETRAIN to RESET on it,
pulses its own ``ls_flush`` and trains again with us. Our lanes are ``OFF``
from RESET on, and unlike a reset this sends no break, so the far die's
deskew can fail our lanes first. If the far die's deskew fails its mapped lanes while it is still in ACTIVE, before
the request arrives, the far die enters RETRAIN, finds fewer than 8 good lanes
and fails training. It then pulses ``ls_flush`` on entering FAILED, counts one
retrain and one training failure, and trains again with us after its
back-off. The request arrives after the RESET wait and one frame, plus the
rest of a frame that was already on our line. With the default marker period
and lane fail limit and a bit time of 4, the far die only goes through FAILED
when such a frame delays the request.

The replay unit raises ``rp_no_progress`` when retrains have stopped helping
(replay specification, Acting on acks and naks). While it is high, a retrain
cause in ACTIVE other than a lane failure (``rp_retrain_req``,
``cfg_retrain_req`` or a map request with a new tag that repeats the transmit
map) takes the link down exactly as ``as_rsp_err`` does, in place of the
retrain. In the next cycle the die enters RESET, pulses ``ls_flush``, drops
``ls_link_up`` and pulses ``ev_link_fail``, and after the RESET wait it trains
again from SBINIT with a new lane test. Its SBINIT request (``heard`` = 0)
takes the far die down too, and a far die in RETRAIN for the map request that
we did not follow waits there until that request arrives. The level is
sampled only in ACTIVE, and in every other state it changes nothing. The die
counts no retrain and no training failure for this loss, and a
``cfg_retrain_req`` turned into it is counted as refused. ``ev_link_fail``
pulses whenever the level and such a cause meet in ACTIVE, also when a
received SBINIT request or ``as_rsp_err`` takes the link down in the same
cycle, and it is counted in STAT_LINK_FAIL (Registers, section Statistics
counters).

A lane failure still starts a retrain while the level is high, whether it is
our own (``dk_lane_failed`` on a lane of ``ls_rx_map``) or the far die's (a
map request with a new tag and a changed map), and also when it meets one of
the other causes in the same cycle. The retrain then runs as any other. A
far lane failure makes us the follower, we answer the map request, keep our
receive map and align, and a software request in that cycle joins the
retrain and is not refused. ``ev_link_fail`` does not pulse, and the entry
into RETRAIN is counted in ``ev_retrain`` and, with flits outstanding, in
the replay unit's count of retrains without progress. This keeps a repair
within its time budget whichever die lost the lane. Repairs cannot go on for
ever at the level, because every repair removes a lane until the next
SBINIT. At most 10 repairs in one direction can succeed (18 good lanes down to
8), and the next lane failure in that direction fails training.

For example, die A has ``rp_no_progress`` high because its flits to B keep
failing their CRC, and a mapped lane of B's receiver then fails. B enters
RETRAIN and sends a map request without that lane. A finds the map changed,
enters RETRAIN as the follower, takes the new transmit map, replies and
aligns, and both dies return to ACTIVE with ``ls_link_up`` high throughout,
``ev_repair`` on B and ``ev_link_fail`` on neither. A's level is still high
afterwards if no ack moved ``A``, so A's next replay request takes the link
down.

Note that ``ls_flush`` follows ``as_rsp_err`` by one cycle, so a response
ahead of the malformed descriptor that the AXI slave side has not yet
applied by then ends with SLVERR, as at any flush (AXI slave specification,
Link states).

Training fails in SBINIT as described there, and in LANETEST, MAP and DESKEW
on a training request sent 8 times without reply, on 4,096 bit times in one
state, on too few good lanes, or on an error message from the far die. The die
then enters FAILED, pulses ``ev_train_fail``, raises ``ls_failed`` and sends
one error message (code 0x01) when its reply slot is next free. After 1,024
bit times it enters RESET and trains again. A die in RETRAIN that receives an
error message also fails. In FAILED the die still answers SBINIT requests and
register requests, and the register window stays open.

Errors and corner cases
-----------------------

=================================================  ===========================================
Case                                               Outcome
=================================================  ===========================================
CRC error or unknown type                          frame dropped, one ``ev_sb_err`` pulse
low stop bit, line high within one bit time        frame dropped, one ``ev_sb_err`` pulse
low stop bit, line still low one bit time later    break: frame dropped, no ``ev_sb_err``,
                                                   RESET from LANETEST to RETRAIN
start bit shorter than half a bit                  ignored, no ``ev_sb_err``
lost or corrupted request or reply                 resend after 256 bit times, same tag
repeated request, reply stored                     stored reply sent, request not run
register request with a stamp of another session   refused, requester ends it with ``err``
register request before the far die was heard      dropped, no answer
repeated request, reply not ready                  no answer, the requester resends
training request unanswered 8 times                FAILED in training, RESET in RETRAIN
register request unanswered 5 times                ``sb_rw_rsp_err``
seven register requests given up in a row          next request replaced by a flush, which
                                                   reopens the window when it is answered
far die reset alone, cutting a frame or not        break about 76 bit times later, link
                                                   lost, both dies train from SBINIT
``as_rsp_err`` in ACTIVE or RETRAIN                link lost, our SBINIT request takes the
                                                   far die down, both train from SBINIT
``as_rsp_err`` in any other state                  ignored
retrain cause in ACTIVE with ``rp_no_progress``    link lost as on ``as_rsp_err``,
high, other than a lane failure                    ``ev_link_fail``, both train from SBINIT
lane failure of either die with                    retrain and repair as usual, no
``rp_no_progress`` high (far: a map request with   ``ev_link_fail``
a new tag and a changed map)
map request in RESET, SBINIT or FAILED             ignored, no reply, also not from the store
both dies reset together                           both train from SBINIT, no
                                                   ``ev_sb_err`` and no break
receiver reset in the middle of far frames         no start bit until armed, no frame
                                                   taken that was not sent whole
fewer than 8 good lanes in LANETEST or RETRAIN     FAILED, error message to the far die
mapped lane dies during RETRAIN                    no alignment, the retrain times out and
                                                   the link is trained again from RESET
failure of an unmapped lane                        ignored until the next full training
retrain requested outside ACTIVE                   refused, one ``ev_retrain_drop`` pulse
map request and local retrain cause in one cycle   one retrain, as the far die's follower
both dies start a retrain at once                  both send map requests, both send aligned
                                                   requests, both return to ACTIVE
=================================================  ===========================================

Lane unit assumptions
---------------------

The ltsm relies on the rules of the lanes specification (Lanes and deskew,
sections Receiver and Reset). In particular, ``dk_aligned`` is low from the
cycle after ``ls_rx_mode`` leaves ``ALIGN`` and ``DATA`` or ``ls_rx_map``
changes until a new alignment, ``dk_lane_failed`` clears when alignment is
dropped, and markers carry transmit lane numbers.

Ports
-----

All ports are synchronous to ``clk`` except ``sb_rx``. While ``rst_n`` is low
every valid, ready, pulse and status output is low, ``sb_tx`` is low and both
lane modes are ``OFF``. From the first clock edge in reset ``ls_state`` is
RESET.

=====================  ====  =====  ==================================================
Port                   Dir   Width  Meaning
=====================  ====  =====  ==================================================
``sb_tx``              out   1      sideband transmit line, idles high, low in reset
                                    and in the break after it
``sb_rx``              in    1      sideband receive line, asynchronous
``cfg_sb_bit_time``    in    8      cycles per sideband bit, values below 3 act as 3
``cfg_retrain_req``    in    1      software retrain request, sampled in ACTIVE
``ls_tx_mode``         out   2      transmit lane mode (``ABD_LMODE_*``)
``ls_tx_map``          out   18     transmit lanes, own numbering
``ls_tx_reverse``      out   1      count logical transmit lanes from lane 17
``ls_tx_width8``       out   1      8 logical transmit lanes
``ls_rx_mode``         out   2      receive lane mode
``ls_rx_map``          out   18     receive lanes, own numbering
``ls_rx_reverse``      out   1      the link arrives reversed
``ls_rx_width8``       out   1      8 logical receive lanes
``ls_test_clear``      out   1      one-cycle pulse, clear the lane test counters
``lr_test_err``        in    288    lane test error counts, 16 bits per lane
``dk_aligned``         in    1      mapped receive lanes aligned
``dk_lane_seen``       in    18     marker seen on the lane
``dk_lane_id``         in    90     lane number of that marker, 5 bits per lane
``dk_lane_failed``     in    18     mapped lane failed its marker check
``ls_active``          out   1      ACTIVE
``ls_link_up``         out   1      trained since the last link loss
``ls_link_init``       out   1      first cycle of the first ACTIVE after SBINIT
``ls_flush``           out   1      one-cycle pulse when the link is lost
``ls_failed``          out   1      FAILED, in the training back-off
``ls_retrain``         out   1      RETRAIN
``rp_retrain_req``     in    1      retrain request of the replay unit, sampled in
                                    ACTIVE
``as_rsp_err``         in    1      one-cycle pulse when the AXI slave side cannot
                                    parse the response stream, drops the link in
                                    ACTIVE and RETRAIN
``rp_no_progress``     in    1      level, retrains make no progress, turns a retrain
                                    cause other than a lane failure into a link loss
``dl_report_known``    in    1      report bit ``K`` for our SBINIT requests
``dl_report_seq``      in    8      reported number ``E`` for them
``ls_far_report``      out   1      one-cycle pulse per SBINIT request received
``ls_far_known``       out   1      its bit 49, valid with the pulse
``ls_far_seq``         out   8      its bits 47:40, valid with the pulse
``rg_rw_req_*``        in           remote register request (valid, write, addr,
                                    wdata)
``sb_rw_req_ready``    out   1      the request is taken
``sb_rw_rsp_*``        out          response (valid, rdata, err), one per request
``sb_ra_req_*``        out          local access for the far die (valid, write,
                                    addr, wdata), valid for one cycle
``rg_ra_rsp_*``        in           its answer (valid, rdata, err)
``ls_state``           out   4      ltsm state (``ABD_LS_*``)
``ev_retrain``         out   1      one-cycle pulse on entering RETRAIN
``ev_repair``          out   1      one-cycle pulse on ACTIVE after a retrain that
                                    changed the receive map
``ev_train_fail``      out   1      one-cycle pulse on entering FAILED
``ev_sb_err``          out   1      one-cycle pulse per dropped frame other than a
                                    break
``ev_retrain_drop``    out   1      one-cycle pulse per refused ``cfg_retrain_req``
                                    cycle
``ev_link_fail``       out   1      one-cycle pulse, link taken down because retrains
                                    made no progress
=====================  ====  =====  ==================================================

Timing constants
----------------

=========================================  ============================
Constant                                   Value
=========================================  ============================
RESET wait                                 16 cycles
shortest bit time                          3 cycles
break after reset, then high               76 bit times, 2 bit times
receiver arming after reset                75 bit times high, or 75 low
                                           and 1 high
idle between frames                        2 cycles at least
request resend period                      256 bit times after the frame
training request sends                     8
register request sends                     5
register give-ups before a flush           7
session number                             4 bits, modulo 16
lane test settle, window                   128 cycles, 512 cycles
lane error limit                           below 4 errors in the window
alignment hold-off                         4 cycles after entry
step timeout (SBINIT to DESKEW)            4,096 bit times
retrain timeout                            2,048 bit times
back-off in FAILED                         1,024 bit times
=========================================  ============================
