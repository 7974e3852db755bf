Packer and credit unit
======================

The packer turns the slot streams of the AXI bridges and the stream unit into
flits for the replay unit. It has to fill 15 slots every two cycles at 16 lanes
from sources that deliver 4 or 8 slots a cycle, in at most three runs a flit.
We decouple the sources from the flit with small input buffers, decide one run
of the flit per cycle, copy that run into a flit register in the next cycle and
offer the flit once its last run is in. The credit unit beside it is a set of
counters and a small comparison tree.

Pipeline
--------

.. code-block:: text

   sources --> input buffers --> planner --> run record --> copy --> flit registers --> replay
   (take)      8 buffers         one run     source, start,  select,    two sequenced
                                 a cycle     length          rotate     flits, one time flit

=============  =================================================================  ======
Stage          Work                                                               Cycles
=============  =================================================================  ======
take           each source writes up to 4 or 8 slots into its buffer               1
availability   slots each source could place, from buffer counts and credit        1
planner        one run: its source, its length, the grant and credit updates      1 a run
copy           select the run's buffer, rotate it, write the run's positions      1
offer          the flit waits for ``rp_flit_ready``                               0 or more
=============  =================================================================  ======

A slot taken in cycle ``t`` is counted by the availability register at the end
of ``t``, can be planned in ``t+1``, copied in ``t+2`` and handed over in
``t+3``, which is the 3 cycles the ``latency`` test measures on an idle packer.

Input buffers
-------------

Every buffer is a circular flop array with a write pointer, a read pointer, a
count of slots not yet planned and an occupancy that also counts slots planned
but not yet copied. Slots copied out in a cycle count as free space in that
cycle. The count the planner sees includes the slots taken in the same cycle,
which saves a cycle on the way from a source to the flit. Without it a W
source at 8 slots a cycle could not refill its buffer as fast as a flit every
two cycles drains it.

============  =====  ========  =====  ===========================================
Buffer        Depth  Width     Flops  Note
============  =====  ========  =====  ===========================================
AW, AR        4      128       1,024  at most 2 of each used per flit
W             16     128 + 1   2,064  8 slots a cycle, flag marks strobe slots
response      16     128 + 1   2,064  8 slots a cycle, flag marks R data
stream 0..3   16     128       8,192  four buffers, 4 slots a cycle
============  =====  ========  =====  ===========================================

Sixteen entries let a source that has waited a flit fill the rest of the next
one on its own. The copy stage reads up to 15 entries of one buffer in one
cycle at any offset, which a 1R1W macro cannot do, and every buffer is under
the 4,096-bit limit, so all of them are flops.

Planner
-------

``abd_packer_plan`` keeps the flit being built (position, runs, run starts and
types, credit units so far) and the arbitration state (grant holder and its
deficit, a signed carry per source, round-robin pointer, stream message
index). Each cycle it decides at most one run:

#. Availability comes from a register loaded in the previous cycle, less the
   run decided in the previous cycle (``correction_reg``). Takes and credit
   returns since then can only add, so the figure never overstates, and the
   loop through the grant state covers one run per cycle.
#. The run's source is the grant holder at the start of a flit, the last
   run's source if it comes round again, the most suitable source after the
   first run, or the next one in round-robin order among sources not in
   debt. After the first run the most suitable source is one that can fill
   the rest within its deficit, then one that can fill it at all.
#. The first run is bounded by the deficit while another source could fill
   the rest of the flit, later runs fill it. The flit closes when it is full,
   has three runs, or when nothing more fits and no other flit waits ahead of
   it, so a flit under light load leaves at once and one under heavy load
   keeps collecting slots while the flit ahead waits for the replay unit.

A flit is opened only while at most one other flit is on its way at 16 lanes,
and none at 8 lanes. At 16 lanes a flit of two runs is planned in the two
cycles after a hand-over and is complete for the next hand-over two cycles
later, which is why two runs a flit is the budget. We tried a deficit bound on
the second run as well. It made the weights exact but left flits part full in
the two-source test.

Preferring sources whose deficit covers the rest keeps a source with a small
quantum from overdrawing right after its debt is paid. Take weights 1, 3 and
3 (quanta 4, 12 and 12). When a flit opens with a run of 3 slots and the
weight 1 source is next in order, filling from it would place 12 slots, 8
beyond its deficit, and it would do so again a few flits later. Instead a
weight 3 source fills the rest within its deficit, and the weight 1 source is
credited 4 slots for the turn it missed, the same as a source that sits out
its turn in debt. With equal quanta nobody can fill the rest within the
deficit, so the two-source case is unchanged.

Credits in the planner are ``cr_avail`` of the previous cycle (``credit_reg``)
less ``held_reg``, the units of the runs planned and not yet handed over.
``held_reg`` drops by the units of a hand-over one cycle late, in the same
cycle as ``credit_reg`` shows the drop of ``cr_avail``, so neither side counts
a flit twice and no path runs from ``cr_avail`` into the planner loop.

Copy stage and flit registers
-----------------------------

``abd_packer_copy`` picks the run's buffer, seven 16-entry candidates of 129
bits including a four-slot window of AW messages followed by AR messages, and
rotates it by the read pointer less the run's start, in four binary steps.
Entry ``p`` of the result belongs at flit position ``p``, and a mask selects
the run's positions. Its payload flags are counted on the way.

``abd_packer_out`` holds two sequenced flit registers, used in turn, and a
time flit register. The copy stage writes the run into the register being
built, and the first run of a flit clears every other position. The run map
is written with the last run. A waiting deterministic message goes into
slot 14 of the oldest flit whose slot 14 is free, and into the flit offered
in that cycle through a bypass, so the flit handed over in that cycle carries
it. At 8 lanes the last slot of a full flit is tentative: the planner charges
it but leaves it in its buffer, and the slot leaves the buffer only with the
hand-over of its flit, so a message that comes first takes its place.

Area and timing
---------------

The unit was synthesized alone with the ORFS flow of ``syn/`` (Yosys with
slang and ABC, ASAP7 RVT slow corner), ``ABD_UNIT=abd_packer``, and timed
before placement with ``syn/sta.tcl`` at 3.0 ns on data pins only, with the
600 ps port budgets of ``syn/abd.sdc``. There is no placement, clock tree or
routing behind these figures. They predate the later-run preference, which
adds a deficit comparison per source on the path from the room of the flit to
the source choice and has not been synthesized yet.

==========================================  ============  ==================================
Figure                                      Value         Note
==========================================  ============  ==================================
cells after mapping                         137,821       170,190 before the redesign
flops                                       18,524
worst setup slack at 3.0 ns                 -621 ps       path 3.57 ns, 74 cells deep
the same, before the slot 14 changes        +108 ps       138,765 cells, path 2.83 ns
worst path before the redesign              4.57 ns       after initial placement
==========================================  ============  ==================================

The packer does not meet 3.0 ns as it stands. The worst path runs from
``det_reg`` of a flit register through ``det_home`` and ``det_claim`` into the
room of the flit being built, and from there through the candidate choice and
the run length into ``flit_use_reg``. The planner met timing with 108 ps to
spare before a waiting message could claim the flit being built and before the
fill preferences and the tentative slot came in, so the claim has to move a
cycle earlier (registered from the flit registers' state) to close it again.
About two thirds of the cells are the flop arrays with their load enables, the
copy stage's select and rotation and the write ports of the two flit
registers.

Verification
------------

The packer has its own testbench, ``dv/unit/packer``. Random sources drive
slots that carry a running tag, a Python decoder (``packer_model.py``) written
from the flit format and packing specifications decodes every flit handed
over, including the response stream parse, and checks each source's order and
content, the run map rules, the credit units reported, the payload count and
the credit return field. A Python credit model spends and returns credits and
fails on any overdraw. ``abd_packer_chk`` checks the handshakes, the quiet
ports in reset and while inactive, ``rp_full``, the run limits and that an
offered flit changes only where the specification allows.

=================================  =======  ===========================================
Test                               Result   Covers
=================================  =======  ===========================================
``random_traffic``                 pass     all sources, tight credits, time flits,
                                            slot 14, ``rp_full``, ``ls_active``
``run_types_and_boundaries``       pass     every run type, runs across flits
``full_flits``                     pass     15 of 15 slots from two sources
``weights_honoured``               pass     shares and fill over 6,000 cycles
``weights_short_response_groups``  pass     the same with short response groups
``runs_across_reserved_slot``      pass     W and response runs that stop at a
                                            reserved slot 14 and go on
``flush_inside_response_group``    pass     flush between a descriptor and its data
``credits_tight``                  pass     one unit of credit per class
``credit_only_flits``              pass     flits without slots carrying returns
``slot14_reserved_and_taken``      pass     reserved slot, messages, 16-lane wait
``flow_control``                   pass     ``rp_full`` and ``ls_active`` windows
``flush_and_relink``               pass     three flushes in traffic, count restart
``latency``                        pass     idle-path latency
``control_limits``                 pass     two AW and two AR per flit at full rate
``weight_zero``                    pass     weight 0 served only when others idle
``eight_lanes``                    pass     one flit per four cycles, 8-lane wait
``reset_in_traffic``               pass     reset in traffic, take in first cycle
``debt_kept_while_idle``           pass     a source at the debt floor, idle
                                            while others run, then busy again
=================================  =======  ===========================================

The credit unit tests (``dv/unit/credit``) compare ``cr_avail``, the units
waiting and every offer with a register-level Python model under random uses,
returns, frees and takes. They were not changed.
