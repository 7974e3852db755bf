Lanes and deskew
================

Each direction of the link runs over 18 physical lanes that move one 64-bit
word per lane per cycle. The transmitter cuts every lane into frames, each an
alignment marker word followed by scrambled data words, and all 18 lanes run
the same frame at the same time. The receiver finds the markers, lines the
lanes up again across up to two words of skew, checks every marker, removes
the scrambling and rebuilds the 1024-bit beats of the flit layer from the good
lanes. This page gives everything that can be seen on ``phy_tx_data`` and
``phy_rx_data`` and on the unit buses between the lane units, the ltsm and the
flit layer.

Lane words
----------

Lane ``l`` uses bits ``64*l+63:64*l`` of ``phy_tx_data`` and ``phy_rx_data``.
Bit 0 of a lane word is the first bit in time as far as the scrambler is
concerned. Physical lane numbers are those of the die's own ports. The channel
may reverse the lanes, so that transmit lane ``k`` arrives on receive lane
``17 - k``.

A marker word is never scrambled and has this layout.

=====  ================================================
Bits   Content
=====  ================================================
63:32  ``0xB4D2E17C`` (``ABD_MK_MAGIC_HI``)
31:24  marker count, the same on all lanes of one frame
23:21  zero
20:16  transmit lane number ``k`` (0 to 17)
15:0   ``0x5A3C`` (``ABD_MK_MAGIC_LO``)
=====  ================================================

For example the marker with count 5 on transmit lane 3 is
``0xB4D2E17C05035A3C``. The count starts at 0 after reset and increases by one
(modulo 256) with every marker the transmitter sends, in every mode.

A word *looks like a marker* when bits 63:32, 23:21 and 15:0 match the layout
above, whatever its count and lane number. A marker is *good* when the whole
word equals the marker the receiver expects at that position.

Frames
------

A frame is one marker word followed by ``N`` data words on every lane. ``N`` is
16 for a frame that starts while the transmitter is in ``TEST`` or ``ALIGN``
mode. A frame that starts in ``DATA`` mode is a *data frame* and has
``N = P`` words, where ``P`` is ``cfg_marker_period`` with its two low bits
cleared, and 4 when that is less than 4. A data frame ends early, after its
16th word, when the transmitter has left ``DATA`` mode by the time it builds
that word and ``P`` is more than 16. Both dies must be programmed with the same
marker period, because the receiver looks for the end of a frame only after 16
and after ``P`` words, and the period should only be changed while neither
direction is in ``DATA`` mode.

Scrambler
---------

Every lane has its own additive scrambler on the sequence ``s`` of PRBS31,
``s[n] = s[n-31] XOR s[n-28]`` (polynomial x^31 + x^28 + 1). At every marker
the sequence restarts from the lane seed:

``seed(k) = 0x4B3C2D1E XOR (k repeated six times as 5-bit groups)``, that is
``0x4B3C2D1E ^ (k << 25 | k << 20 | k << 15 | k << 10 | k << 5 | k)``,

and ``s[i]`` is bit ``i`` of the seed for ``i`` from 0 to 30. The keystream
starts at ``s[31]``. Data word ``j`` of a frame (``j = 0`` for the word after
the marker) on transmit lane ``k`` is XORed with the keystream bits
``s[31 + 64*j]`` to ``s[31 + 64*j + 63]``, the first of them on bit 0. Every
data word of the frame consumes 64 keystream bits, whether it carries flit
data or not. A seed is never zero, so the sequence never locks up.

==========  ==============  ======================  ======================
Lane ``k``  Seed            Keystream word 0        Keystream word 1
==========  ==============  ======================  ======================
0           ``0x4B3C2D1E``  ``0xD8086ED5125BA8BD``  ``0x71DA13DB9184B187``
1           ``0x492CA93F``  ``0x3C040DCDC0093C18``  ``0xB53D077EBDC2463A``
17          ``0x6824EB2F``  ``0xFEC23C41C520764A``  ``0xDB4E4D2C308D3DE4``
==========  ==============  ======================  ======================

A data word that carries nothing is *filler* and is sent as the bare
keystream, that is a scrambled zero.

Transmitter
-----------

The transmitter holds one word for all 18 lanes on ``phy_tx_data``. In every
cycle where ``phy_tx_ready`` is high the PHY takes that word and the
transmitter puts the next one on the port in the following cycle. While
``phy_tx_ready`` is low the word does not change and nothing advances. All
inputs (``ls_tx_mode``, ``ls_tx_map``, ``ls_tx_reverse``, ``ls_tx_width8``,
``cfg_marker_period`` and the beat) are sampled in the cycle in which the PHY
takes the previous word, and that sample decides the next word.

=========  =================================================================
Mode       Words sent
=========  =================================================================
``OFF``    Zero words, from the next word on, or from the end of the flit
           slot when the slot carries a flit. The next non-zero word after
           ``OFF`` is a marker.
``TEST``   16-word frames of filler on all 18 lanes.
``ALIGN``  The same as ``TEST``. The two modes differ only at the receiver.
``DATA``   Data frames. Flit beats go out on the mapped lanes, filler on the
           others.
=========  =================================================================

**Lane map.** The lanes set in ``ls_tx_map`` are listed from lane 0 upwards, or
from lane 17 downwards when ``ls_tx_reverse`` is set, and logical lane ``i``
goes out on entry ``i`` of that list (entry 0 first). Logical lanes 0 to 15 are
used, or 0 to 7 when ``ls_tx_width8`` is set, and any further mapped lane
carries filler. Map, reversal and width are taken with every marker (and with
every word in ``OFF`` mode) and hold for the whole frame, so a change between
markers takes effect with the next frame.

**Flit slots.** The data words of a data frame are grouped into flit slots of
two words (16 lanes) or four words (8 lanes), starting with the first word
after the marker. At the first word of a slot the transmitter takes a beat
when ``ls_tx_mode`` is ``DATA`` and ``rp_beat_valid`` is high, and the slot
then carries that flit. Its second beat is taken at the slot's second beat
word, in whatever mode. If no beat is taken at the first word, the whole slot
is filler. So a flit never straddles a marker and the first word after every
marker starts a flit. ``OFF`` also waits for the end of a slot that carries a
flit, because the flit layer still offers the second beat when the link is
lost (``ls_flush``) and a zero word in its place would cut the flit. At 16
lanes a beat takes one word, in which logical lane ``i`` carries beat bits
``64*i+63:64*i``. At 8 lanes a beat takes two words, and logical lane ``i``
carries bits ``64*i+63:64*i`` in the first and bits ``512+64*i+63:512+64*i``
in the second.

``lt_beat_ready`` is high in a cycle where ``phy_tx_ready`` is high and the
word being built is a beat word of a data frame, either the first word of a
slot while the mode is ``DATA`` or the second beat word of a slot that carries
a flit. At 8 lanes it is never high in two cycles in a row. The source must
offer the second beat of a flit whenever ``lt_beat_ready`` asks for it. Once
it has given the first beat, a flit whose second beat is missing is sent with
filler in its place.

**Time stamp.** When the PHY takes the first word of the first beat of a time
flit (``rp_beat_first`` and ``rp_beat_time`` set when the beat was taken),
``lt_time_stamp_valid`` is high for one cycle in the following cycle, and
``lt_time_stamp`` holds ``tm_mono`` of the cycle in which the PHY took it.

The table shows one 16-lane data frame with ``P = 8`` that carries two flits
A and B and one filler slot.

====  ==========  ================================================
Word  Lane ``k``  Content
====  ==========  ================================================
0     all         marker, count ``c``
1, 2  mapped      A beat 0, A beat 1, each XOR keystream word 0, 1
3, 4  all         filler (keystream words 2 and 3)
5, 6  mapped      B beat 0, B beat 1, XOR keystream words 4 and 5
7, 8  mapped      next flit or filler
9     all         marker, count ``c + 1``
====  ==========  ================================================

Receiver
--------

Deskew and lane receive see only the words of cycles where ``phy_rx_valid`` is
high, and ``phy_rx_valid`` applies to all 18 lanes at once. In ``OFF`` mode the
receiver ignores its input and delivers nothing.

Lane sightings
~~~~~~~~~~~~~~

Every receive lane has a tracker in every mode but ``OFF``. A word that looks
like a marker is a marker sighting. It sets ``dk_lane_seen[l]``, puts its lane
number on ``dk_lane_id[5*l+4:5*l]`` and restarts the lane's count of data
words. A lane that has been seen also treats the word at the position where its
next marker is due as a marker, whatever it holds. That is after 16 data words
in ``TEST`` mode, and in the other modes after 16 words when the word there
looks like a marker, otherwise after ``P`` words (after ``P`` words first when
``P`` is below 16). A lane whose due marker does not look like one
``cfg_lane_fail_limit`` times in a row (at least once) loses ``dk_lane_seen``
until its next sighting.

Lane test
~~~~~~~~~

In ``TEST`` mode every lane is descrambled on its own with the seed of the
lane number of its first sighting. Every data word after that first sighting
adds its count of one bits (after descrambling) to the lane's 16-bit counter on
``lr_test_err[16*l+15:16*l]``, which saturates at 65,535. Marker words,
including due markers that are damaged, count nothing, so one bit error in a
marker costs nothing and the next frame is checked normally. A dead lane that
never shows a marker keeps ``dk_lane_seen[l]`` low and counts nothing, so
``dk_lane_seen`` must be part of any judgement of a lane. The counters hold in
the other modes. ``ls_test_clear`` high in cycle ``x`` zeroes every counter
from cycle ``x + 1`` and discards each word presented on ``phy_rx_data`` in
cycle ``x - 2`` or earlier that was not counted yet. A word presented in cycle
``t`` is counted in the value seen in cycle ``t + 5``.

Alignment
~~~~~~~~~

In ``ALIGN`` and ``DATA`` modes the lanes of ``ls_rx_map`` are aligned. The
receiver waits for a word in which every mapped lane has been seen, every
mapped lane's last marker came at most two words ago, one of them in this word,
and all of those markers carry the same count. Each lane is then delayed by the
age of its marker, so that all lanes continue from the same frame word. Skew of
more than two words never aligns. ``dk_aligned`` rises together with the next
marker after that, which is the first word that deskew delivers on
``dk_valid``, and from then on every valid word is delivered with all mapped
lanes lined up. Alignment is dropped and searched again whenever ``ls_rx_map``
or ``ls_rx_reverse`` changes or the mode leaves ``ALIGN`` and ``DATA``. In
``ALIGN`` mode it is also dropped when the far transmitter has restarted its
frames, that is at a marker position where the marker is bad on every mapped
lane, or at a word that is not a marker position but looks like a marker on
every mapped lane. New frames that happen to start at a marker position are
simply followed. In ``DATA`` mode alignment is kept, and a restart shows as bad
markers.

Marker check and lane failure
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Once aligned, the receiver keeps one frame count for all mapped lanes. After
16 data words the next word is a marker position if it looks like a marker on
at least one mapped lane, and otherwise the marker position is after ``P``
words (the two cases swap when ``P`` is below 16). This follows a transmitter
that moves between 16-word and ``P``-word frames. At each marker position the
word on every mapped lane ``l`` is compared with the expected marker: the
magic fields, a count one higher than the previous marker position, and the
lane number ``17 - l`` when ``ls_rx_reverse`` is set, ``l`` otherwise.

A mapped lane whose marker is not good has a bad marker. The word is still
treated as that lane's marker, so alignment and descrambler reseeding carry
on from the expected position and the lane's data stay intact. Each marker
position with at least one bad marker on a mapped lane gives one pulse of
``ev_marker_err``, in the same cycle as that marker on the deskew output. When
a lane has ``cfg_lane_fail_limit`` bad markers in a row (a limit of 0 counts as
1), ``dk_lane_failed[l]`` is set and stays set until alignment is dropped. A
good marker ends the run. Only mapped lanes are checked and reported.

Arrival stamp
~~~~~~~~~~~~~

``dk_stamp`` is ``tm_mono`` of the cycle in which the word was presented with
``phy_rx_valid`` on the earliest lane of the map the link came up with, whether
or not that lane is still mapped. In ``TEST`` mode it is the cycle of the word
itself. Lanes here are physical lanes (the index of ``phy_rx_data`` and
``ls_rx_map``, before reversal).

Deskew takes the stamp from tap ``s`` (0 to 2) of the shifted stamps, where tap
0 belongs to the latest mapped lane. Every lane ``l`` has a signed offset
``e(l)`` from -2 to 2 with a valid bit. Reset, and every cycle in ``TEST``
mode, clear the valid bits. With ``delay(l)`` the delays taken at an
alignment:

* If a mapped lane has a valid offset, ``c`` is the lowest such lane and ``s``
  becomes ``e(c) + delay(c)``, limited to 0 to 2. Otherwise ``s`` becomes the
  largest delay of the mapped lanes, which is the earliest mapped lane.
* Every mapped lane then sets ``e(l) = s - delay(l)`` and marks it valid.
  Unmapped lanes keep theirs.

``s`` changes at no other time. Only training from SBINIT passes through
``TEST`` mode, so only a link up starts without offsets. A retrain only removes
lanes, and lanes that were never mapped number at most two after a 16-lane link
up and at most seven after an 8-lane one. Every later map of 8 or 16 lanes
therefore holds a lane with a valid offset, and a retrain can never fall back
to the earliest lane of its own map.

Lane receive
~~~~~~~~~~~~

At every marker each lane's descrambler restarts from ``seed(17 - l)`` when
``ls_rx_reverse`` is set and from ``seed(l)`` otherwise. The lanes set in
``ls_rx_map`` are listed from lane 0 upwards, always in ascending order, and
logical lane ``i`` is read from entry ``i`` of that list. At 16 lanes each data
word makes one beat. At 8 lanes the first data word after a marker gives beat
bits 511:0 and the next one bits 1023:512, and so on in pairs.

A beat that is all zero after descrambling is filler and is dropped. Such a
beat can never belong to a flit, because its last four bytes would have to
hold the CRC-32 of 124 zero bytes, which is ``0x15D70E0C``. Every other beat
is labelled by its place in its flit slot, counted from the marker exactly as
the transmitter places it. The first beat word of a slot gives
``lr_beat_first`` high and the second beat word gives it low. In ``DATA`` mode
every first beat is delivered on ``lr_beat_valid``, and a second beat is
delivered only when the first beat of its own slot was delivered. No beat is
delivered in any other mode, so when the receiver enters ``DATA`` mode halfway
through a flit it drops the rest of that flit. ``lr_beat_stamp`` carries
``dk_stamp`` of the beat's first word.

A second beat that is not filler, arrives in ``DATA`` mode and follows a
filler first beat in its own slot is dropped and counted. It gives one pulse of
``ev_beat_drop`` in the cycle in which ``lr_beat_valid`` would have carried
it, which is 3 cycles after its last word reached the latest lane. The first
beat is tested on all of its words, in ``ALIGN`` mode as in ``DATA`` mode, so a
slot that started in ``ALIGN`` mode with filler counts as well. A second
beat whose first beat was not filler but arrived before ``DATA`` mode is
dropped without a pulse. The register ``STAT_BEAT_DROP`` counts the pulses.

Because the label comes from the position and the second beat needs its own
first beat, every second beat on ``lr_beat_valid`` directly follows the first
beat of its own slot, and beats of two flit slots are never paired. A flit
never starts with a filler beat, so a second beat after filler can only be
damage. A bit error in a filler word costs only its own slot. In the first
beat position the damaged word arrives as a lone first beat, which the receive
check drops when the next first beat comes. In the second beat position it is
dropped here. For example, at 16 lanes flit A goes out with filler in place of
its second beat (its source did not offer it), the next slot is empty, and the
second word of that slot takes a bit error. The receive check holds A's first
beat, the lane receiver drops the damaged word with one ``ev_beat_drop``
pulse, and A's first beat is dropped when the next flit starts. Were the
damaged word delivered, the receive check would pair it with A's first beat,
and four particular bit errors in a filler word are enough to pass the CRC of
the second half.

Latency
-------

The receive path never stalls and never waits for anything but the latest lane.

============================================================  ========  =======
Path                                                          16 lanes  8 lanes
============================================================  ========  =======
last word of a beat on the latest lane to ``lr_beat_valid``   3         3
first word of a beat on the latest lane to ``lr_beat_valid``  3         4
word on ``phy_rx_data`` to ``dk_valid``                       2         2
beat taken (``lt_beat_ready``) to its first word on the port  1         1
============================================================  ========  =======

The receive figures were measured by the ``lane_latency`` test of the lane unit
testbench (``dv/unit/lane``), which also checks that every beat of every other
test arrives exactly 3 cycles after its last word reached the latest lane.

Errors and corner cases
-----------------------

================================================  =============================================
Case                                              Outcome
================================================  =============================================
bit error in a data word                          passed on in the beat, the CRC finds it
bit error in the first beat of an empty slot      delivered as a lone first beat, no other
                                                  beat moves
bit error in the second beat of an empty slot     dropped, one ``ev_beat_drop`` pulse, no
                                                  other beat moves
bit error in a marker of a mapped lane            one ``ev_marker_err`` pulse, lane kept,
                                                  data intact
``cfg_lane_fail_limit`` bad markers in a row      ``dk_lane_failed[l]`` set, data of the
                                                  other lanes intact
marker missing (another word in its place)        same as a bad marker
16-word frame, marker bad on all mapped lanes     with ``P`` above 16 the frame is taken as a
                                                  ``P``-word frame, so in ``DATA`` every mapped
                                                  lane fails after the limit and in ``ALIGN``
                                                  alignment is searched again
wrong lane number in the marker                   bad marker on every marker
far transmitter reset                             in ``DATA`` bad markers on all mapped lanes,
                                                  which all fail, in ``ALIGN`` alignment is
                                                  searched again
skew above two words                              no alignment, ``dk_aligned`` stays low
``phy_rx_valid`` low                              the cycle is skipped, nothing is lost
``phy_tx_ready`` low                              the word is held, nothing advances
transmitter mode change in mid-frame              takes effect at the next marker, and a data
                                                  frame ends after 16 words or after ``P``
transmitter goes ``OFF`` in mid-frame             zero words from the next word on, or after
                                                  the rest of a slot that carries a flit, so
                                                  the owed second beat still goes out
transmitter map change in mid-frame               takes effect at the next marker
receiver map change                               alignment searched again, no words
                                                  delivered until ``dk_aligned``
receiver in ``DATA``, far side in ``ALIGN``       the filler beats are dropped, nothing is
                                                  delivered
far side in ``DATA``, receiver in ``ALIGN``       flits are lost until the receiver enters
                                                  ``DATA``, and delivery starts at a flit start
marker periods differ between the dies            markers not found, all mapped lanes fail
``rp_beat_valid`` low for the second beat         filler in its place, the flit is dropped as
                                                  a first beat without its second
``ls_test_clear`` in the cycle a word is counted  the clear wins
================================================  =============================================

Reset
-----

While ``rst_n`` is low ``phy_tx_data`` is zero and ``lt_beat_ready``,
``lt_time_stamp_valid``, ``dk_valid``, ``ev_marker_err``, ``lr_beat_valid``
and ``ev_beat_drop`` are low. After reset the marker count is 0, no lane is
seen or aligned, no lane has failed and every lane test counter is zero. The
lane units have no state that survives a reset, and a reset of the far die
looks like lanes that stop showing good markers.

Signals
-------

=======================  ===  =====  =========================================
Signal                   Dir  Width  Meaning
=======================  ===  =====  =========================================
``ls_tx_mode``           in   2      ``OFF``, ``TEST``, ``ALIGN``, ``DATA``
``ls_tx_map``            in   18     transmit lanes in use, own numbering
``ls_tx_reverse``        in   1      count logical lanes from lane 17
``ls_tx_width8``         in   1      8 logical lanes
``cfg_marker_period``    in   16     ``P``, data words per data frame
``rp_beat_*``            in          beat, first-beat and time-flit flags
``lt_beat_ready``        out  1      the beat is taken
``lt_time_stamp_valid``  out  1      departure stamp of a time flit
``lt_time_stamp``        out  64
``ls_rx_mode``           in   2      receive mode
``ls_rx_map``            in   18     receive lanes in use
``ls_rx_reverse``        in   1      the far transmitter numbers lanes from 17
``ls_rx_width8``         in   1      8 logical lanes
``cfg_lane_fail_limit``  in   4      bad markers in a row that fail a lane
``ls_test_clear``        in   1      zero the lane test counters
``dk_aligned``           out  1      mapped lanes aligned and delivered
``dk_lane_seen``         out  18     marker sighting per lane
``dk_lane_id``           out  90     lane number of the last sighting
``dk_lane_failed``       out  18     mapped lane failed its markers
``ev_marker_err``        out  1      a marker position with a bad marker
``lr_beat_*``            out         beat, first flag and arrival stamp
``lr_test_err``          out  288    lane test one-bit counts
``ev_beat_drop``         out  1      second beat dropped after a filler first
                                     beat
=======================  ===  =====  =========================================