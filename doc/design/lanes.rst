Lane and deskew design
======================

The lane layer is three units. ``abd_lane_tx`` builds the 18 lane words of
each cycle, ``abd_deskew`` lines up the received lanes, and ``abd_lane_rx``
descrambles, unmaps and hands beats to rxcheck. The PRBS31 step they share is
a function in ``rtl/lane/abd_lane_prbs.vh``, included by the per-lane modules
of the transmitter and the receiver. The formats and rules are in the lane
specification (Lanes and deskew). This page explains how the logic does it.

Structure
---------

The transmit and receive units are each built from one module per lane and a
lane map cut into two bit slices. The unit module itself keeps the frame or
beat control and the lane ranks. We split them this way so that every piece
can be laid out on its own, because a whole lane unit is past the size that
routes here. Deskew is one flat module.

=====================  =========  ==================================================
Module                 Instances  Contents
=====================  =========  ==================================================
``abd_lane_tx``        1          frame sequencing, lane ranks (``sel_reg``,
                                  ``used_reg``), flit slot state, departure stamp
``abd_lane_tx_lane``   18         scrambler state, marker word, ``word_reg``
``abd_lane_tx_map``    2          32 bits of every lane's beat word select and of
                                  ``upper_reg``
``abd_lane_rx``        1          lane select (``sel_reg``), beat assembly
``abd_lane_rx_lane``   18         descrambler state, lane number in ``TEST``,
                                  lane test pipeline and error counter
``abd_lane_rx_unmap``  2          32 bits of every logical lane's select
=====================  =========  ==================================================

A lane module gets its physical lane number as the parameter ``LANE``, which
sets only constants (the lane field of the marker and the scrambler seed).
Slice ``s`` of a map carries bits ``32*s`` to ``32*s+31`` of every lane word,
so the two slices are the same module with the same select inputs. The unit
ports and their cycle behaviour are those of the flat modules before the
split.

Transmit
--------

The transmitter is one register stage. The ``word_reg`` of each lane module
drives its part of ``phy_tx_data`` directly, and in a cycle where
``phy_tx_ready`` is high we build the next word from the current inputs and
load it. Because ``lt_beat_ready`` is the only combinational output and it
depends on ``phy_tx_ready`` and a few state bits, the replay unit sees a plain
valid/ready handshake and the PHY sees a registered word.

The frame state is small: ``marker_next_reg`` (the next word is a marker),
``pos_reg`` (data words built in this frame), ``data_frame_reg``, the 8-bit
marker count, and ``flit_word_reg`` with ``live_reg`` for the position inside
a flit slot. A slot either carries a flit from its first word or is filler to
its end. That keeps flits on fixed boundaries inside the frame, so the
receiver can find flit starts by counting from the marker, and a frame length
that is a multiple of four always ends between flits.

``OFF`` is held back by ``slot_owed`` while the slot in progress carries a
flit (``live_reg`` set past its first word). At a link loss the ltsm drives
``OFF`` in the cycle of ``ls_flush``, and the replay unit still offers the
second beat that the lane is owed. Without the hold we would put zero words
in its place and cut the flit in mid-frame. The slot runs on as in ``ALIGN``
and the zero words start after it, at most three words late at 8 lanes.

Each lane has a 31-bit scrambler state. The keystream of a word is a fixed
XOR network of the state (64 outputs, each the XOR of a few state bits after
synthesis flattens the recurrence), and the next state is the last 31 bits of
the same 95-bit sequence. At a marker the state is loaded with the lane seed,
which is a constant per physical lane.

The lane map is turned into a 5-bit logical index per physical lane
(``sel_reg``) and a used bit. The rank of a lane is a popcount over the lanes
below it (or above it with reversal), computed combinationally from
``ls_tx_map`` and registered only when a marker is built, so a frame never
sees two maps. At 8 lanes the upper half of the beat waits one word in
``upper_reg`` (512 bits). On the second word of such a beat, ``upper_reg``
takes the place of the lower eight beat words at the input of the map, so every
physical lane has a single 16:1 select of 64-bit words, with the top index bit
held low at 8 lanes.

The departure stamp of a time flit needs one flag bit on the word in
``word_reg``. When the PHY takes a flagged word we register ``tm_mono`` and
raise ``lt_time_stamp_valid`` in the next cycle.

Deskew
------

Deskew keeps the last three valid words of every lane in a shift register
(``tap0_reg`` to ``tap2_reg``) that advances only on ``phy_rx_valid``. This is
the per-lane FIFO of the architecture with a read pointer that is fixed once
the lanes are aligned, so we need no pointer arithmetic and no occupancy
tracking, and valid gaps cost nothing because they are common to all lanes.
Next to the words we shift a marker-pattern bit per lane and the ``tm_mono``
of each word, for the arrival stamp.

Every lane has a tracker that runs on ``tap0_reg``. It knows how many data
words have passed since its last marker, so it can predict where the next one
is due, and it counts missed markers in a row. The trackers give the lane
sightings for the lane test (``dk_lane_seen``, ``dk_lane_id``) and feed the
alignment search.

Alignment happens in one cycle. When the latest mapped lane shows its marker in
``tap0_reg`` and every other mapped lane shows the same count at most two words
back, the age of each lane's marker becomes its delay (``delay_reg``, 2 bits
per lane). From then on each lane is read from the tap its delay selects, and a
single group tracker follows the aligned stream. It decides frame length at
word 16 from a vote of all mapped lanes, so one damaged marker cannot throw the
group off. It compares each mapped lane's marker with the exact expected word
and keeps a 4-bit run of bad markers per lane. Bad markers are still treated as
markers, which is what keeps a lane with an occasional bit error aligned and
descrambled. In ALIGN mode we also watch for the far transmitter restarting its
frames, which shows as a bad marker on every mapped lane or a marker on every
mapped lane where none is due, and then simply search again. That keeps
``dk_aligned`` honest while the ltsm waits in DESKEW.

The stamp tap (``stamp_tap_reg``) is set in the cycle after an alignment, and
the lane offsets (``lane_offset_reg``, 3 bits per lane, and
``offset_valid_reg``) in the cycle after that, from ``map_reg``, which still
holds the aligned map then. The lowest mapped lane with a valid offset is
picked every cycle into ``common_reg`` (one-hot) from ``ls_rx_map`` and the
next valid bits, so the priority chain stays off the alignment path. The pick
is current in every cycle that can align, because a map change blocks
alignment for a cycle. An alignment dropped in its first cycle leaves the tap
and the offsets alone. A realignment two cycles after an alignment still reads
the previous delays for the offsets, because ``delay_reg`` only changes at the
end of that cycle.

The output stage (``dk_data_reg`` and friends) registers the aligned word, the
marker flags and the stamp at the stamp tap, so deskew adds two cycles: one
into the taps and one out of the select.

Receive
-------

Each ``abd_lane_rx_lane`` holds the descrambler state of its lane and reseeds
it at every marker. The XOR with the keystream, the 18:1 unmap mux per logical
lane and the zero test of the beat all fit in one cycle, and ``beat_data_reg``
is the only register on the path, so a beat leaves one cycle after its last
word leaves deskew. At 8 lanes the first half waits in ``lower_reg`` with its
zero flag and stamp. The first-beat flag comes from a one-bit counter of beat
words since the marker, filler included, so it follows the flit slots of the
transmitter and a damaged filler word cannot shift the labels of later beats.

At the first beat word of each slot we also note whether that beat was
delivered (``first_kept_reg``) and whether it was filler
(``first_filler_reg``). A second beat is delivered only when
``first_kept_reg`` is set, so the receive check never sees a second beat that
does not belong to the first beat just before it. A second beat that is not
filler but follows a filler first beat is dropped and sets ``drop_reg``,
which drives ``ev_beat_drop`` one cycle later, in the cycle the beat would
have left. Both flags clear at a marker, and ``first_kept_reg`` also clears
when the mode leaves ``DATA``. The filler test of the first beat runs in every
mode, so a slot that starts in ``ALIGN`` with filler still counts its second
beat. For example, at 16 lanes a flit whose first beat is lost to filler and
whose second beat arrives intact gives no beat on ``lr_beat_valid`` and one
pulse of ``ev_beat_drop`` three cycles after the second word reached the
latest lane.

The lane test counters sit on a separate three-stage pipeline (descrambled
word, 64-bit popcount, saturating add) that only runs in ``TEST`` mode, so the
popcount tree is kept off the beat path.

Latency
-------

===============================================  ==================
Stage                                            Cycles
===============================================  ==================
``phy_rx_data`` into ``tap0_reg``                1
tap select into ``dk_data_reg``                  1
descramble and unmap into ``beat_data_reg``      1
total, last word of a beat to ``lr_beat_valid``  3 (16 and 8 lanes)
===============================================  ==================

The skew of the other lanes is absorbed in the taps, so the latency from the
latest lane does not depend on skew. These numbers come from the
``lane_latency`` test of the lane unit testbench, and every other test of that
testbench checks the 3 cycles on every beat. The architecture's budget for
PHY to release buffer is 10 cycles, of which the lane layer uses 3 at 16 lanes
and 4 from the first word at 8 lanes.

Storage
-------

All storage is flops. Nothing here is large enough for the RAM wrappers.

======================================  =========
Item                                    Bits
======================================  =========
deskew taps, 3 words of 18 lanes        3,456
deskew output word                      1,152
deskew stamps (taps and output)         256
deskew stamp tap and lane offsets       95
lane trackers and group state           about 850
transmit word and 8-lane upper half     1,664
scrambler and descrambler states        1,116
receive beat, lower half and test word  2,688
lane test counters and popcounts        414
======================================  =========

Timing
------

The longest paths are in deskew. The alignment search runs from ``tap0_reg``
through the 51-bit pattern compare, the tracker update, the count agreement
over all mapped lanes (an AND and an OR of the counts, not a priority chain)
and the 18-lane reduction into the group state. The marker period is
registered first, so its compares stay off that path. The receive beat path is
an XOR, an 18:1 mux and a 1024-bit OR tree, and the transmit path is a 16:1
beat mux and an XOR.

The table gives the longest path in two-input gates after generic synthesis of
each module alone (Yosys ``synth``, ``abc -g`` to two-input gates, ``ltp``).
There is no make target for this yet. The transmit and receive figures are
those of the flat modules before they were split into submodules.

===============  ============  ======
Module           Longest path  Cells
===============  ============  ======
``abd_lane_tx``  25            44,641
``abd_deskew``   36            20,939
``abd_lane_rx``  27            38,311
===============  ============  ======

Verification
------------

The unit testbench in ``dv/unit/lane`` connects ``abd_lane_tx`` to
``abd_deskew`` and ``abd_lane_rx`` through a Python channel model with
per-lane skew from 0 to 2 words, reversal, stuck and random lanes,
``phy_tx_ready`` and ``phy_rx_valid`` gaps and errors in chosen words. A
reference model written from the specification predicts every transmitted
word, including the scrambler, checked bit for bit against its own PRBS31, and
every ``lt_beat_ready``. Every received beat is checked for data, order, first
flag, stamp and latency, and every ``ev_beat_drop`` pulse for its beat and
timing.

=============================  ===================================================
Test                           What it covers
=============================  ===================================================
``lane_maps_and_skew``         no failed lane, reversal, one and two failed lanes
                               stuck or random, 8 lanes, random skew, gaps,
                               filler slots, time stamps
``lane_skew_sweep``            every lane alone at skew 1 and 2, all lanes at 2,
                               alternating 0 and 2, no alignment at skew 3
``lane_latency``               receive latency at 16 and 8 lanes
``lane_test_mode``             exact one-bit counts with injected errors, clear,
                               a damaged marker that costs nothing, dead lanes,
                               lane numbers with and without reversal, saturation
``lane_test_clear_timing``     count latency of 5 cycles, the words just before
                               and after ``ls_test_clear``
``lane_marker_errors``         single bad markers, ``limit - 1`` in a row keep the
                               lane, ``limit`` in a row fail it, a missing marker,
                               limits 1, 2 and 3, data intact throughout
``lane_reset_in_traffic``      reset in mid-``DATA``, training again, and ``DATA``
                               from the first cycle after reset
``lane_far_restart``           the far transmitter restarts its frames while the
                               receiver is aligned in ``ALIGN``, then ``DATA``
``lane_random_configs``        random maps, widths, marker periods from 4 to 256,
                               gap rates and start order
``lane_repair_and_degrade``    a lane dies, failure reported, retrain onto the
                               spare, then two more die and the link goes to 8
                               lanes
``lane_stamp_tap``             the stamp tap against the rule, and every beat
                               stamp, through repairs onto early and late spares,
                               a failed earliest lane, degrades to 8 lanes onto
                               the latest or earliest lanes, and reversal
``lane_filler_error``          one bit flipped in a filler word of an empty slot,
                               six times in the first and six in the second beat
                               position, at 16 and 8 lanes. A damaged first word
                               arrives alone as a first beat, a damaged second
                               word is dropped with one ``ev_beat_drop`` pulse,
                               and every other beat keeps its label
``lane_filler_first_beat``     the first beat of eight flits turned into filler
                               on the channel, at 16 and 8 lanes. Each second
                               beat is dropped with one ``ev_beat_drop`` pulse 3
                               cycles after its last word, and all other flits
                               arrive intact
``lane_entry_between_beats``   the receiver enters ``DATA`` between the two beats
                               of a flit, at 16 and 8 lanes. The second beat is
                               dropped, with one ``ev_beat_drop`` pulse when the
                               first beat was filler and none when it was not,
                               and delivery starts with the next flit. At 8
                               lanes also between the two words of the first
                               beat, where a filler first beat gives one pulse
                               and a real one delivers the whole flit
``lane_off_between_beats``     the transmitter goes ``OFF`` after the first beat
                               of a flit, at 16 lanes and at each later word of
                               the slot at 8 lanes. The second beat still goes
                               out and is delivered, and the zero words follow
                               the slot
=============================  ===================================================

Concurrent assertions in ``rtl/checkers/abd_lane_tx_chk.sv``,
``abd_deskew_chk.sv`` and ``abd_lane_rx_chk.sv`` check the handshakes (the
held word, ready only with ``phy_tx_ready``, one beat every other cycle at 8
lanes, whole flits from the source), the frame bound, markers on all lanes at
once, deskew delays of at most two words, group markers on exactly the mapped
lanes, delivery only when aligned, every beat labelled by its place in its
flit slot (a parity the checker keeps from the marker), a second beat only
right after the delivered first beat of its own slot, a drop pulse exactly
for a non-filler second beat after a filler first beat in ``DATA`` mode,
filler never delivered, a lane failure only with a marker error event, and
lane test counters that only grow until cleared.
