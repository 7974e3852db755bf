Replay and receive check design
===============================

The replay unit (``abd_replay``) sits between the packer and lane transmit,
and the receive check (``abd_rxcheck``) between lane receive and the slot
consumers. Each die has one of each, and the only wires between them are the
ack path: rxcheck tells its own replay unit what the far receiver has
acknowledged (``rx_ack_*``) and what to acknowledge in return (``rx_my_*``).
Both units share one CRC block, ``abd_crc32``. The rules they implement are in
the replay specification, and this page is about how they are built.

Replay pipeline
---------------

The replay unit produces one beat per cycle whenever the lane takes one. It
has three register stages that move on a single ``advance`` signal, high when
the output register is empty or the lane takes its beat, so a lane stall
freezes every stage at once.

=============  ============================================  ==================================
Stage          Holds                                         Logic in front of it
=============  ============================================  ==================================
flit (``fl``)  source, beat index, deadline of the flit      choice at a flit boundary, RAM
                                                             read or write
crc (``c1``)   half with its header filled in, four partial  half select, header fill, late
               CRCs                                          bit, CRC stage one
out            ``rp_beat_data``, CRC in bits 1023:992        CRC stage two
=============  ============================================  ==================================

A flit boundary comes every second advance at most. A flit taken from the
packer is written to the RAM and to a hold register in the same cycle, and its
two halves are read from the hold register. A replayed flit is read from the
RAM in the cycle of the choice. The RAM output register keeps its value while
the RAM is idle, so both halves come from it in the next two advances and no
copy is needed. The packer flit and its first beat on ``rp_beat_data`` are
three cycles apart.

We keep three 8-bit numbers: ``wr_seq`` (next number to give out), ``ack_seq``
(oldest outstanding) and ``rd_seq`` (next flit to send). A replay is running
exactly when ``rd_seq`` differs from ``wr_seq``, and a rewind only moves
``rd_seq`` back to ``ack_seq``. The RAM address is the low six bits. Because
acks arrive from a register in rxcheck, the choice at a flit boundary can act
on a new nak in the cycle it arrives: the rewound ``rd_seq`` goes straight to
the RAM address. That is what keeps the restart at 5 or 6 cycles.

The late compare is a 32-bit subtraction of the latched deadline from
``tm_mono[43:12]``, ORed into header bit 29 ahead of the first CRC stage.

When the link stops, the fill of new flits stops at once. The lane still asks
for the second beat of a flit whose first beat it took, so the pipeline keeps
that one beat and drops the rest. ``owe_second_reg`` records that a first beat
was taken.

The replay timer is a 16-bit counter compared with ``cfg_replay_timeout``, and
an 8-bit counter holds the replays since the last progress.

Receive pipeline
----------------

rxcheck has no stall at all. The input stage registers the beat and the four
partial CRCs. In the next cycle the partials are combined and compared with
the received CRC. A first half is then parked in ``head_reg`` with its CRC
result, and its ack and nak go to the replay unit on a register. When the
second half completes the flit, the sequence decision, the nak state, the
expected number and all output registers are updated in the same cycle. So a
flit is delivered two cycles after its second beat. The slot data and classes
are loaded on every completed flit and only the valid bits depend on the CRC,
which keeps the wide enables off the CRC path.

The second-nak rule needs one more register: the distance ahead of the last
ahead flit seen while a nak is outstanding (7 bits and a valid bit).

Response runs
-------------

The response stream parse is a serial walk over up to 15 slots, too long for
one cycle if done naively, so we split it by beat and add no cycle. While the
first half waits in the input register for its CRC result, we decode the run
map and parse slots 0 to 6 from the owed count. The classes of those seven
slots, the mask of response-run slots and the owed count after slot 6 are
parked with the head. When the second half completes the flit, slots 7 to 14
are parsed from the parked count, which gives the classes and the count after
the flit. The count register loads it only when the flit is accepted. The
follow count of slot 7 lies in the second half, which is why slot 7 belongs to
the second group.

Each group of eight slots carries the running count one-hot, saturated at
eight, because no slot of the group can reach zero from eight or more. A
descriptor loads the one-hot of its follow count and any other response slot
shifts it down, so each slot costs one AND-OR level. The exact count at the
end of the group is picked from per-slot candidates (follow count less the
response slots after it in the group), which are computed in parallel from
the slot data, or is the start count less the group's response slots when the
group holds no descriptor.

An accepted flit can only come two or more cycles after the previous one, so
the count used for the first group is always that of the last accepted flit,
and a flush or link initialisation in between drops the parked half.

CRC
---

``abd_crc32`` computes the reflected CRC-32 of 124 bytes, as zlib does, in
two stages. The half is cut into four chunks of 31 bytes. Stage one computes
the CRC register of each chunk from a zero start. Each of its 32 bits is the
XOR of the chunk bits picked by a constant mask, about 124 of them. Stage two
moves each chunk's value to the end of the half with a constant 32 by 32
matrix (248, 496 or 744 zero bits), XORs the four results with the constant
that the initial value contributes and inverts the result. Masks and matrices
are computed at elaboration by constant functions, so the code holds no
generated tables. We write every bit as a masked XOR reduction because a
bit-serial loop synthesizes to a chain of about 70 XOR levels, while the
reduction gives a balanced tree of seven or eight.

Memories and flops
------------------

====================================  ===============  ===========================
Storage                               Size             Implementation
====================================  ===============  ===========================
replay RAM                            64 x 1984 bits   ``abd_ram_sp``, eight
                                                       64 x 256 macros
deadlines of stored flits             64 x 32 bits     flops
hold register (packer flit)           1984 bits        flops
replay pipeline                       about 2,300      flops
rxcheck stages and outputs            about 4,400      flops
====================================  ===============  ===========================

The RAM is written only when a sequenced flit is taken from the packer and read
only during a replay, and ``rp_flit_ready`` is low during a replay, so a read
and a write never meet.

Timing
------

A one-off pre-placement check mapped both units with Yosys and ABC onto the
ASAP7 RVT slow-corner cells and timed them in OpenSTA at 3.0 ns with an ideal
clock, no wire load, 300 ps of input and output delay and the replay RAM as a
black box. The scripts were not kept in the repository, so the figures below
are a guide until the unit goes through the synthesis flow. The mapping gave
41,000 cells with 6,268 flops for the replay unit and 26,000 cells with 4,369
flops for rxcheck.

============================================  ===========  ========
Path                                          Logic delay  Slack
============================================  ===========  ========
rxcheck CRC check to sequence decision        0.83 ns      2.14 ns
replay ``rx_ack_seq`` to ``rp_flit_ready``    1.12 ns      1.28 ns
replay ``tm_mono`` to the late bit and CRC    0.87 ns      1.80 ns
replay beat select register to CRC stage one  3.98 ns      -1.00 ns
============================================  ===========  ========

The last path is a fan-out problem, not logic depth. The beat select register
drives the 992-bit half multiplexer, about 2,950 loads, and without a buffer
tree its output alone takes 2.07 ns. The logic behind it is 1.9 ns, and a
buffer tree from the placer (about 0.3 ns for this fan-out) closes it.

rxcheck with the response parse was synthesized on its own with the ORFS
synthesis step (``make -C syn`` flow, ``ABD_UNIT=abd_rxcheck``) and timed in
OpenSTA at the slow corner, 3.0 ns, before placement, with ``rst_n``
untimed. It maps to 25,317 cells (4,417 flops) and meets timing with a worst
slack of +1,499 ps, on an input path from ``lr_beat_data`` into the first CRC
stage. The paths into the owed count, through the second parse group, have
+1,828 ps.

Latency
-------

======================================================  =======  ===========
Path (16 lanes)                                         Cycles   Measured by
======================================================  =======  ===========
bad beat at rxcheck to the nak's first beat out         4 or 5   ``budgets``
nak's first beat at rxcheck to the replayed beat out    5 or 6   ``budgets``
packer flit taken to its first beat out                 3        design
``ls_active`` rising to the first beat                  4        design
======================================================  =======  ===========

Both budgets of the replay segment are 6 cycles. The lane transmit unit adds
one cycle to the PHY port.

Verification
------------

The response stream parse has a testbench of its own, ``dv/unit/rxcheck``,
with rxcheck alone and a Python model of the parse written from the flit
format specification (``rsp_parse.py``). Flits are built around a response
stream of R descriptors, their R data and B descriptors, with random run maps,
and every accepted flit's classes and its delivery two cycles after its
second beat are checked. The tests cover runs cut at every slot, a descriptor
as the last slot of a flit, follow count 0, B descriptors between R groups,
slot 14 reserved or holding a message inside a response run, a bad CRC in
either half and duplicates inside a split run, a flush or link initialisation
with data still owed, and a random soak at 16 and 8 lane pacing.

The unit testbench (``dv/unit/replay``) puts two dies back to back. Each die is
a replay unit and an rxcheck with their ack path (``abd_replay_side.v``), and
Python joins them with a link of 8 cycles each way that corrupts chosen flits.
Python packers on both sides offer random sequenced flits (run maps, credit
returns, deterministic messages with deadlines) and time flits, and never
offer a sequenced flit while ``rp_full`` is high. A monitor on each direction
checks the CRC of every beat against ``zlib.crc32``, that a replayed flit
equals the original apart from the filled-in fields, and the late bit against
the deadline. Every accepted flit is compared with the next flit its packer
handed over, so anything lost, duplicated or reordered fails, and so does a
wrong slot class, credit return or deterministic message. The bound checkers
``abd_replay_chk`` and ``abd_rxcheck_chk`` run in every test.

=============================  =======================================================  ======
Test                           What it shows                                            Result
=============================  =======================================================  ======
``crc_random``                 CRC against zlib on 2,000 random halves and edge cases   pass
``clean_traffic``              full traffic with PHY gaps, no nak and no replay         pass
``eight_lane_pacing``          one beat every other cycle, errors both ways             pass
``single_errors``              one replay, one nak per isolated error, no timeout       pass
``burst_errors``               one replay per burst of four bad flits                   pass
``lost_acks_timeout``          acks lost for 400 cycles, timeout replays, copies        pass
                               dropped
``lost_naks``                  every nak lost, one replay by the timer                  pass
``nak_during_retrain``         nak arrives in RETRAIN, one replay after it              pass
``replay_fails_again``         replayed flit lost again, second nak and second replay   pass
``replay_fails_again_idle``    same with no later traffic, second replay by the timer   pass
``seq_wrap_replay``            replays across the sequence wrap, both directions        pass
``ram_full``                   64 outstanding, ``rp_full`` holds the packer             pass
``flush_and_reset``            flush and reset in mid-traffic, new session from 0       pass
``late_bit``                   late set on a replay past the deadline, also across the  pass
                               wrap of ``tm_mono[43:12]``
``retrain_request``            replays without progress past the limit, one request     pass
``budgets``                    the two latencies above                                  pass
``null_error_then_loss``       bad null flit, then the next flit lost, one timeout      pass
``retrain_with_lane_stalls``   ten short retrains starting while the lane holds a beat  pass
``random_soak``                12,000 cycles, 2% bad flits each way, gaps, 8-lane       pass
                               pacing and two retrains
=============================  =======================================================  ======

The simulations take about 16 seconds and the two builds about 80 seconds
from scratch, 95 seconds in all for ``python -m pytest -q unit/replay`` run
from ``dv``. No single error in any test asks for a retrain.

A one-off run of the same tests with Verilator line coverage hit every line
and branch point of ``abd_replay`` (193) and ``abd_rxcheck`` (166). The 40
points missed in ``abd_crc32`` are its constant functions, which run only at
elaboration.
