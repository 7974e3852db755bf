Packer and credit unit
======================

The packer turns the slot streams of the AXI bridges and the stream unit into
flits for the replay unit. It has to fill 15 slots every two cycles at 16 lanes
from sources that deliver 4 or 8 slots a cycle, in at most three runs a flit.
We decouple the sources from the flit with small input buffers, decide one
run of the flit per cycle (two when a control run goes ahead of a flit's first
run), copy them into a flit register in the next cycle and offer the flit
once its last run is in. The credit unit beside it is a set of
counters and a small comparison tree.

Pipeline
--------

.. code-block:: text

   sources --> input buffers --> planner --> run record --> copy --> flit registers --> replay
   (take)      8 buffers         one run a   source, start,  select,    two sequenced
                                 cycle, and  length, control rotate     flits, one time flit
                                 control     ahead

=============  =================================================================  ======
Stage          Work                                                               Cycles
=============  =================================================================  ======
take           each source writes up to 4 or 8 slots into its buffer               1
availability   slots each source could place, from buffer counts and credit        1
planner        one run and a control run ahead, the grant and credit updates      1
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
types) and the arbitration state (grant holder and its deficit, a signed carry
per source with its start value, round-robin pointer, stream message index).
Each cycle it makes at most one decision, which places one run and, in the
first decision of a flit, a control run ahead of it:

#. Availability comes from a register loaded in the previous cycle, less the
   runs decided in the previous cycle (``correction_reg``). Takes and credit
   returns since then can only add, so the figure never overstates, and the
   loop through the grant state covers one decision per cycle.
#. The run's source is the grant holder at the start of a flit, the last
   run's source if it comes round again, the most suitable source after the
   first run, or the next one in round-robin order among sources not in
   debt. After the first run the most suitable source is one that can fill
   the rest within its deficit, then one that can fill it at all.
#. The first run is bounded by the deficit while another source could fill
   the rest of the flit, later runs fill it.
#. When the first run of a flit goes to another source and control would be
   eligible for a turn in that round, the control messages go in positions 0
   to 3 ahead of it, and the first run starts behind them.
#. The flit closes when it is full, has three runs, after three decisions, or
   when nothing more fits and no other flit waits ahead of it, so a flit under
   light load leaves at once and one under heavy load keeps collecting slots
   while the flit ahead waits for the replay unit. At 8 lanes it also closes
   at the last decision that still meets the next hand-over (below).

A flit is opened only while at most one other flit is on its way at 16 lanes,
and none at 8 lanes. With hand-overs at ``h``, ``h+2`` and ``h+4`` at 16
lanes, flit ``n`` opens in ``h-1``, after flit ``n-2`` left, and a decision in
cycle ``d`` is offered from ``d+2``. So the decisions in ``h-1`` and ``h`` are
the flit's budget, and a third decision costs the flit time in ``h+2``. At 8
lanes the flit opens in ``h+1`` after its predecessor left in ``h`` and has
``h+1`` and ``h+2`` for the hand-over in ``h+4``. A third decision there would
cost four cycles and make a waiting deterministic message wait 7, so at 8
lanes the planner closes a flit at any decision two or more cycles after the
last hand-over (``since_handover_reg``). We tried the same close at 16 lanes,
at the decision in the cycle the flit ahead is handed over. Without a second
run per decision it sent too many short flits: flits went out in 98.8% of
the cycles but with 2 empty slots each on average, and
``test_lanes_efficiency[mixed]`` fell to 82.6% and 82.2%.

Two decisions cover three runs only when one of them is a control run, which
rides ahead of the first run. We first built a general second run per
decision, chosen for every possible first run in parallel and copied by a
second copy stage, with the 16-lane close above. It planned every flit of
three runs in two cycles (``three_runs_every_flit``: 1,000 flits in 1,000
flit times) and gave 90.2% and 90.3% payload in
``test_lanes_efficiency[mixed]``, with flits in 98.8% of the cycles. But the
second copy stage alone was 44,738 cells, so ``synth-unit`` gave 202,115
cells, and the second-run choice behind the first run's length made the loop
miss 3.0 ns by 408 ps (``u_out`` ``state_reg`` through the slot 14 claim and
both choices into ``held_reg``). The control run needs no copy stage of its own: it
always starts at position 0, so its slots come straight from the control
window that the copy stage builds anyway, and its length is known from
registers before the first run is chosen. The first run is then clamped to
the room behind it.

We tried a deficit bound on the second run of a flit as well. It made the
weights exact but left flits part full in the two-source test.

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

Planner loop timing
-------------------

The length of one run decides the room left for the next, which in turn
decides which source gets the next run, so the path from the planner's state
through the choice and the length back into its state has to close in one
cycle. We keep everything else off that path:

* ``start_reg`` holds each source's quantum plus its carry, the deficit that a
  new grant starts from, and ``skip_value`` adds one more quantum for a round
  that every source sits out. Both used to be adders at the head of the path.
  The start values are formed at the end of the previous cycle with the
  quantum that applies in the next one, so the planner follows
  ``cfg_arb_weight`` one cycle after ``abd_packer`` registers it. For the
  source of the run, the quantum is added to its deficit while the length is
  still being decided, and only the subtract of the length comes after it.
* The run length is formed for all seven sources at once, each as if it were
  the one chosen, with its own deficit bound, its own room (a control run
  stops short of a spare slot 14) and its own test whether another source
  could fill the rest. The choice then selects one of the seven lengths.
* A stream message is charged at its first slot. With ``phase`` one less than
  the stream's message index (mod 4), a run of ``n`` slots starts
  ``(n + phase) / 4`` messages, one 5-bit add instead of a compare, two
  subtracts and an add.
* The run record carries the credit units of its own run, and
  ``abd_packer_out`` adds them per class into the flit register as the runs
  are copied, one cycle after the decision. The planner keeps no running
  total, and ``held_reg`` adds the run to a difference formed from registers.

A waiting deterministic message still claims the flit being built in the same
cycle, from the state of the flit registers, and that claim sets the room of
the flit that both runs of a decision see.

Copy stage and flit registers
-----------------------------

``abd_packer_copy`` picks the run's buffer, seven 16-entry candidates of 129
bits including a four-slot window of AW messages followed by AR messages, and
rotates it by the read pointer less the run's start, in four binary steps.
Entry ``p`` of the result belongs at flit position ``p``, and a mask selects
the run's positions. Its payload flags are counted on the way. The control
window also goes out on its own, and a control run ahead of the run takes
positions 0 up to the run's start from it, every slot counted as payload.

``abd_packer_out`` holds two sequenced flit registers, used in turn, and a time
flit register. The copy stage writes the run into the register being built, and
the first run of a flit clears every other position. The run map is written
with the last run, and the credit units of the flit are summed run by run. A
waiting deterministic message goes into slot 14 of the oldest flit whose slot
14 is free, and into the flit offered in that cycle through a bypass, so the
flit handed over in that cycle carries it. At 8 lanes the last slot of a full
flit is tentative: the planner charges it but leaves it in its buffer, and the
slot leaves the buffer only with the hand-over of its flit, so a message that
comes first takes its place. A register that a run is written
into in the same cycle as a message has no tentative slot yet, whatever flag
its previous flit left behind, so the payload count of that flit is not
lowered for it.

Area and timing
---------------

The unit was synthesized alone with ``make -C syn synth-unit UNIT=abd_packer
CORES=2``, which runs the ORFS flow of ``syn/`` (Yosys with slang and ABC,
ASAP7 RVT slow corner, the unit's submodules kept) and times the netlist
before placement with ``syn/sta.tcl`` at 3.0 ns on data pins only, with the
port budgets of ``syn/abd.sdc``. There is no placement, clock tree or routing
behind these figures.

==========================================  ============  ==============================================
Figure                                      Value         Note
==========================================  ============  ==============================================
cells after mapping                         146,387       147,298 before the control run ahead
flops                                       18,680        18,675 before
worst setup slack at 3.0 ns                 +165 ps       ``ls_active`` to ``pk_rsp_take[3]``, port to
                                                          port, 24 cells deep (+88 ps before)
worst slack into a flop                     +441 ps       the planner's ``held_reg``
copy stage                                  42,491        one instance, the select and rotation
the general second run, same flow           202,115       -408 ps, ``u_out`` ``state_reg`` to the
                                                          planner's ``held_reg``, 68 cells deep
==========================================  ============  ==============================================

The worst path left is the take of the W and response buffers, which has to
follow ``ls_active`` in the same cycle, so that nothing is taken while the link
is down. After the input and output budgets of 900 ps each it has about 1.2 ns
of logic. The planner loop keeps more than 400 ps. The control run ahead adds
a clamp of the first run's length and the control charge to the loop, and its
copy is the control window that the copy stage already builds, so the unit
did not grow. About two thirds of the cells are the flop arrays with their
load enables, the copy stage's select and rotation and the write ports of the
two flit registers. A second copy stage, which any planner that places two
runs of different buffers a cycle needs, costs about 44,700 cells, 30% of
the unit.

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
``eight_lanes_bursty``             pass     8 lanes, sources that come and go,
                                            messages within the idle bound
``eight_lanes_late_slots``         xfail    8 lanes short of credit, message wait
                                            of 4 cycles (5 measured)
``three_runs_every_flit``          xfail    flits that all need three runs, one
                                            every 2 cycles with three runs
``three_runs_eight_lanes``         xfail    the same at 8 lanes, every 4 cycles
=================================  =======  ===========================================

The credit unit tests (``dv/unit/credit``) compare ``cr_avail``, the units
waiting and every offer with a register-level Python model under random uses,
returns, frees and takes. They were not changed.
