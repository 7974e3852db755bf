Packer and credit unit
======================

The packer turns the slot streams of the AXI bridges and the stream unit into
flits for the replay unit. It has to fill 15 slots every two cycles at 16
lanes from sources that each deliver at most 4 slots a cycle, with at most
three runs per flit, so no single source can keep up with the link and most
flits are shared by two or three sources. We decouple the sources from the
flit with small input buffers, decide a whole flit at once from what is
buffered, and copy the chosen slots out one cycle later. The credit unit
beside it is a set of counters and a small comparison tree.

Pipeline
--------

.. code-block:: text

   sources --> input buffers --> availability --> plan --> plan register --> copy --> output register --> replay
   (take)      8 buffers         per source       runs,    run records,      rotate,    one flit
                                                  credits  pointers          place

============  ===================================================================  =========
Stage         Work                                                                 Cycles
============  ===================================================================  =========
take          each source writes up to 4 slots into its buffer                     1
availability  slots each source could place, response slot groups, first run       1
plan          second and third runs, credits, run map, slot 14                     1
copy          gather the planned slots from the buffers into the output register   1
output        the flit waits for ``rp_flit_ready``                                 0 or more
============  ===================================================================  =========

A slot taken in cycle ``t`` is seen by the planner in ``t+2``, copied in
``t+3`` and can be handed over in ``t+4``. A lone slot waits one extra cycle
in case more arrive, which gives the measured 5 cycles. A deterministic
message needs no availability figures, so it is planned in the cycle after
it is accepted and handed over 3 cycles after acceptance. Time flits skip the
plan and go straight into the output register.

The availability register is safe because plans are never made in two
consecutive cycles (the timing rule below makes sure of it, and a checker
assertion watches it). Between two plans a source's buffered slots and its
credit headroom can only grow, so last cycle's figures never promise more
than is there. ``ls_flush`` and ``ls_link_init`` clear the register. The
same rule lets the planner decide the first run of a plan in the
availability cycle, from the figures on their way into the register.

Input buffers
-------------

Every buffer is a circular flop array with a write pointer, a read pointer,
a count of slots not yet planned and an occupancy that also counts slots
planned but not yet copied. A source may write as many slots as fit in
``DEPTH - occupancy`` plus the slots being copied out in that cycle. That
last term matters: without it a buffer that is drained every other cycle only
ever shows the planner about half of its depth.

============  =====  ========  ============  ===================================
Buffer        Depth  Width     Flops         Note
============  =====  ========  ============  ===================================
AW            4      128       512           at most 2 used per flit
AR            4      128       512           at most 2 used per flit
W data        16     128 + 1   2,064         flag marks strobe slots
response      16     128 + 1   2,064         flag marks R data
stream 0..3   16     128       8,192         four buffers
============  =====  ========  ============  ===================================

Sixteen entries are needed so that two sources running at their port rate
each show the planner about 12 slots at every flit, which is enough to fill
15 slots with any split between them. All buffers are under the 4,096-bit
limit, so they are flops.

The planner
-----------

``abd_packer_plan`` sees for each source how many slots it could place now (buffered slots, limited by credit, by the two
AW and two AR per flit, and for a stream by the message starts its credits
allow) and, for the response source, the lengths of the first three groups of
one slot type. It walks at most three runs:

#. The grant holder continues, if it still has slots. Otherwise the first
   eligible source after the last one served starts.
#. A run is limited by its source's slots, the room left and the source's
   deficit. When the runs still to come could not fill the flit, the run
   takes more than its deficit, just enough for them to fill it.
#. After a response run that ended at a type change, the response source may
   open the next run itself. It does so only if the flit can still fill that
   way or could not fill the other way either.
#. A third run must fill the flit unless it is a control run, which may be
   padded with idle control slots. A third run that cannot is dropped and the
   flit ends with an idle run.

Deficits are kept as a carry per source. A new grant starts with
``4 * weight`` plus the carry, at least 1, and any debt beyond that is held
over. When a grant ends, only debt carries, floored at -64, so a source that
had to overdraw to fill flits pays it back, and a source that stopped early
keeps nothing. The grant passes to the last run's source if it still has
deficit and slots. The round-robin pointer moves only on new grants.

A source whose quantum would not cover its debt sits out its turn, as in
textbook deficit round robin, and every such source that the pointer passes
is credited one quantum. Without this, the source just after a fragmented
response stream in round-robin order kept landing in the third run, which
must fill the flit, and got 0.090 of the slots instead of 0.067.

Quanta of four slots per weight step turned out to matter. With eight, a
source with a large weight is cut short by its port rate, loses its grant to
the run after it and falls well below its share (we measured 0.20 instead of
0.267 for weight 4 of 15).

The grant start values (quantum, start deficit, held debt, whether a source
sits out) depend only on the weights and the carries. Carries change only
with a plan, so these are computed a cycle ahead and registered, like the
availability figures.

The walk is split over the two cycles that every plan has. In the
availability cycle the planner orders the candidates and decides the first
run from the unregistered figures, the grant state and the start values,
and registers the walk's state after it (room and position, next candidate,
response group, deficit and debt, the first run's record and the carries).
In the plan cycle it continues with the second and third runs from that
register and from the registered figures, which are the ones the first run
saw, so the plan is the one a single-cycle walk would make. The room of the
plan cycle is known a cycle ahead too, because the reserved slot follows the
sequence count, which moves only with a plan, and a deterministic message
accepted in the availability cycle is already counted. A reset, flush or
link initialisation loads the register with an empty walk, which is what the
cleared availability register would give.

The plan register loads in every cycle that it is empty rather than on
``plan_go``, so the end of the planner path does not also drive a wide
enable. Nothing reads it while ``plan_valid_reg`` is low.

The plan register holds only run records: three run sources, types and start
positions, the fill, the first position of each source, the number of AW
messages and the read pointers. That keeps the planner's critical path free
of the wide slot multiplexers.

Plan timing rule
----------------

A plan is made only when the output register will be empty in the next cycle, so
the planned slots occupy their buffers for one cycle only and a deterministic
message never waits behind more than the flit on the wire. At 16 lanes the
replay unit is ready every second cycle, and a plan made in the cycle of a
hand-over is in the output register two cycles later, in time for the next one. A plan
is also made only when it would be full, when a deterministic message waits,
or after one cycle of waiting.

Copy stage
----------

``abd_packer_copy`` uses the fact that each run's slots are consecutive in
one buffer. For each of the three runs it picks one 16-entry buffer and
rotates it by the read pointer less the run's first position, in four binary
steps, so that entry ``p`` of the result belongs at flit position ``p``. Each
position then takes the entry of the run it falls in. The control run rotates
the AW and AR buffers the same way. Slot 14 takes the deterministic message.
The payload count of ``ev_payload_slots`` is summed here from a flag carried
with every entry.

An earlier version indexed the buffers per position (104 candidates for each
of 15 positions). It synthesized to 356,000 cells, almost all multiplexers.

Output register and hand-over
-----------------------------

The output register holds one flit. A time flit is loaded ahead of the plan
register whenever the output register is free or being handed over, and the
plan register is copied when the output register is free, ``rp_full`` is low
and no time flit is loaded in that cycle. We tried a second output flit
register first. It bought nothing once plans were timed to the output
register and cost 2,000 flops. The credit return fields are written into the
header on the way out, so the return handed over is always the one
``cr_ret_*`` shows in that cycle, which is also the one the credit unit
removes on ``pk_cr_ret_take``.

Credits in the packer are ``cr_avail`` less the units of the plan register
and of a sequenced flit in the output register. The credit unit lowers
``cr_avail`` at the hand-over edge, in the same cycle that the flit leaves, so
the sum never counts a flit twice. A checker assertion compares the units
held against ``cr_avail`` in every cycle.

Credit unit
-----------

``abd_credit`` keeps eight 10-bit send counters and eight 10-bit counters of
units waiting to be returned. The class with the most units waiting is found
by a three-level tree of 10-bit comparisons over the registered counters, and
the result is registered as the offer. Because the offer comes from the
previous cycle's counters it is withheld for one cycle after each take, so
the units just taken are never offered twice. At 16 lanes a sequenced flit
leaves every second cycle at most, so this costs nothing.

Area and timing
---------------

The packer holds about 16,000 flops: 13,400 in the input buffers, 2,000 in
the output register and the rest in the plan register, the availability
register, the first-run register and the arbitration state. The figures below
were taken with Yosys and ABC on the ASAP7 RVT slow-corner libraries, then an
OpenROAD initial placement at 45% utilization with ``repair_design`` and the
ORFS wire RC, with 600 ps of input and output delay on every port. There is
no detailed placement, clock tree or routing behind them. The split by module
comes from a separate hierarchical Yosys run in generic cells, taken before
the planner was split over two cycles.

==========================================  ==============  ==========================
Figure                                      Value           Note
==========================================  ==============  ==========================
cells after mapping                         170,190         flat
buffers inserted by ``repair_design``       7,971
design area after ``repair_design``         17,844 um^2
generic cells, copy stage                   110,467         Yosys ``synth``, by module
generic cells, input buffers                23,430          six of 16 and two of 4
generic cells, top level and planner        15,214
worst setup slack at 3.0 ns                 -1,605 ps       first run, 4.6 ns
worst setup slack, plan cycle               -1,228 ps       second and third runs
worst setup slack, single-cycle planner     -4,220 ps       replaced, 7.2 ns
first copy stage, per-position indexing     356,000 cells   replaced
==========================================  ==============  ==========================

The planner does not meet 333 MHz yet. The availability cycle runs from
``cr_avail`` and ``cfg_arb_weight`` through the headroom, the start values,
the candidate order and the first run to the first-run register. The plan
cycle runs from that register through the second and third runs and the
grant and carry update to the arbitration registers. Both are about 60 cells
deep, and the slack moves by about 300 ps from one synthesis run to the next.
The loop from one plan to the next has only these two cycles at 16 lanes, so
the runs themselves have to become shallower, for example by working out the
later runs for every length of the earlier one in parallel. The copy stage is
wide but shallow and is not on the worst path.

Verification
------------

The packer has its own testbench, ``dv/unit/packer``. Random sources drive
slots that carry a running tag, a Python decoder (``packer_model.py``)
written from the flit format and packing specifications decodes every flit
handed over (run map, control types, slot classes, slot 14) and checks each
source's order and content, the credit units reported, the payload count and
the credit return field. A Python credit model spends and returns credits and
fails on any overdraw. ``abd_packer_chk`` checks the handshakes, the quiet
ports in reset and while inactive, ``rp_full``, the plan rules and the credit
headroom in every cycle.

=====================================  =========  ===================================
Test                                   Result     Covers
=====================================  =========  ===================================
``random_traffic``                     pass       all sources, tight credits, time flits,
                                                  slot 14, ``rp_full``, ``ls_active``
``run_types_and_boundaries``           pass       every run type, runs across flits,
                                                  three-run flits
``full_flits``                         pass       15 of 15 slots from two sources
``weights_honoured``                   pass       shares over 6,000 cycles
``weights_short_response_groups``      pass       shares with a response stream that
                                                  changes type every 1 to 9 slots
``credits_tight``                      pass       one unit of credit per class
``credit_only_flits``                  pass       flits without slots carrying returns
``slot14_reserved_and_taken``          pass       reserved slot, messages in other flits
``flow_control``                       pass       ``rp_full`` and ``ls_active`` windows
``flush_and_relink``                   pass       three flushes in traffic, count restart
``latency``                            pass       idle-path latency
``control_limits``                     pass       two AW and two AR per flit at full rate
``weight_zero``                        pass       weight 0 served only when others idle
``eight_lanes``                        pass       one flit per four cycles
``reset_in_traffic``                   pass       reset in traffic, take in first cycle
=====================================  =========  ===================================

The credit unit tests (``dv/unit/credit``) compare ``cr_avail``, the units
waiting and every offer with a register-level Python model under random
uses, returns, frees and takes: ``send_counters``, ``most_waiting_offer``,
``link_init_occupied`` (link initialisation with buffers partly full) and
``flush_in_traffic`` (three flushes, then a flush and a link initialisation
in the same cycle). All four pass.
