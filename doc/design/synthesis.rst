Synthesis and layout
====================

The adapter is built for ASAP7 with the stock OpenROAD flow (ORFS). One
configuration (``syn/config.mk``) and one constraint file (``syn/abd.sdc``)
serve every run. ``make synth`` synthesizes the whole adapter (``abd_top``)
and times the netlist at the slow corner. ``make pnr`` takes each unit
through placement and routing on its own, because the whole adapter is far
past the 40,000 cells that route in reasonable time, and then runs the
sign-off checks on the result.

Each run reads the file list of its unit (for example ``rtl/abd_lane.f`` for
``abd_deskew``) with the slang front end and defines ``ABD_ASAP7``. Nothing
else sets that define, so simulation, lint and ``make elab`` always see the
behavioural RAM models.

Whole adapter
-------------

``make synth`` builds the adapter unit by unit and joins the netlists. Every
unit in ``SYNTH_UNITS`` is synthesized on its own, then ``abd_top`` is
synthesized with all fifteen units as black boxes, and the sixteen netlists
are joined into ``build/syn/abd_top/abd_top_full.v``. OpenSTA times that file
as one design, so paths that cross unit boundaries are timed through both
units.

We build it this way because a flat synthesis of ``abd_top`` does not
finish. Yosys saw about 844,000 gates before mapping, the coarse steps took
25 minutes and 9 GB, and ABC had not mapped the result after 45 minutes.
ABC time grows faster than the size of the netlist it is given, so many
small runs are far cheaper than one large one. The unit runs are kept, and
only a unit whose sources or a header changed is synthesized again. The unit
netlists are also the ones that the per-unit figures below come from.
Because ``abd_top`` contains only wiring, the join loses nothing but
constant propagation across unit ports, which can only make the joined
netlist slightly larger and slower.

Joining the netlists
~~~~~~~~~~~~~~~~~~~~

The packer and both AXI units are synthesized hierarchically (see the flow
settings below), so their netlists also define their larger submodules. The
slang front end names a specialized module after its first instance, for
example ``abd_fifo$abd_axi_slave.u_arq``, which keeps the names of two units
apart today. Nothing in the flow promises that, though, and if two netlists
both defined a plain ``abd_fifo``, a concatenation would either fail on the
duplicate or, in a tool that keeps one of the two, quietly give one unit the
other's FIFO. The join therefore works in four steps:

1. ``synth-unit`` writes ``<unit>_prefixed.v`` next to the unit netlist. In
   that copy every module other than the unit itself, and every instance of
   one, carries the unit name and two underscores as a prefix
   (``abd_axi_slave__abd_fifo$abd_axi_slave.u_arq``). It is one sed
   expression over names starting with ``abd_``, which every module of the
   RTL does.
2. Slang writes every parameter of a black box onto its instance in the
   ``abd_top`` netlist, and OpenSTA and Verilator reject parameters on a
   netlist module, so the join drops them. That is only correct while
   ``abd_top`` overrides no unit parameter, because each unit is synthesized
   with its defaults. ``make synth`` fails if ``rtl/abd_top.v`` contains a
   parameter override.
3. The top netlist and the fifteen prefixed netlists are concatenated, and
   ``make synth`` fails if any module is defined twice.
4. OpenSTA links the result. It would keep a module that no netlist defines
   as an empty black box with only a warning, so ``syn/sta.tcl`` fails the
   run if any leaf cell has no Liberty view. It then prints one line per
   unit instance with the cells and flops found under it. The target
   requires such a line with a nonzero cell count for every unit, and the
   counts can be compared with each unit's own report.

The joined report adds two lines to the unit summary: the worst setup path
of the whole adapter and the worst setup path that crosses a unit boundary.
A crossing path is one that passes an output pin of one unit instance and
then an input pin of another, for example from a flop in ``u_regs`` through
the configuration outputs into the logic of ``u_time``. The ``sta`` target
fails if OpenSTA fails or if the log lacks any of its summary lines (cells,
worst setup, worst slack, run time and peak memory, and for the joined
netlist the crossing path and all fifteen unit lines).

Memories
--------

The flow refuses any array over 4,096 bits, so every RAM sits behind one of
the two wrappers, and under ``ABD_ASAP7`` the wrappers instantiate the
platform macros instead of the behavioural array. ``abd_ram_sp`` maps onto
the single-port fakeram macros and ``abd_ram_1r1w`` onto the fakeregfile
macros, which have a separate read and write port. The mappings live in
``rtl/common/abd_ram_sp_asap7.v`` and ``rtl/common/abd_ram_1r1w_asap7.v``.

Each mapping picks one macro shape per instance at elaboration and tiles the
array with it: columns of macros side by side for the width, and rows of
macros selected by the upper address bits for the depth. The shape is the one
with the lowest cost, where a macro costs its footprint with a 2 um halo on
every side plus a fixed 500 um2. The fixed charge stands for the pin access
and power-grid cut that every macro brings, and it keeps the choice from
splitting a buffer into dozens of small macros to save a little area. Unused
data bits are tied low on write and left open on read.

The wrappers keep their behaviour exactly. The read row of a deep tiling is
registered with the read, so ``rdata`` holds between reads as before. The
fakeregfile write mask is tied to all ones. The fakeram macros have no mask,
which no user of the wrapper needs.

The design instantiates these shapes, as listed from a slang elaboration of
``abd_top`` with ``ABD_ASAP7`` defined:

====================================  =====  =======  ==================  ======  ==============
Instance                              Count  Shape    Macro               Tiling  Unused
====================================  =====  =======  ==================  ======  ==============
``u_replay.u_ram``                    1      64x1984  fakeram7_64x256     1x8     64 bits
``u_axi_slave.u_reorder`` banks       8      128x128  fakeregfile_128x64  1x2     none
``u_axi_slave.u_reorder.u_resp``      1      512x64   fakeregfile_128x64  4x1     none
``u_axi_slave.u_wbuf.u_ram``          1      8x1024   fakeregfile_64x64   1x16    56 of 64 rows
``u_axi_slave.u_stage`` banks         8      56x128   fakeregfile_64x64   1x2     8 of 64 rows
``u_axi_master.u_r.u_partial``        1      64x128   fakeregfile_64x64   1x2     none
``u_axi_master.u_wbuf`` banks         16     20x128   fakeram7_128x64     1x2     108 of 128 rows
``u_axi_master.u_awq`` banks          2      16x129   fakeregfile_32x46   1x3     16 of 32 rows, 9 bits
``u_axi_master.u_arq`` banks          2      16x107   fakeregfile_64x64   1x2     48 of 64 rows, 21 bits
stream receive banks (8 per class)    32     64x128   fakeregfile_64x64   1x2     none
``u_det_release.u_ram``               1      32x161   fakeram7_64x256     1x1     32 rows, 95 bits
====================================  =====  =======  ==================  ======  ==============

That is 41 fakeram and 128 fakeregfile macros per adapter. Several shapes
fit badly. The W store-and-forward buffer of the AXI slave uses 8 of the 64
rows of its sixteen register files, because its 1,024-bit ports set the
macro count (AXI slave design, Memories). The 16 slot banks of 20 rows in
the AXI master use under a third of their macros. The release buffer fills
under a third of its macro. The master's slot banks are 2,560 bits each,
below the limit, and could be flops instead, but as flops they would add
about 41,000 flip-flops and their read multiplexers to the adapter. The AXI
slave's staging buffer writes a flit over two cycles in 8 banks of 56 rows,
which fill 56 of the 64 rows of their register files. The request queue
banks of the AXI master hold 16 entries each in macros of 32 (AW) and 64
rows (AR).

The platform ships a Verilog view of the fakeregfile macros that has a single
address port, so it cannot stand in for them in a netlist simulation.
``syn/models/fakeram_models.v`` holds our own models of every macro in the
table. Their outputs hold on write and idle cycles, as the wrappers expect,
and the port names and widths of every model match the macro's Liberty view.

Every array in the design was listed from the same elaboration (``proc``
and ``memory_collect``, no flattening of memories). Every array over 4,096
bits is one of the wrapper instances above. The arrays left as flops that
come closest to the limit are:

==========================================  ======  =======  =====================================
Array                                       Shape   Bits     Note
==========================================  ======  =======  =====================================
``u_axi_master.u_w.u_fetch.pq_reg``         32x128  4,096    exactly at the limit, any growth in
                                                             depth or width stops the flow
``u_axi_slave.u_reorder.racc_reg``          64x64   4,096    exactly at the limit
``u_axi_master.u_rsp.u_data.data_reg``      32x128  4,096    exactly at the limit
``u_replay.u_slots.slot_data_reg``          2x1984  3,968
``u_packer.u_out.slots_reg``                2x1920  3,840
``u_axi_master.u_w.u_out.u_out``            4x577   2,308
``u_axi_slave.u_reorder.u_rq``              4x523   2,092
==========================================  ======  =======  =====================================

Ten more arrays hold 2,048 bits each: the six packer slot buffers, the replay
deadlines and two slot queues of the AXI slave.

Constraints
-----------

ASAP7 works in picoseconds. Every port is budgeted against a flop of a
neighbouring block on the same clock tree, and we model that flop as clocked
exactly when a reference flop of our own block is. The SDC picks the first
flip-flop of the netlist as the reference and gives every port delay against
the clock at its clock pin (``-reference_pin``). Before CTS the clock is ideal
and the reference adds nothing. After CTS the port delays move with the real
insertion delay of the block's tree, so a budget means the same before and
after the tree is built, and at both corners.

=======================  ============  ==============================================
Item                     Value         Meaning
=======================  ============  ==============================================
``clk`` period           3,000 ps      333 MHz adapter clock
clock uncertainty        50 ps setup,
                         20 ps hold
input delay, maximum     900 ps        30% of the cycle for the far side
input delay, minimum     40 ps         a 40 ps clock-to-output at the far flop
output delay, maximum    900 ps        30% of the cycle for the far side
output delay, minimum    -20 ps        a 20 ps hold requirement at the far flop
input drive              ``BUFx2``
output load              4 fF
=======================  ============  ==============================================

All six delays are relative to the clock at the reference flop. The
constraints used to add an assumed insertion delay instead, 600 ps at the slow
corner and 350 ps at the fast one. CTS gives far less in a small unit. In
``abd_credit`` the flops sit 50 to 121 ps from the clock port (WC and BC
together, ``report_clock_latency`` in the sign-off log), so the output hold
budget of the old constraints asked for about 370 ps of data delay on every
output. CTS tried to meet it with hold buffers, reached the flow's buffer limit
and stopped. With the reference flop the same unit needs no hold buffer on its
outputs and closes with +24 ps of hold slack at the fast corner. In the replay
unit the tree reaches 280 to 480 ps at the slow corner, and the reference
follows it there too.

Every input port other than ``clk`` gets both a minimum and a maximum input
delay, and every output both a minimum and a maximum output delay. The
timing exceptions are:

=====================================  ====================  ================================================
Exception                              Where                 Reason
=====================================  ====================  ================================================
false path from ``sb_rx``              ``syn/abd.sdc``       asynchronous to ``clk``, it enters the two-flop
                                                             synchronizer wrapper, so only the second flop
                                                             onwards is timed
false path from ``rst_n``              ``syn/sta.tcl`` only  before placement the reset net drives thousands
                                                             of flops with no buffer tree, so its delay
                                                             means nothing until the layout runs time it
=====================================  ====================  ================================================

The pre-layout report therefore lists exactly one unconstrained endpoint per
sideband, the D pin of the first synchronizer flop.

Flow settings
-------------

The settings that differ from the ORFS defaults are:

* ``SYNTH_HDL_FRONTEND = slang`` and ``SYNTH_ARGS = -noabc -nofsm``. FSM
  extraction is off because ``fsm_extract`` in the installed Yosys fails an
  assertion on the full adapter, and our state encodings are chosen by hand.
* ``CORNER = WC`` for synthesis and ``CORNERS = WC BC`` for layout, with the
  macro Liberty files in both corner lists.
* ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` list the macros,
  ``MACRO_PLACE_HALO = 2 2`` and ``GDS_ALLOW_EMPTY = fake.*``.
* ``ADDER_MAP_FILE`` is empty, so adders are left to ABC.
* ``SYNTH_HIERARCHICAL = 1`` for the packer and the two AXI units. ABC
  then maps each of their larger submodules on its own, which is far quicker
  than one flat run (the flat AXI slave, about 180,000 gates, spent 53
  minutes in ABC). A module marked ``(* keep_hierarchy = 0 *)``, as every
  submodule of the packer's planner is, is flattened into its parent
  whatever its size. Every other unit is flat and its netlist holds one
  module.

Keep ``TMPDIR`` short and ``TERM`` set, because ABC can hang on a long temporary
path.

Running
-------

=====================================================  ==========================================================
Command                                                Result
=====================================================  ==========================================================
``make synth``                                         every unit, then the joined netlist
                                                       ``build/syn/abd_top/abd_top_full.v`` and its timing
``make -C syn synth-unit UNIT=abd_time``               one unit to a netlist, then its timing
``make -C syn synth-units``                            every unit in ``SYNTH_UNITS``, one after another
``make -C syn sta UNIT=abd_time``                      the timing report again for a unit already synthesized
``make gatesim``                                       the two gate-level checks below on the joined netlist
``make -C syn gatesim-axi-units``                      the AXI check once per unit netlist (``GATESIM_EACH``)
``make -C syn gatesim-reset-units``                    the reset check once per unit netlist
``make pnr``                                           layout of every unit in ``PNR_UNITS``, then the sign-off
``make -C syn pnr PNR_UNITS=abd_replay``               one unit
=====================================================  ==========================================================

Synthesis and timing use at most three cores (``CORES``) and one Yosys run
at a time. Each timing run writes ``sta_wc.log`` and ``violators.rpt`` to
the unit folder under ``build/syn`` and prints its summary lines, for
example::

  sta: cells 18000 flops 2808 macros
  sta: worst setup 760.6 ps from cfg_time_master to tp_locked, depth 8
  sta: time 7.81 s, peak memory 205440 kB

The depth is the number of cells on the worst path, not counting the
launching flop. A path from a flop is named after that flop. The cell count
includes macros and tie cells.

The pre-layout report times the netlist as synthesized, with no buffer trees.
A net with thousands of sinks then looks far slower than it will be once
placement buffers it, ``rst_n`` above all, so that report leaves ``rst_n``
untimed and should be read for logic depth rather than for the last 100 ps.
The clock is ideal there, so port paths get exactly their budgets. The unit
figures of this page were measured while the constraints still added the
assumed 600 ps to both the ports and every clock sink, which gives the same
budgets before CTS.

The sign-off script (``syn/signoff.tcl``) runs on the final database of each
unit. It fails the unit if any signal net is unrouted, if the router's DRC
report is missing or unreadable or lists any violation, or if setup or hold
slack is negative at either corner. It also prints the design area, the
instance count and the insertion delay of the clock tree, and ``make pnr``
writes the run time and peak memory of each unit's flow to
``build/syn/<unit>/pnr_time.txt``.

Gate-level checks
-----------------

``make gatesim`` runs outside CI on the netlists of ``make synth``.

The reset check (``make -C syn gatesim-reset``) simulates the adapter netlist
in Icarus with the platform cell models (``*RVT*.v`` and ``empty.v``) and our
macro models. Every flop and macro starts at X. The testbench
(``syn/gatesim/abd_reset_tb.v``) holds reset for 16 cycles with every input
idle, then requires each control output to be 0 or 1 in each of the 200
cycles that follow. The control outputs are ``phy_tx_data``, ``sb_tx``,
every AXI valid and ready, the stream and deterministic valids, readies and
``m_det_late``, ``tp_locked``, ``tp_sched_ready``, ``tp_event``,
``tp_time``, ``s_apb_pready``, ``s_apb_pslverr`` and ``irq``.

The AXI check (``make -C syn gatesim-axi``) runs one top-level test
(``GATESIM_AXI``, by default ``tb_axi_same_id``) on the two-adapter testbench
in Verilator. Bound checkers of the replaced units are left out. Verilator
has no four-state logic and does not read the UDP tables of the platform flop
models, so ``syn/models`` holds a two-state model of the one flop that
synthesis maps to (``DFFHQx4_ASAP7_75t_R``), and the combinational platform
models are used as they are.

The gate-level build differs from the RTL builds of ``dv/`` in five ways,
all set in ``syn/gatesim/run_axi.py``. The X settings of the shared runner
(``--x-assign unique``, ``--x-initial unique`` and random reset values) are
kept.

* The cocotb runner marks every signal public (``--public-flat-rw``). In a
  netlist that keeps every cell pin as a variable of its own, with an entry
  in the VPI symbol table, and the C++ of a 60,000-cell unit then needed
  several hours to compile. The AXI test drives and samples only the
  testbench ports, so the gate-level build makes the top level alone public
  (``--public-depth 1``). A test that probes signals inside a die by
  hierarchy cannot run on this build.
* Files and functions are split at 4,000 statements (``--output-split``
  and ``--output-split-cfuncs``, ``GATESIM_SPLIT``), and make compiles them
  with ``CORES`` jobs.
* The model is compiled without optimization (``-O0`` for the fast and slow
  files alike, ``GATESIM_OPT``).
* Each unit netlist is a hierarchical block (``--hierarchical``). The script
  writes a control file beside the build with a ``hier_block`` line per
  unit, and Verilator converts each unit in a process of its own, once for
  both dies and ``CORES`` blocks at a time. In a flat build every cell is
  copied once per die when Verilator builds the scopes. The second six-unit
  build below needed 1.9 GB in its largest process with blocks, and flat it
  had passed 4.5 GB when it was stopped.
* The DFG optimizer is off (``-fno-dfg``). On the stream unit netlist it
  took 40% of the Verilator time, and without it the C++ grew by 17%.

``GATESIM_FLAGS`` replaces the last two (``--hierarchical -fno-dfg``), and
an empty value gives the flat build with DFG.

Every phase runs under ``/usr/bin/time``, and the run prints the wall time
and peak memory of Verilator, of the C++ compile and of the test and keeps
them in ``build/gatesim/<units>.times.txt``. The peak is that of the
largest single process, which for the compile is one ``cc1plus``.

``GATESIM_UNITS`` picks the netlists that stand in for their RTL, by default
``abd_top`` for the whole joined adapter. Both checks read the prefixed unit
netlists, so a gate-level submodule can never replace an RTL module of the
same name. Two whole adapters at gate level are too large for Verilator on
this machine, so ``make -C syn gatesim-axi-units`` runs the AXI check once
per unit, with that unit's netlist in both dies and every other unit as RTL,
and fails at the end if any unit failed. ``gatesim-reset-units`` does the
same for the reset check. ``GATESIM_EACH`` narrows either loop to some
units, for example ``GATESIM_EACH="abd_credit abd_link"``.

Results
-------

The unit figures come from the last ``make synth`` run, before layout, at
the slow corner with a 3,000 ps clock and data pins only. Cell counts include
macros and tie cells, and the macros are fakeram7 (``ram``) and fakeregfile
(``regfile``) shapes. The last change of the RTL touched only ``abd_time``
and ``abd_top`` (the far lock of the deterministic port). The fourteen other
unit netlists were copied into the build folder from the previous
``make synth`` run of the same day, whose RTL they match, and ``make synth``
found them up to date and synthesized ``abd_time`` and the top level again.
Eight of those fourteen had in turn been copied into that run from an
earlier one.

==============================  =======  ======  ===================================  ================
Unit                            Cells    Flops   Macros                               Setup slack (ps)
==============================  =======  ======  ===================================  ================
``abd_lane_tx``                 49,897   2,409   none                                 +827.5
``abd_deskew``                  35,357   5,735   none                                 +935.9
``abd_lane_rx``                 57,475   4,020   none                                 +1,051.2
``abd_link``                    4,344    681     none                                 +1,448.8
``abd_credit``                  2,284    169     none                                 +1,316.9
``abd_packer``                  206,277  18,746  none                                 +216.8
``abd_replay``                  58,806   7,606   8 ram 64x256                         +339.0
``abd_rxcheck``                 25,317   4,417   none                                 +1,498.8
``abd_axi_master``              232,584  25,068  32 ram 128x64, 6 regfile 32x46,      +739.5
                                                 6 regfile 64x64
``abd_axi_slave``               234,981  24,748  20 regfile 128x64, 32 regfile 64x64  +354.7
``abd_stream``                  84,830   6,208   64 regfile 64x64                     +1,027.1
``abd_det_tx``                  5,146    988     none                                 +654.8
``abd_det_release``             3,475    908     1 ram 64x256                         +559.6
``abd_time``                    18,061   2,811   none                                 +735.3
``abd_regs``                    6,833    1,075   none                                 +532.5
==============================  =======  ======  ===================================  ================

The worst path of each unit is:

==============================  ==========================  =================================  =====
Unit                            Worst path starts at        Ends at                            Depth
==============================  ==========================  =================================  =====
``abd_lane_tx``                 ``ls_tx_mode[0]``           ``lt_beat_ready``                  7
``abd_deskew``                  ``ls_rx_map[14]``           ``dk_lane_failed[14]``             4
``abd_lane_rx``                 ``ls_rx_map[3]``            ``sel_reg[10]``                    23
``abd_link``                    ``dk_lane_failed[13]``      ``u_ltsm.cycle_reg[0]``            13
``abd_credit``                  ``pk_cr_use_valid``         ``cr_avail[58]``                   15
``abd_packer``                  ``ls_active``               ``pk_rsp_take[2]``                 18
``abd_replay``                  ``rx_ack_seq[0]``           ``rp_beat_data[1016]``             36
``abd_rxcheck``                 ``lr_beat_data[401]``       ``u_crc.part_reg[1][9]``           11
``abd_axi_master``              ``ls_flush``                ``am_rcv_free[0]``                 8
``abd_axi_slave``               ``s_axi_awlen[3]``          ``s_axi_awready``                  18
``abd_stream``                  ``m_stream_ready[2]``       ``st_rcv_free[8]``                 3
``abd_det_tx``                  ``tm_mono[0]``              ``s_det_ready``                    10
``abd_det_release``             ``tm_mono[13]``             ``m_det_late``                     16
``abd_time``                    ``cfg_time_master``         ``tp_locked``                      8
``abd_regs``                    ``s_apb_penable``           ``s_apb_prdata[0]``                14
==============================  ==========================  =================================  =====

Every unit meets the clock. Most worst paths run from an input to an output
or from an input to a flop, so they use the port budgets of the constraints.
The packer's worst path now runs from ``ls_active`` through its response
buffer to ``pk_rsp_take``, and its planner's worst path is +297.9 ps (packer
design). The AXI slave's worst path ends at ``s_axi_awready``, which depends
through 18 cells on the AW burst length of the same cycle.

Before figures
--------------

The before figures are those of the previous ``make synth`` run.

======================  ============  ========  ============================================
Unit                    Before        After     Change
======================  ============  ========  ============================================
``abd_packer``          202,938       206,277   second run's figures worked out for every
                                                candidate beside the choice (-520.4 ps
                                                before, +216.8 ps after)
``abd_lane_tx``         63,874        49,897    lanes and two lane-map slices as submodules,
                                                one 16:1 select per lane
``abd_lane_rx``         57,946        57,475    lanes and two unmap slices as submodules
``abd_replay``          58,220        58,806    count of retrains without progress
``abd_regs``            6,596         6,833     ``STAT_LINK_FAIL``, ``REPLAY_LIMIT[11:8]``
                                                and interrupt bit 9
``abd_time``            18,277        18,061    lock flag in the time flit and the far die's
                                                lock kept for the deterministic port
======================  ============  ========  ============================================

Whole-adapter run
-----------------

``make synth`` joined ``abd_top`` with the fifteen unit netlists above and
timed the result as one design.

=========================  ===================================================================
Figure                     Value
=========================  ===================================================================
joined netlist             ``abd_top`` and fifteen units, 1,016,585 cells, 104,951 flops and
                           169 macros (41 ram, 128 regfile), no module defined twice
unit lines                 each of the fifteen equal to the unit's own report
worst setup                +270.3 ps, the AXI slave path above, no failing endpoint
worst crossing setup       +1,165.5 ps, 33 cells from ``u_link/u_ltsm.ls_state[3]`` to
                           ``u_axi_master/u_rsp/data_used[5]``
OpenSTA                    687 s and 4.0 GB peak with two threads, next to layout runs
``make synth``             about 17 min, with ``abd_time`` and the top level synthesized
                           again and the rest up to date
=========================  ===================================================================

The crossing path starts at the link state, passes the packer's output stage
and ends in the AXI master's response queue. It crosses unit boundaries
combinationally and still leaves 1.2 ns.

Gate-level runs
---------------

The AXI runs below used the netlists of the ``make synth`` run above, with
the named units as gates in both dies and every other unit as RTL. Each was
made with ``make -C syn gatesim-axi GATESIM_UNITS="<units>" CORES=2`` on
cores 4 to 7, next to two or three layout runs that held 10 to 20 GB of the
23 GB. Times are wall times and memory is the peak of the largest single
process, both as the run prints them. The cell count is that of one die.
The first build was flat with DFG, and every later build used the
hierarchical blocks without DFG, except the ``abd_time`` row. The first
build still had the time unit's netlist from before the far lock of the
deterministic port. The ``abd_time`` row is the netlist of the final RTL on
its own, built flat with DFG by the earlier ``run_axi.py``, which lost its
build times.

=====================================  =======  ===================  ================  ========  ========
Units as gates                         Cells    Verilator            C++ compile       Test      Result
=====================================  =======  ===================  ================  ========  ========
``abd_lane_tx``, ``abd_lane_rx``,      195,632  12.3 min, 5.7 GB     7.3 min, 0.7 GB   4.2 min   pass
``abd_replay``, ``abd_link``,
``abd_regs``, ``abd_time``
``abd_deskew``, ``abd_rxcheck``,       156,409  6.5 min, 1.9 GB      10.8 min, 0.5 GB  11.1 min  pass
``abd_credit``, ``abd_stream``,
``abd_det_tx``, ``abd_det_release``
``abd_packer``, first attempt          206,277  stopped after        none              none      not run
                                                2.6 min at 2.5 GB
``abd_packer``, second attempt         206,277  25.2 min, 4.1 GB     4.3 min, 0.5 GB   8.6 min   pass
``abd_time``, far-lock RTL             18,061   not kept             not kept          0.5 min   pass
``abd_axi_master``                     232,584  29.0 min, 4.2 GB     4.4 min, 0.5 GB   3.6 min   pass
``abd_axi_slave``                      225,898  22.2 min, 4.0 GB     6.1 min, 0.5 GB   7.0 min   pass
=====================================  =======  ===================  ================  ========  ========

The second six-unit build was first started flat, and the machine ran out
of memory after 14.7 minutes of Verilating at 4.5 GB. The kernel then stops
the process with the highest score, which is ours by design, so that a
layout run is never the one to go. The first packer build was stopped the
same way in its top-level Verilator process while the packer block was
being converted beside it. The second started when a layout run had ended.
Its top-level process held 2.5 GB while the block process ran, so the two
together peaked at 6.5 GB. The block process stayed at 2.5 GB for 20 of
the 25 minutes, and on the stream netlist the longest Verilator step was
inlining the cells. The AXI master and AXI slave builds ran later, side by
side, on the netlists of the final ``make synth`` run, each with a peak of
about 4 GB in its block process.

The settings were compared on ``abd_time`` alone, with the two builds of
each pair side by side. The second pair ran under heavier load.

=======================  ================  ===========  ========
Settings                 Verilator         C++ compile  Test
=======================  ================  ===========  ========
flat, DFG                42.5 s, 0.77 GB   103 s        24 s
blocks, no DFG           29.9 s, 0.64 GB   130 s        31 s
blocks, DFG              53.5 s, 0.45 GB   291 s        77 s
flat, no DFG             45.4 s, 0.72 GB   298 s        85 s
=======================  ================  ===========  ========

On a unit this small the new settings cost time (190 s against 170 s for
the whole run), because the block boundary and the missing DFG passes give
more C++ and a slower model. We keep them because memory is what limits
the large netlists on this machine. On twelve files of an earlier replay
build the C++ bodies took 12 s of CPU at ``-O0`` and 21 s at ``-O1``, so
the gate-level build still compiles at ``-O0``.

The reset check on the whole joined netlist of the previous run, before the
far lock changed ``abd_time`` (``make -C syn gatesim-reset``), passed: all 24 control outputs were known for
200 cycles after reset from X. Icarus built it in 165 s with a peak of
10.2 GB and ran it in 188 s with 3.6 GB, with no layout running beside it.

The reset check also passed for each of the fifteen unit netlists of an
earlier run on its own, with the other units as RTL
(``make -C syn gatesim-reset-units``). The six netlists that have changed
since (the lane units, the replay unit, the link, the registers and the
time unit, this last one with the far lock) passed it again, each in under
10 s of build and 7 s of run, with
``make -C syn gatesim-reset-units GATESIM_EACH="abd_time abd_lane_tx abd_lane_rx abd_replay abd_link abd_regs"``.
The whole joined netlist of the final run has not had the check, because
its 10.2 GB could not be spared next to the layout runs. The largest runs, with the AXI master, AXI slave and packer
netlists, built in Icarus in 49 to 58 s with a peak of 2.1 to 2.3 GB and
ran in 34 to 39 s.

Runs not made
-------------

* The AXI check on the whole joined netlist. Two adapters at gate level are
  too large for Verilator here, and the hierarchical build has not been
  tried on it.
* ``make pnr`` and the sign-off script on every unit not in the README's
  layout table.

The RAM mapping was checked against the behavioural wrappers once, in Icarus
with random traffic, on the eight shapes of an earlier memory table plus a
600x200 single-port and a 200x100 1R1W deep tiling, and no mismatch was
found. Seven shapes of the current table have not been checked that way:
128x128 and 512x64 on ``fakeregfile_128x64``, 8x1024 and 56x128 on
``fakeregfile_64x64`` (all in the AXI slave), and 20x128 on
``fakeram7_128x64``, 16x129 on ``fakeregfile_32x46`` and 16x107 on
``fakeregfile_64x64`` (in the AXI master). Their netlists passed the reset
check only, which exercises the macros lightly, and the 56x128 staging
banks have not had a gate-level run at all.

Layout
------

``make pnr`` takes each unit through the stock ORFS flow, from synthesis to
detailed routing, with the same ``syn/config.mk`` and ``syn/abd.sdc`` as the
synthesis runs, and then runs the sign-off script on the result. CTS builds
the real clock tree, and the flow repairs setup and hold at both corners
after CTS and again after global routing. Hold is repaired to 30 ps above
zero (``HOLD_SLACK_MARGIN``), because detailed routing still takes 10 to
15 ps off a short path. Each run works in ``build/syn/<unit>``, and
``PNR_CORES`` sets the threads of one run. We run at most two layouts at a
time with three threads each, next to the other work on the machine.

=====================================================  ============================================
Command                                                Result
=====================================================  ============================================
``make -C syn pnr PNR_UNITS=abd_link``                 one unit, whole
``make -C syn pnr PNR_UNITS=abd_stream_rx``            one reduced configuration (see below)
``make -C syn pnr PNR_UNITS="abd_link abd_regs"``      several, one after another, failing at the
                                                       end if any failed
=====================================================  ============================================

Hold into RAM macros
~~~~~~~~~~~~~~~~~~~~

Every input pin of a fakeram or fakeregfile macro asks for 50 ps of hold,
70 ps with the hold uncertainty. At the fast corner a flop's clock-to-output
and a few gates give far less, so almost every data, address and enable pin
of a macro needs hold buffers. In ``abd_det_release`` CTS found 731 such
endpoints, most of them ``wd_in`` pins of the release RAM, the worst at
-12.9 ps before repair. Repairing them to the 30 ps margin took 1,366
buffers, and the repair after global routing added 108 more. In
``abd_stream_rx``, whose register files are written through a compaction
network, CTS needed 130 buffers for 186 endpoints before the clock tree hook
below.

The flow calls ``repair_timing`` without ``-max_buffer_percent``, so the
resizer stops with an error once hold repair has inserted buffers for 20% of
the instances, which is how the release buffer failed CTS before. For every
layout whose sources include a RAM wrapper, ``syn/config.mk`` sources
``syn/hold_buffers.tcl`` before CTS (through ``syn/clock_tree.tcl``, below)
and before global routing (``PRE_GLOBAL_ROUTE_TCL``). It wraps the flow's
``repair_timing_helper`` so that each repair may insert buffers for up to
100% of the instances (``HOLD_BUFFER_PERCENT``). The release buffer keeps
more than 440 ps of setup slack with its hold buffers.

The resizer takes at most 100%, and a block with many macro pins and few
cells can need more buffers than it has instances. The hook therefore repeats
a repair that stopped on the budget (RSZ-0060) as long as that pass raised
the worst or the total negative hold slack, up to ``HOLD_REPAIR_PASSES``
passes (8). Each pass takes its budget from the instance count it starts
with, so the budget doubles from pass to pass. A pass without progress, or
the last one, still fails the step, and the margin stays at 30 ps. A layout
that needs one pass sees no change.

The W buffer banks of the AXI master alone (``abd_axi_master_wbuf``) hold
no flop, so the SDC finds no reference flop and gives the port delays
against the ideal clock, while the macros see the whole insertion delay of
the real tree. After CTS, 2,272 macro inputs missed hold by up to 591.8 ps.
The repeated repair closed hold in CTS after four passes and 69,193 buffers,
but detailed placement had not legalized them after about 20 minutes. These
buffers come from the constraints, and in the AXI master the banks are
written from registers on the same tree, so the banks are laid out with
those registers in a wrapper (``abd_axi_master_w_buffer``) instead.

Clock tree at the macros
~~~~~~~~~~~~~~~~~~~~~~~~

The wrapper still failed CTS. Its 2,062 flops feed the 32 macros directly,
and after CTS the macros took their clock up to 163 ps after the earliest
flop at the fast corner (macros 255.9 to 506.9 ps, flops 343.8 to 444.5 ps).
Hold repair found 3,440 failing macro inputs, the worst at -144.5 ps, and
inserted 13,255 buffers at 40% utilization and 18,164 at 20% (the setting
in ``syn/config.mk``), and detailed placement could not legalize them either
time (DPL-0036).

The cause is the placement of the clock buffers, not their number. The macro
placer packs the macros into rows and columns along the die edge with only
their 2 um halos between them, so no standard cell fits next to a macro clock
pin. CTS builds one tree for the macros and one for the registers, balances
their latencies and then legalizes its buffers, which moves the leaf buffers
of the macro tree out of the macro area. In the worst case a leaf buffer sat
60 to 95 um from the clock pins of its four macros, and the wire to them
added 140 ps at the fast corner with a 337 ps slew. CTS balances the average
latency of the two trees, and it does so before that move. Timed before
legalization, the latest macro pin was at 446.6 ps, and after it at
506.9 ps.

The options of ``clock_tree_synthesis`` and of the macro placer that bear on
this were tried on the same placement of the wrapper, each up to CTS without
timing repair. Clock arrivals are those at the fast corner with placement
parasitics, and the hold slack is the worst of both corners before repair:

============================================  ==============  ==============  ===========
Setting                                       Macros (ps)     Flops (ps)      Worst hold
============================================  ==============  ==============  ===========
flow defaults                                 255.9 to 506.9  343.8 to 444.5  -144.5 ps
``-no_insertion_delay`` (one tree)            292.4 to 623.8  287.6 to 482.6  -282.4 ps
``-obstruction_aware``                        255.9 to 506.9  343.8 to 444.5  -144.5 ps
``-balance_levels``, two clustering levels    255.9 to 506.9  343.8 to 444.5  -144.5 ps
macro clusters of 2 within 25 um              260.3 to 467.5  340.7 to 441.5  -130.5 ps
register clusters of 10 within 20 um          263.2 to 514.2  303.9 to 476.2  -170.4 ps
buffers every 20 um                           320.3 to 548.1  399.8 to 480.2  -127.8 ps
no pull of the macros to the die edge         267.2 to 408.4  353.1 to 544.4  -185.3 ps
macro halo 8 um (channels between macros)     243.5 to 417.4  333.0 to 491.9  -111.6 ps
macro halo 8 um, no pull to the die edge      310.0 to 422.1  321.3 to 492.4  -160.0 ps
delayed leaves (``syn/clock_tree.tcl``)       412.4 to 491.9  498.2 to 552.0  -13.6 ps
============================================  ==============  ==============  ===========

Macro clusters of one macro each crash CTS in this OpenROAD (signal 11
while it writes the clock nets). None of the options moved the macros ahead
of the flops. The wider halo did shorten the macro leaves, but the
flops then spread further, and it would cost area in every design with
macros.

We therefore correct the tree after CTS has built it. For every layout
whose sources include a RAM wrapper, ``syn/config.mk`` sources
``syn/clock_tree.tcl`` before CTS (``PRE_CTS_TCL``), which in turn sources
the hold budget hook above. It wraps ``clock_tree_synthesis``, and once the
tree is built it legalizes the placement and times every leaf buffer at the
fast corner (``MACRO_CLOCK_CORNER``), a macro leaf by its latest macro pin
and a flop leaf by its earliest flop. It then sets two targets:

* every flop leaf at 40 ps (``MACRO_CLOCK_LEAD``) after the latest macro pin,
  or at the latest flop leaf if that is later
* every macro leaf at 40 ps before the flop target

An early leaf is delayed by a chain of ``BUFx4`` buffers in front of its
input, counted at 20 ps a stage (``MACRO_CLOCK_DELAY_STEP``). The delay that
every flop leaf needs is placed once, in front of the buffer that CTS puts
between the macro tree and the register tree (``clkbuf_regs_0_clk``), and
only the rest goes in front of each leaf. The hook times the tree again and
repeats up to three rounds, because a stage delays less than 20 ps and the
chains unload the branches above them. Its ``clock tree:`` lines in the CTS
log give the arrivals and the buffers added in each round.

A flop that writes a macro then meets most of the 70 ps macro hold with its
own clock-to-output delay. The lead is paid on the paths out of a macro,
which have the 218 ps clock-to-output delay of the macro to cover it. A
lead of 80 ps was tried as well, and it needed 6,631 hold buffers against
3,197 for 40 ps. The reference flop of the port delays moves with the flops,
so the larger lead failed 1,558 paths from the macros to the output ports at
the slow corner instead of 379, and more paths from the input ports to the
flops clocked after the reference.

In the wrapper the hook added 495 delay buffers in three rounds. Before
repair, 2,311 endpoints were below the 30 ps margin. At the fast corner
1,440 of them were flops fed from input ports and 492 macro pins fed from
flops, and at the slow corner 379 were output ports fed from macros and 645
flops fed from input ports, partly the same endpoints. Hold repair closed
them with 3,197 buffers in one pass, and detailed placement legalized them.

Every layout with macros now goes through the hook, so each of them was
taken to CTS once with it and once without it (``PRE_CTS_TCL`` set back to
``syn/hold_buffers.tcl``), from the same placement. The counts are those of
the hold repair in CTS, which repairs to the 30 ps margin. Arrivals are at
the fast corner after CTS, and the setup slack is the worst at the slow
corner after CTS.

===========================  ==========  ======  ============  =============  ==============  ==============  ==========
Design                       Hook        Delay   Hold          Hold buffers   Macros (ps)     Flops (ps)      WC setup
                                         stages  endpoints
===========================  ==========  ======  ============  =============  ==============  ==============  ==========
``abd_axi_master_arq``       without     none    256           1,811          155.8 to 179.4  90.3 to 108.0   +1,220.6
\                            with        21      2             2              154.1 to 177.2  208.0 to 233.5  +1,226.0
``abd_axi_master_awq``       without     none    228           553            105.5 to 150.2  110.5 to 136.6  +123.3
\                            with        96      10            10             125.7 to 154.7  187.3 to 205.2  +124.9
``abd_det_release``          without     none    731           1,366          89.7 to 92.4    91.0 to 121.9   +444.6
\                            with        82      576           899            89.1 to 91.5    122.6 to 150.7  +446.0
``abd_axi_master_w_buffer``  without     none    not recorded  18,164 (fails  255.9 to 506.9  343.8 to 444.5
                                                               DPL)
\                            with        495     2,311         3,197          412.4 to 491.9  498.2 to 552.0  +980.1
``abd_stream_rx``            without     none    186           130
\                            with        22      1             1
===========================  ==========  ======  ============  =============  ==============  ==============  ==========

The hold counts without the hook for the W buffer banks and the stream
receive buffer are those of the earlier runs described above. The W buffer
arrivals without the hook are those of the first row of the options table,
before repair, and the stream receive buffer was not timed that way. In the
release buffer the one macro already took its clock with the earliest
flops. Counted at the fast corner before repair, the hook brought the flop
to macro endpoints below the margin from 166 to 23 and those fed from input
ports from 148 to 115, while the 324 short paths between flops (327 with the
hook) are not the tree's doing and still take most of its hold buffers.

The hook times the tree with placement parasitics, and the long leaf wires
to the macros grow once they are routed. In ``abd_stream_rx`` the last
round of the hook timed the macros at up to 230.8 ps and the flops from
264.9 ps at the fast corner, but the worst hold path of the global routing report has the flop clocked
at 244.6 ps and the macro at 311.6 ps, and the repair after global routing
still needed 113 buffers. Timing the tree after global routing would need a
hook at that step, which has not been tried.

The RAM wrapper was not changed, and fewer, larger macros were not tried.

Reduced configurations
~~~~~~~~~~~~~~~~~~~~~~

A unit past about 40,000 cells does not route within the memory and time of
one run here (60,000 cells take about 18 GB), so it is laid out in parts of
under about 35,000 cells each. A part is a design of its own, named in
``PNR_UNITS`` and built from the unit's file list with the parameters the
unit gives it. Most parts are a submodule under its own name, whose parameter
defaults are the values the unit uses. A submodule that the unit instantiates
with two parameter sets is laid out through a wrapper in
``syn/abd_reduced.v``, named after its instance, which sets the unit's
parameters and ties off the inputs that the unit ties off. For example,
``abd_axi_master_arq`` is ``abd_axi_master_reqq`` with 107-bit entries, no
end counts and its flush inputs held low, as in ``u_arq``. Every part runs at
the size it has in the unit, and none of them has a reduced parameter.

A wrapper also gives a part the registers that drive it inside the unit,
where an input comes straight from a flop of the unit. Without them the
SDC's port budgets (900 ps in, 900 ps out) would leave a path from port to
port only 1,150 ps, which the unit never asks of it. ``abd_axi_master_awq``
registers ``written`` as ``written_reg`` does, and
``abd_axi_slave_tag_table`` registers the completion, serve valid and serve
tag inputs and hides the tag being served, as the reorder engine does. Both
missed 3.0 ns alone before (-393.8 ps and -97.8 ps) and meet it now
(+420.1 ps and +743.8 ps before layout). ``abd_axi_master_w_buffer`` holds
the W staging registers in front of the W buffer banks (see Hold into RAM
macros). ``abd_axi_slave_desc_engine`` registers the R descriptor slot and
its valid, which the unit drives from the staging buffer's R descriptor
queue. Without them the descriptor engine (``abd_axi_slave_reorder_desc``,
33,116 cells) misses 3.0 ns by 257.0 ps from ``desc_slot`` to ``exp_push``,
and with them it meets it (+464.1 ps). ``abd_axi_slave_slot_ring`` registers
the queue levels that the staging ring's dispatch reads, which the unit
holds in flops of the staging buffer's read side and data queue. The ring
alone (``abd_axi_slave_stage_ring``, 13,268 cells) met 3.0 ns by only
90.7 ps, from ``fly_d_n`` to ``read_data_count``, a path that is a whole
cycle from flop to flop in the unit.

==================  ================================  =============================  ========  ==================================================
Unit                Design laid out                   Parameters                     Cells     Command
==================  ================================  =============================  ========  ==================================================
``abd_packer``      ``abd_packer_buf``, the           ``DEPTH`` 16, ``AW`` 4,        9,616     ``make -C syn pnr PNR_UNITS=abd_packer_buf``
                    four stream buffers               ``LANES`` 4 (defaults)
\                   ``abd_packer_buf_wide``,          ``DEPTH`` 16, ``AW`` 4,        14,401    ``make -C syn pnr PNR_UNITS=abd_packer_buf_wide``
                    the W and response                ``LANES`` 8 (wrapper)
                    buffers
\                   ``abd_packer_buf_ctrl``,          ``DEPTH`` 4, ``AW`` 2,         1,813     ``make -C syn pnr PNR_UNITS=abd_packer_buf_ctrl``
                    the AW and AR buffers             ``LANES`` 1 (wrapper)
\                   ``abd_packer_plan``,              none                           18,362    ``make -C syn pnr PNR_UNITS=abd_packer_plan``
                    with its input registers
\                   ``abd_packer_copy_``              ``SLICE_W`` 32 (default)       10,525    ``make -C syn pnr PNR_UNITS=abd_packer_copy_slice``
                    ``slice``, one 32-bit
                    slice of a copy stage
                    (eight per unit)
\                   ``abd_packer_merge``,             none                           5,902     ``make -C syn pnr PNR_UNITS=abd_packer_merge``
                    the run merge and
                    release counts
\                   ``abd_packer_out``, the           none                           23,934    ``make -C syn pnr PNR_UNITS=abd_packer_out``
                    flit registers and the
                    waiting deterministic
                    message
``abd_axi_master``  ``abd_axi_master_awq``,           ``WIDTH`` 129, ``DEPTH`` 32,   7,700     ``make -C syn pnr PNR_UNITS=abd_axi_master_awq``
                    the AW request queue              ``AW`` 5, ``CNT_W`` 11
                                                      (wrapper)
\                   ``abd_axi_master_arq``,           ``WIDTH`` 107, ``DEPTH`` 32,   2,889     ``make -C syn pnr PNR_UNITS=abd_axi_master_arq``
                    the AR request queue              ``AW`` 5, ``CNT_W`` 11,
                                                      ``ENDS`` 0 (wrapper)
\                   ``abd_axi_master_idq``,           ``ENTRIES`` 64, ``IDX_W`` 6,   8,899     ``make -C syn pnr PNR_UNITS=abd_axi_master_idq``
                    the W and R ID lists              ``ID_W`` 8, ``TAG_W`` 6
                                                      (defaults)
\                   ``abd_axi_master_r``              none                           22,560    ``make -C syn pnr PNR_UNITS=abd_axi_master_r``
\                   ``abd_axi_master_w_``             ``ROWS`` 20 (wrapper)          2,891     ``make -C syn pnr PNR_UNITS=abd_axi_master_w_buffer``
                    ``buffer``, the W buffer
                    banks
\                   ``abd_axi_master_``               ``CNT_W`` 11 (default)         29,375    ``make -C syn pnr PNR_UNITS=abd_axi_master_ingest``
                    ``ingest``, the flit
                    register, request pick
                    and W compaction
\                   ``abd_axi_master_``               none                           15,623    ``make -C syn pnr PNR_UNITS=abd_axi_master_wstage``
                    ``wstage``, the W
                    staging registers
\                   ``abd_axi_master_``               ``CNT_W`` 11 (default)         1,458     ``make -C syn pnr PNR_UNITS=abd_axi_master_ctrl``
                    ``ctrl``, issue, flush
                    and credits
\                   ``abd_axi_master_``               ``BUF_SLOTS`` 320,             31,145    ``make -C syn pnr PNR_UNITS=abd_axi_master_w_fetch``
                    ``w_fetch``, the W                ``CNT_W`` 11 (defaults)
                    prefetch queue
\                   ``abd_axi_master_``               ``CNT_W`` 11 (default)         1,572     ``make -C syn pnr PNR_UNITS=abd_axi_master_w_seq``
                    ``w_seq``, the W beat
                    sequencer
\                   ``abd_axi_master_``               none                           28,415    ``make -C syn pnr PNR_UNITS=abd_axi_master_w_beat``
                    ``w_beat``, the W beat
                    stages
\                   ``abd_axi_master_``               none                           19,234    ``make -C syn pnr PNR_UNITS=abd_axi_master_w_out``
                    ``w_out``, the W output
                    FIFO
\                   ``abd_axi_master_``               none                           26,884    ``make -C syn pnr PNR_UNITS=abd_axi_master_rsp_data``
                    ``rsp_data``, the R data
                    queue
\                   ``abd_axi_master_``               none                           6,432     ``make -C syn pnr PNR_UNITS=abd_axi_master_rsp_desc``
                    ``rsp_desc``, the
                    descriptors and their
                    queue
\                   ``abd_axi_master_``               none                           11,953    ``make -C syn pnr PNR_UNITS=abd_axi_master_rsp_offer``
                    ``rsp_offer``, the
                    response offer
\                   ``abd_axi_master_rq``,            ``WIDTH`` 523, ``DEPTH`` 2,    4,565     ``make -C syn pnr PNR_UNITS=abd_axi_master_rq``
                    the R input FIFO                  ``AW`` 1 (wrapper)
``abd_axi_slave``   ``abd_axi_slave_tag_``            ``TAGS`` 64, ``TAG_W`` 6,      9,150     ``make -C syn pnr PNR_UNITS=abd_axi_slave_tag_table``
                    ``table``, both tag               ``ID_W`` 8 (wrapper)
                    tables
\                   ``abd_axi_slave_stage_pack``,     none                           23,714    ``make -C syn pnr PNR_UNITS=abd_axi_slave_stage_pack``
                    the staging buffer's
                    arrival
\                   ``abd_axi_slave_slot_ring``,      none (wrapper)                 12,783    ``make -C syn pnr PNR_UNITS=abd_axi_slave_slot_ring``
                    the staging ring and
                    dispatch
\                   ``abd_axi_slave_stage_read``,     none                           14,442    ``make -C syn pnr PNR_UNITS=abd_axi_slave_stage_read``
                    the slots read and the
                    descriptor queues
\                   ``abd_axi_slave_stage_data``,     none                           25,774    ``make -C syn pnr PNR_UNITS=abd_axi_slave_stage_data``
                    the R data queue
\                   ``abd_axi_slave_wbuf_pack``,      none                           32,551    ``make -C syn pnr PNR_UNITS=abd_axi_slave_wbuf_pack``
                    W packing and the burst
                    buffer RAM
\                   ``abd_axi_slave_wbuf_send``,      none                           29,684    ``make -C syn pnr PNR_UNITS=abd_axi_slave_wbuf_send``
                    the AW and W senders
\                   ``abd_axi_slave_desc_engine``,    none (wrapper)                 34,143    ``make -C syn pnr PNR_UNITS=abd_axi_slave_desc_engine``
                    the R descriptor engine
\                   ``abd_axi_slave_reorder_data``,   none                           8,724     ``make -C syn pnr PNR_UNITS=abd_axi_slave_reorder_data``
                    the R data engine and
                    the reorder RAM
\                   ``abd_axi_slave_reorder_read``,   none                           26,429    ``make -C syn pnr PNR_UNITS=abd_axi_slave_reorder_read``
                    the R output engine
``abd_replay``      ``abd_crc32``, both CRC           none                           8,639     ``make -C syn pnr PNR_UNITS=abd_crc32``
                    engines
\                   ``abd_replay_slots``,             none                           22,989    ``make -C syn pnr PNR_UNITS=abd_replay_slots``
                    the data and CRC of
                    both slots
\                   ``abd_replay_deadline``,          ``DEPTH`` 64, ``ADDR_W`` 6     11,105    ``make -C syn pnr PNR_UNITS=abd_replay_deadline``
                    the release times                 (defaults)
\                   ``abd_replay_beat``, the          none                           6,229     ``make -C syn pnr PNR_UNITS=abd_replay_beat``
                    output register
``abd_stream``      ``abd_stream_rx``, the            ``HALF_SLOTS`` 8 (default)     13,407    ``make -C syn pnr PNR_UNITS=abd_stream_rx``
                    receive buffer of each
                    class
\                   ``abd_stream_tx``, the            none                           8,623     ``make -C syn pnr PNR_UNITS=abd_stream_tx``
                    transmit side of each
                    class
``abd_lane_tx``     ``abd_lane_tx_map``,              ``SLICE_W`` 32 (default)       15,441    ``make -C syn pnr PNR_UNITS=abd_lane_tx_map``
                    one 32-bit slice of the
                    lane map (two per unit)
\                   ``abd_lane_tx_lane``,             ``LANE`` 0                     539       ``make -C syn pnr PNR_UNITS=abd_lane_tx_lane``
                    the scrambler and word
                    register of one lane
                    (18 per unit)
``abd_lane_rx``     ``abd_lane_rx_unmap``,            ``SLICE_W`` 32 (default)       15,306    ``make -C syn pnr PNR_UNITS=abd_lane_rx_unmap``
                    one 32-bit slice of the
                    unmap (two per unit)
\                   ``abd_lane_rx_lane``,             ``LANE`` 0                     1,039     ``make -C syn pnr PNR_UNITS=abd_lane_rx_lane``
                    the descrambler and lane
                    test counter of one lane
                    (18 per unit)
==================  ================================  =============================  ========  ==================================================

The cells are those of ``make -C syn synth-unit UNIT=<design>`` on the design
alone, macros and tie cells included. The AW queue has 6
``fakeregfile_32x46`` macros, the AR queue 4 ``fakeregfile_64x64``, the R
beat unit 2 ``fakeregfile_64x64``, the W buffer banks 32 ``fakeram7_128x64``
and no flop, and each stream receive buffer 16 ``fakeregfile_64x64``. Of
the AXI slave's parts, the slot ring and the W packing part hold 16
``fakeregfile_64x64`` each, the R data engine 16 ``fakeregfile_128x64`` and
the descriptor engine 4 ``fakeregfile_128x64``. A part
that the unit holds more than once, such as the stream buffers of the packer,
is laid out once.

The AXI master is laid out in parts that follow its pipeline (AXI master
side design). Every one of them meets 3.0 ns alone with the SDC port budgets
on all its ports, so none needs registers from a wrapper. The closest is the
ingest stage (+196.7 ps, from the stage 1 slot types to the end count of the
second AW), whose path continues into the AW queue inside the unit. The W
staging registers are laid out twice, in ``abd_axi_master_wstage``, where
they are, and in front of the banks in ``abd_axi_master_w_buffer``. The R
input FIFO is an ``abd_fifo`` like several others, so it is laid out through
a wrapper that sets its width and ties off its flush. What stays outside
every part is the unit's top level, 127 cells of wiring and the 10-bit B
FIFO.

The parts of the AXI slave (AXI slave design) were timed alone at 3.0 ns
before layout, with a response pool of 320 units. The pool is now 448 units
(56 of the 64 rows of each ring bank), and the parts were not synthesized
again alone. Their layout runs use the 448-unit RTL.

==============================  ===========  ===========================================  =====
Design                          Setup slack  Worst path                                   Depth
==============================  ===========  ===========================================  =====
``abd_axi_slave_stage_pack``    +144.7 ps    ``flush`` to ``write_elem[1019]``            21
``abd_axi_slave_slot_ring``     +422.2 ps    ``flush`` to ``read_data_count[1]``          16
``abd_axi_slave_stage_read``    +886.9 ps    ``read_slots[896]`` to ``push_slots[640]``   6
``abd_axi_slave_stage_data``    +1,536.1 ps  ``dq_rd_reg[2]`` to ``data_slots[256]``      11
``abd_axi_slave_wbuf_pack``     +563.5 ps    ``s_axi_wstrb[63]`` to ``buf_first_reg[0]``  31
``abd_axi_slave_wbuf_send``     +896.9 ps    ``flush`` to ``ram_read``                    7
``abd_axi_slave_desc_engine``   +464.1 ps    ``u_desc.entry_reg[1]`` to ``desc_err``      30
``abd_axi_slave_reorder_data``  +777.6 ps    ``data_count[1]`` to ``data_take[0]``        8
``abd_axi_slave_reorder_read``  +1,425.3 ps  ``out_addr_reg[0]`` to ``read_mask[5]``      12
==============================  ===========  ===========================================  =====

Six of these paths start at an input port. The flush and ``s_axi_wstrb``
are ports of the unit as well, and the ring bank outputs (``read_slots``)
and ``data_count`` come from a macro and from flops of the neighbouring
part. The arrival part has the smallest margin, on the path from the flush
to the compressed slots, which in the unit continues into the write port of
a ring bank.

The two stream buffer designs of the packer have many more ports than their
cell count suggests (2,611 and 3,127), and the edge of a core at 40%
utilization has too few pin slots for them (2,608 and 3,008). The pins are
placed on M4 at the left and right edges and on M5 at the top and bottom,
both on a 48 nm pitch, and the pin placer keeps two tracks between pins, so
an edge takes one pin per 0.096 um. ``syn/config.mk`` gives each of them a
square die of its own on which the ports fill about 60% of the slots, so
that a pin can sit close to the logic it connects to:

==============================  =====  ================================  ===========
Design                          Ports  Edge for 60% of the slots         Die side
==============================  =====  ================================  ===========
``abd_packer_buf``              2,611  2,611 x 0.096 um / 0.6 = 418 um   105 um
``abd_packer_buf_wide``         3,127  3,127 x 0.096 um / 0.6 = 500 um   125 um
``abd_packer_copy_slice``       3,950  3,950 x 0.096 um / 0.6 = 632 um   158 um
``abd_packer_merge``            6,402  6,402 x 0.096 um / 0.6 = 1024 um  257 um
``abd_replay_slots``            6,152  6,152 x 0.096 um / 0.6 = 984 um   247 um
``abd_replay_beat``             5,138  5,138 x 0.096 um / 0.6 = 822 um   206 um
``abd_axi_master_ingest``       4,419  4,419 x 0.096 um / 0.6 = 707 um   177 um
``abd_axi_master_wstage``       3,989  3,989 x 0.096 um / 0.6 = 638 um   160 um
``abd_axi_master_w_fetch``      4,422  4,422 x 0.096 um / 0.6 = 708 um   177 um
``abd_axi_master_w_beat``       2,936  2,936 x 0.096 um / 0.6 = 470 um   118 um
``abd_axi_master_rsp_offer``    2,207  2,207 x 0.096 um / 0.6 = 353 um   89 um
==============================  =====  ================================  ===========

The five AXI master parts in the table pass whole flits, slot lanes or
beats from one pipeline stage to the next, so they get a die of the same
kind. Their port counts are those of the synthesized netlists. None of them
has been laid out yet. The packer's copy slices and run merge and the
replay unit's slot store and beat register carry slots or whole flits and
get such a die too. Their port counts are those of the RTL, and none of them
has been laid out.

The cells then take 13 to 14% of the core, so the area of these two layouts
is set by their pins. Inside the packer the same signals run between
submodules and never reach a pin. The low utilization makes the port nets
long (110,000 um of port wiring in ``abd_packer_buf`` after pin placement),
and detailed routing of that design needed more than 4 GB.

The parts below are past the limit on their own, and no parameter of theirs
shrinks them, so they have no configuration. The cells of the packer and the
AXI slave are those of the unit's own synthesis, which keeps the
submodules, as given on its design page. The replay figure is the flat unit
(59,139 cells) less the runs of its CRC engines, slot store, deadline store
and beat register alone, and the stream unit is flat, so its top level has
no count of its own. The logic that a unit holds outside its submodules
cannot be laid out apart from them, because a layout needs every instance to
have a cell or macro view, and a black box has none.

==================  =================================================  ==============
Unit                Not laid out                                       Cells in the
                                                                       unit
==================  =================================================  ==============
\                   the unit's own logic (ingest, issue, credits)      51,510
``abd_axi_slave``   the unit's own logic and queues                    6,017
\                   the complete and error flags of the reorder        not measured
                    engine
``abd_replay``      the unit's own logic (window, slot states, RAM     about 1,500
                    port, late check)
``abd_stream``      the unit's own logic, the registered flit and its  not measured
                    half select (1,984 flops and a 1,024-bit
                    multiplexer)
==================  =================================================  ==============

The parts laid out hold all of the packer but an AND gate and its constant
ties, all of the AXI master's and the AXI slave's but their top levels, about
97% of the replay unit's, and all of the stream unit but its top level. Laying
the rest out would need a finer split of their RTL into submodules, or the
flow's hierarchical mode (``BLOCKS``), in which laid-out submodules are
placed as macros in their parent.

``syn/config.mk`` lists ``abd_packer_copy``, ``abd_axi_master_rsp``,
``abd_axi_slave_stage``, ``abd_axi_slave_wbuf`` and ``abd_axi_slave_reorder``
for synthesis only, so that each can be synthesized alone. On their own the
response stream maps to 42,161 cells (+1,363.3 ps), just past the 40,000
mark, and
the AXI slave's W buffer to 61,180. The response stream is laid out in its
three parts instead. The packer's copy stage mapped to 42,679 cells (no flop,
+137.0 ps) before it was cut into bit slices, and is laid out slice by slice.

The two lane units are built from one module per lane and two bit slices of
the lane map (lane design, Structure). Most of their cells are in the map,
which is why it is sliced. A lane module is synthesized and laid out as lane
0, because the lane number of the other 17 changes only constants. The
split transmit map has one 16:1 select per lane where the flat module had a
16:1 and two 8:1 selects, so ``make -C syn synth-unit UNIT=abd_lane_tx`` now
gives 49,897 cells (2,409 flops, +827.5 ps of setup slack). The receive unit
gives 57,475 cells (4,020 flops, +1,051.2 ps).

A submodule laid out on its own gets the unit port budgets of the SDC on its
ports, although inside the unit they face logic of the same unit. Its figures
show that the submodule places, routes and closes timing as a block, not
what the whole unit would do.

Every part meets 3.0 ns in the pre-layout timing of its ``synth-unit`` run.
The closest are the AXI master's ingest stage (+196.7 ps), the AW queue
(+420.1 ps, through its wrapper), the planner (+181.2 ps alone, with its
input registers and its submodules flattened) and the tag table (+743.8 ps,
through its wrapper). The planner alone had missed by
-660.3 ps before those figures were added, and the AW queue and tag table
by -393.8 ps and -97.8 ps before their wrappers held the unit's registers.

Clock tree against the constraints
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The SDC gives every port delay against the clock at one reference flop,
the first flop of the netlist, so it assumes that the neighbouring block
clocks its flops exactly when ours reaches that flop. The sign-off log gives,
for each corner, the insertion delay of the whole tree and of the reference
flop, for example for ``abd_link``::

  signoff: corner WC clock latency 132.1 to 152.2 ps, reference flop 132.9 to 147.2 ps at u_ltsm.aligned_reg$_SDFF_PN0_/CLK
  signoff: corner BC clock latency 66.7 to 77.6 ps, reference flop 67.4 to 72.1 ps at u_ltsm.aligned_reg$_SDFF_PN0_/CLK

In the two runs below the tree reaches its sinks in 132 to 167 ps at the
slow corner and 67 to 98 ps at the fast one, about a quarter of the 600 ps
and 350 ps that the constraints used to assume. The reference flop lies
inside that range in both, at most 12 ps from either end. A flop clocked
later than the reference by some amount gains that amount of setup on an
input path and loses it on hold, and the other way round on an output path.
The minimum port delays (40 ps in, a 20 ps hold requirement out) and the
30 ps repair margin cover that spread in both runs. Whether the
neighbouring block really clocks its flops at the same time is a question
for the top-level clock tree, which no run here builds.

Layout results
~~~~~~~~~~~~~~

Every row below is one run of the flow and the sign-off script, made with
the target named under the tables, on three threads and next to other work
on the machine. All three units ran on earlier RTL, and their runs on the
present RTL are in the section Layout of the present RTL below. Cells are counted after layout without filler,
decap and tap cells, next to the count from synthesis. Area and utilization
are those of ``report_design_area`` in the sign-off log, which counts the
macros. Run time and peak memory are those of ``build/syn/<unit>/pnr_time.txt``
and cover the flow, not the sign-off script.

=====================  =======  ===============  ==========  ===========  =========  ============  ======
Unit                   Size     Cells            Area (um2)  Utilization  Router     Run time,     Result
                                (synthesis,                               DRC        peak memory
                                layout)
=====================  =======  ===============  ==========  ===========  =========  ============  ======
``abd_link``           whole    4,346 / 4,738    648         44%          0          56 min,       pass
                                                                                     2.6 GB
``abd_det_release``    whole    3,475 / 5,165    2,300       43%          0          68 min,       pass
                                                                                     3.2 GB
``abd_det_release``,   whole    3,475 / 4,708    2,269       43%          0          18 min,       pass
clock tree hook                                                                      3.1 GB
``abd_regs``           whole    6,596 / 7,436    1,039       45%          0          144 min,      pass
                                                                                     6.8 GB
=====================  =======  ===============  ==========  ===========  =========  ============  ======

=====================  ==========  =========  ==========  =========
Unit                   WC setup    WC hold    BC setup    BC hold
=====================  ==========  =========  ==========  =========
``abd_link``           +731.8 ps   +40.1 ps   +937.1 ps   +26.6 ps
``abd_det_release``    +447.5 ps   +31.8 ps   +822.8 ps   +15.9 ps
same, hook             +454.0 ps   +26.9 ps   +826.0 ps   +23.1 ps
``abd_regs``           +192.1 ps   +52.2 ps   +683.3 ps   +27.0 ps
=====================  ==========  =========  ==========  =========

=====================  ===============  ===============  ==============  ==============
Unit                   WC tree          WC reference     BC tree         BC reference
                                        flop                             flop
=====================  ===============  ===============  ==============  ==============
``abd_link``           132 to 152 ps    133 to 147 ps    67 to 78 ps     67 to 72 ps
``abd_det_release``    139 to 167 ps    142 to 155 ps    76 to 98 ps     79 to 87 ps
same, hook             154 to 249 ps    230 to 244 ps    84 to 134 ps    124 to 131 ps
``abd_regs``           118 to 140 ps    124 to 135 ps    65 to 80 ps     70 to 76 ps
=====================  ===============  ===============  ==============  ==============

Targets: ``abd_link`` and ``abd_regs`` come from
``make -C syn pnr PNR_UNITS="abd_link abd_regs abd_time abd_rxcheck" PNR_CORES=3``
and ``abd_det_release`` from
``make -C syn pnr PNR_UNITS=abd_det_release PNR_CORES=3``.

The second release buffer row is a run with the clock tree hook (Clock tree
at the macros), made on the release buffer RTL before the deterministic loss
count changed it. It went to CTS with the flow's ``cts`` target on two
threads (6 minutes, 0.5 GB) and on from there with
``make -C syn pnr PNR_UNITS=abd_det_release PNR_CORES=2`` (12 minutes,
3.1 GB), and the figure is the sum. CTS added 82 delay buffers and 899 hold
buffers, and the repair after global routing 36 more, against 1,366 and 108
in the first run. The tree now spreads over 95 ps at the slow corner
instead of 28 ps, because the flops were moved after the macro, and the
fast-corner hold slack after routing rose from +15.9 ps to +23.1 ps.

The chain of ``abd_link`` and ``abd_regs`` was stopped before ``abd_time``
and ``abd_rxcheck`` were laid out, because neither could finish in the
session. ``abd_stream_rx`` was stopped in its first pass of detailed routing
(2,304 violations) in
``make -C syn pnr PNR_UNITS="abd_stream_rx abd_axi_slave_tags abd_crc32" PNR_CORES=3``,
so the tag table and the CRC engine were not laid out either.

``abd_credit`` and ``abd_det_tx`` passed in earlier runs of the same flow,
before the sign-off script printed the clock tree per corner (README,
layout table). The release buffer failed twice before the hold budget above,
once by -9.0 ps of hold at the fast corner without the 30 ps margin, and once
in CTS on the resizer's buffer limit with it.

Layout of the present RTL
~~~~~~~~~~~~~~~~~~~~~~~~~

The five units below were laid out again after their last RTL change (the
time request dropped at a link loss, the release outputs gated with
``rst_n``, the sideband break and bit time floor, the stamp tap of the
deskew and ``REMOTE_CTRL``), each on its own copy of the tree with
``make -C syn pnr PNR_UNITS=<unit>`` and three or four threads, up to two
at a time next to test runs. ``abd_deskew`` is laid out whole for the first
time, and it peaked at 12.9 GB in detailed routing. The release buffer had
the clock tree hook, because its sources include a RAM wrapper.

=====================  ===============  ==========  ===========  ==========  ==========  ==========  ==========  ============
Unit                   Cells            Area (um2)  Utilization  WC setup    WC hold     BC setup    BC hold     Run time,
                       (synthesis,                                                                               peak memory
                       layout)
=====================  ===============  ==========  ===========  ==========  ==========  ==========  ==========  ============
``abd_regs``           7,026 / 7,927    1,121       45%          +149.5 ps   +70.2 ps    +680.1 ps   +23.4 ps    17 min, 6.8 GB
``abd_det_release``    3,503 / 4,680    2,266       43%          +366.5 ps   +27.6 ps    +796.6 ps   +18.8 ps    10 min, 3.7 GB
``abd_link``           4,373 / 4,883    663         45%          +793.3 ps   +39.4 ps    +978.0 ps   +29.3 ps    9 min, 2.2 GB
``abd_deskew``         36,079 / 38,507  5,313       43%          +374.6 ps   +60.5 ps    +988.9 ps   +25.4 ps    43 min, 12.9 GB
``abd_time``           19,029 / 19,664  2,848       43%          +479.8 ps   +56.8 ps    +979.6 ps   +26.1 ps    22 min, 7.1 GB
=====================  ===============  ==========  ===========  ==========  ==========  ==========  ==========  ============

Every run routed all nets with no router DRC violation and passed
``syn/signoff.tcl``. The clock tree reached its sinks in 120 to 248 ps at the
slow corner and 67 to 150 ps at the fast one.

Runs of the reduced configurations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs below were made with two threads each, up to four at a time, next
to synthesis, gate-level and test runs. ``abd_time`` and ``abd_rxcheck`` are
whole units and are listed here because they ran in the same rounds.
``abd_time`` is the run on the final RTL. It also passed on its two earlier
versions of this day, with +535.7 ps and +691.2 ps of slow-corner setup
slack.

======================  ===========================  ===============  ==========  ===========  =========  ============  ======
Unit                    Design laid out              Cells            Area (um2)  Utilization  Router     Run time,     Result
                                                     (synthesis,                               DRC        peak memory
                                                     layout)
======================  ===========================  ===============  ==========  ===========  =========  ============  ======
``abd_replay``          ``abd_crc32``                8,639 / 9,388    1,474       42%          0          65 min,       pass
                                                                                                          4.0 GB
``abd_lane_tx``         ``abd_lane_tx_lane``         539 / 713        100         48%          0          7 min,        pass
                                                                                                          1.2 GB
``abd_lane_rx``         ``abd_lane_rx_lane``         1,039 / 1,183    170         46%          0          16 min,       pass
                                                                                                          3.2 GB
``abd_axi_master``      ``abd_axi_master_arq``       2,889 / 5,227    1,464       46%          0          40 min,       pass
                                                                                                          2.6 GB
``abd_axi_master``      ``abd_axi_master_idq``       8,899 / 8,558    1,351       41%          0          55 min,       pass
                                                                                                          3.9 GB
``abd_stream``          ``abd_stream_tx``            8,623 / 8,045    1,084       41%          0          57 min,       pass
                                                                                                          3.4 GB
``abd_time``            whole                        18,061 / 18,798  2,694       43%          0          69 min,       pass
                                                                                                          6.6 GB
``abd_rxcheck``         whole                        25,317 / 28,931  4,448       44%          0          103 min,      pass
                                                                                                          9.9 GB
``abd_axi_master``      ``abd_axi_master_awq``       7,700 / 8,648    1,652       43%          0          53 min,       pass
                                                                                                          3.5 GB
``abd_axi_slave``       ``abd_axi_slave_tag_table``  9,150 / 8,951    1,249       42%          0          51 min,       pass
                                                                                                          3.9 GB
``abd_packer``          ``abd_packer_buf``           9,616 / 13,290   1,816       18%          0          67 min,       pass
                                                                                                          7.3 GB
``abd_packer``          ``abd_packer_buf_wide``      14,401 / 19,245  2,423       17%          0          59 min,       pass
                                                                                                          10.5 GB
``abd_stream``          ``abd_stream_rx``            13,407 / 15,667  5,171       42%          0          102 min,      pass
                                                                                                          7.5 GB
``abd_axi_master``      ``abd_axi_master_arq``       2,889 / 3,439    1,334       42%          0          17 min,       pass
                        with the hook                                                                     2.5 GB
======================  ===========================  ===============  ==========  ===========  =========  ============  ======

===============================  ==========  =========  ==========  =========  ================  ================
Design                           WC setup    WC hold    BC setup    BC hold    WC tree           BC tree
===============================  ==========  =========  ==========  =========  ================  ================
``abd_crc32``                    +1,459.8    +87.0      +1,781.6    +32.7      88 to 101 ps      49 to 57 ps
``abd_lane_tx_lane``             +1,627.8    +72.2      +1,856.1    +28.3      87 to 98 ps       43 to 49 ps
``abd_lane_rx_lane``             +974.5      +42.7      +1,068.5    +27.8      111 to 127 ps     52 to 61 ps
``abd_axi_master_arq``           +1,203.2    +87.7      +1,654.9    +29.0      128 to 151 ps     72 to 111 ps
``abd_axi_master_idq``           +301.4      +72.8      +745.1      +31.4      128 to 154 ps     72 to 91 ps
``abd_stream_tx``                +988.8      +48.0      +1,074.9    +30.8      119 to 140 ps     67 to 80 ps
``abd_time``                     +607.8      +54.2      +997.3      +19.6      159 to 188 ps     91 to 110 ps
``abd_rxcheck``                  +1,229.4    +54.0      +1,636.2    +25.2      200 to 239 ps     119 to 149 ps
``abd_axi_master_awq``           +95.9       +54.5      +1,114.7    +30.9      125 to 171 ps     69 to 103 ps
``abd_axi_slave_tag_table``      +93.5       +41.7      +1,106.6    +29.6      127 to 152 ps     71 to 90 ps
``abd_packer_buf``               +414.0      +55.8      +806.7      +25.3      197 to 226 ps     115 to 138 ps
``abd_packer_buf_wide``          +366.9      +69.7      +792.3      +26.9      193 to 222 ps     112 to 134 ps
``abd_stream_rx``                +342.6      +60.2      +1,052.7    +30.0      236 to 425 ps     150 to 282 ps
``abd_axi_master_arq``, hook     +1,211.2    +51.2      +1,657.7    +29.1      128 to 395 ps     87 to 211 ps
===============================  ==========  =========  ==========  =========  ================  ================

Slacks are in ps. Each row was made with ``make -C syn pnr PNR_UNITS=<design>
PNR_CORES=2``, several designs to a chain. The ``abd_packer_buf`` run went
to global routing in 26 minutes, was stopped by the memory cap of its
process group in detailed routing, and was resumed from there for another
41 minutes (the figure is the sum, the memory that of the resumed part).
``abd_packer_buf_wide`` went the same way, with a second stop at a cap of
8 GB, and its third part ran without a cap (26 and 33 minutes, 10.5 GB).
The port wiring of these two dies makes their routing take more memory
than their cell count suggests.

The ``abd_stream_rx`` row is the run with the clock tree hook (Clock tree at
the macros), on three threads. It ran as ``make`` of the flow's ``place``
target (19 minutes, 0.7 GB) and then
``make -C syn pnr PNR_UNITS=abd_stream_rx PNR_CORES=3`` from the placement
(83 minutes, 7.5 GB in detailed routing), and the figure is the sum. A
second ``make`` started in the same folder by mistake ran the detailed
placement step once more beside the first and stopped, and both wrote the
same placement (same checksum). CTS needed one hold buffer and the repair
after global routing 113 buffers for 65 endpoints, and the fast-corner hold
slack after detailed routing is +30.0 ps, the repair margin. The earlier run without the hook failed the fast-corner
hold by 7.8 ps on a path from a ``half_slots`` input to a pin of a receive
register file (141 minutes, 7.5 GB, 18,219 cells, tree 177 to 340 ps at
the slow corner and 108 to 276 ps at the fast one).

The last row is the AR queue again with the hook, on two threads, taken to
CTS with the flow's ``cts`` target (6 minutes, 0.5 GB) and on from there
with ``make -C syn pnr PNR_UNITS=abd_axi_master_arq PNR_CORES=2``
(11 minutes, 2.5 GB). CTS added 21 delay buffers and 2 hold buffers, and
the repair after global routing found no hold violation. The run without
the hook had needed 1,811 hold buffers in CTS on the same placement (Clock
tree at the macros), which is most of the difference in cells. The tree
now spreads over 267 ps at the slow corner, because its 8 macro clock pins
lead the flops by design.

Runs that did not pass:

* The W buffer banks of the AXI master stopped in CTS in every run before
  the clock tree hook. Alone (``abd_axi_master_wbuf``), hold repair closed
  hold after four passes and 69,193 buffers, and detailed placement had not
  legalized them after 20 minutes when the run was stopped. With the unit's
  W staging registers in a wrapper (``abd_axi_master_w_buffer``, 2,891
  cells, 2,100 of them flops), detailed placement failed on the hold buffers
  both times (Clock tree at the macros, above). With the hook the wrapper
  passes CTS (3,197 hold buffers, 3.0 minutes and 0.55 GB for the step), and
  global routing then fails with congestion (GRT-0116) after its 30 extra
  iterations, with a total overflow of 175 at 10.8% average use. The 147
  congested tiles sit at two edges of the block of macros in the lower left
  corner, where the write data enters it (x = 0 to 30 um at y = 90 to
  110 um, and x = 60 to 90 um at y = 20 to 60 um). That is a question of
  macro placement or routing resources, and neither has been tried. The run took 82 minutes and 1.1 GB
  (``make -C syn pnr PNR_UNITS=abd_axi_master_w_buffer PNR_CORES=3``), of
  which global routing took 63 minutes.

Layout runs not made
~~~~~~~~~~~~~~~~~~~~

* ``abd_deskew`` (35,357 cells), which stopped in its first pass of detailed
  routing at 11 GB in an earlier round and was not started again, because
  the memory went to the whole units and parts above.
* ``abd_lane_tx_map``, ``abd_lane_rx_unmap``, ``abd_packer_out`` and
  ``abd_axi_master_r``, never started, and ``abd_packer_plan``, whose one
  run was stopped in its third pass of detailed routing (1,408 violations
  left) in an earlier round.
* The nine parts of the AXI slave's staging buffer, W buffer and reorder
  engine (``abd_axi_slave_stage_pack`` to ``abd_axi_slave_reorder_read`` in
  Reduced configurations), never started.
* The parts of the packer, the AXI master, the AXI slave, the replay unit and
  the stream unit that have no configuration (Reduced configurations, above).
