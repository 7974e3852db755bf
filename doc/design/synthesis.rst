Synthesis and layout
====================

The adapter is built for ASAP7 with the stock OpenROAD flow (ORFS). One
configuration (``syn/config.mk``) and one constraint file (``syn/abd.sdc``)
serve every run. ``make synth`` synthesizes the whole adapter (``abd_top``)
and times the netlist at the slow corner. ``make pnr`` takes each unit
through placement and routing on its own, because the whole adapter is far
past the 40,000 cells that route in reasonable time, and then runs the
sign-off checks on the result.

The flow reads the shipped file list (``rtl/abd.f``) with the slang front end
and defines ``ABD_ASAP7``. Nothing else sets that define, so simulation, lint
and ``make elab`` always see the behavioural RAM models.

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

The design instantiates these shapes:

==================================  =====  =======  =================  ======  ==============
Instance                            Count  Shape    Macro              Tiling  Unused
==================================  =====  =======  =================  ======  ==============
``u_replay.u_ram``                  1      64x1984  fakeram7_64x256    1x8     64 bits
``u_axi_slave.u_reorder`` banks     8      128x128  fakeram7_128x64    1x2     none
``u_axi_slave.u_reorder.u_resp``    1      2048x16  fakeram7_2048x39   1x1     23 of 39 bits
``u_axi_slave.u_wbuf.u_ram``        1      8x1024   fakeram7_64x256    1x4     56 of 64 rows
``u_axi_master.u_r.u_partial``      1      64x128   fakeregfile_64x64  1x2     none
``u_axi_master.u_wbuf`` banks       16     20x128   fakeregfile_64x64  1x2     44 of 64 rows
``u_axi_slave.u_stage`` banks       16     20x128   fakeregfile_64x64  1x2     44 of 64 rows
stream receive banks                8      16x512   fakeregfile_64x64  1x8     48 of 64 rows
``u_det_release.u_ram``             1      32x161   fakeram7_64x256    1x1     32 rows, 95 bits
==================================  =====  =======  =================  ======  ==============

That is 30 fakeram and 130 fakeregfile macros per adapter. Four shapes fit
badly. The W store-and-forward buffer is 8 rows of 1,024 bits and uses one
eighth of its four macros. The 32 slot banks of 20 rows use under a third of
their register files, and the eight stream receive banks of 16 rows use a
quarter. The release buffer fills under a third of its macro. The slot banks
are 2,560 bits each, below the limit, and could be flops instead, but as flops
they would add about 82,000 flip-flops and their read multiplexers to the
adapter. If the stream port rate allows it, a stream bank folded to 64 rows of
128 bits would fill two register files instead of eight.

The platform ships a Verilog view of the fakeregfile macros that has a single
address port, so it cannot stand in for them in a netlist simulation.
``syn/models/fakeram_models.v`` holds our own models of every macro in the
table. Their outputs hold on write and idle cycles, as the wrappers expect.

Constraints
-----------

ASAP7 works in picoseconds. Every port is budgeted against a neighbouring
flop on the same clock tree, so the port delays contain the expected
insertion delay of that tree, 600 ps at the slow corner and 350 ps at the
fast one. Setup and input hold are worst at the slow corner and output hold
at the fast one, so each delay uses the latency of its own worst corner. As
an example, an input gets its data at 1,500 ps at the latest and the
capturing flop sees its clock edge at about 3,600 ps, which leaves 2,100 ps
less setup and uncertainty for our logic. Before CTS the clock is ideal with
no latency, so the flow sees input paths 600 ps tighter and output paths
600 ps looser than they are. The flow rewrites the SDC through OpenSTA,
which drops ``-network_latency_included``, so that option cannot be used to
correct it.

=======================  ============  ==============================================
Item                     Value         Meaning
=======================  ============  ==============================================
``clk`` period           3,000 ps      333 MHz adapter clock
clock uncertainty        50 ps setup,
                         20 ps hold
input delay, maximum     1,500 ps      insertion delay plus 30% of the cycle
input delay, minimum     640 ps        insertion delay plus a 40 ps clock-to-output
output delay, maximum    300 ps        30% of the cycle less the insertion delay
output delay, minimum    -370 ps       a 20 ps hold requirement at the far flop
input drive              ``BUFx2``
output load              4 fF
=======================  ============  ==============================================

The two latencies are estimates. After CTS the flops and macros of the replay
unit sit between 280 and 480 ps from the clock port at the slow corner, so 600
ps is high. It makes input setup pessimistic and output setup and input hold
optimistic by up to about 120 ps, and it should come down once more units have
been through CTS. There is one timing exception. ``sb_rx`` is asynchronous to
``clk`` and goes straight into the synchronizer wrapper, so it is declared a
false path.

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

Keep ``TMPDIR`` short and ``TERM`` set, because ABC can hang on a long temporary
path.

Running
-------

=========================================  ==========================================================
Command                                    Result
=========================================  ==========================================================
``make synth``                             netlist and cell count in ``build/syn/abd_top``, then
                                           ``sta_wc.log`` and ``violators.rpt`` from OpenSTA
``make -C syn sta UNIT=abd_replay``        the same timing report for a unit already synthesized
``make pnr``                               layout of every unit in ``PNR_UNITS``, then the sign-off
``make -C syn pnr PNR_UNITS=abd_replay``   one unit
=========================================  ==========================================================

The pre-layout report times the netlist as synthesized, with no buffer trees.
A net with thousands of sinks then looks far slower than it will be once
placement buffers it, ``rst_n`` above all, so that report leaves ``rst_n``
untimed and should be read for logic depth rather than for the last 100 ps.
It gives every clock sink the 600 ps latency that the port budgets assume,
so port paths are timed as they will be after CTS.

The sign-off script (``syn/signoff.tcl``) runs on the final database of each
unit. It fails the unit if any signal net is unrouted, if the router reports
any DRC violation, or if setup or hold slack is negative at either corner.

Results
-------

All runs so far used a snapshot of the RTL taken while the units were still
being written, so the figures show where the design stands rather than what
it will ship with.

=================================  ==============================================================
Run                                Result
=================================  ==============================================================
RAM mapping against behaviour      ten shapes (the eight above, plus 600x200 single-port and
                                   200x100 1R1W for deep tilings) simulated in Icarus with
                                   random traffic, no mismatch
``abd_top`` synthesis              coarse synthesis finished (25 minutes, 9 GB), 843,790 gates
                                   went into ABC, and ABC had not finished mapping after
                                   45 minutes of CPU, so there is no cell count or timing yet
``abd_replay`` synthesis           39,365 cells, 17,948 um2 of which 12,100 um2 are the eight
                                   macros
``abd_replay`` pre-layout timing   worst setup slack +56.6 ps at the slow corner, at
                                   ``rp_flit_ready``
``abd_replay`` layout              placed, and after CTS 47,517 instances with setup +0.6 ps and
                                   hold 0.0 ps (worst over both corners), CTS rerun on the same
                                   placement after the output hold budget was corrected, routing
                                   not finished
``make pnr`` and sign-off          not run end to end, because no unit has finished routing
=================================  ==============================================================

The replay run shows the one path in that unit that will need work. The
output ``rp_flit_ready`` depends through a chain of compares and subtracts
on the ack inputs ``rx_ack_seq``, ``rx_nak`` and ``rx_nak_id``. It is
``ack_delta``, ``ack_move``, ``rd_passed``, ``rd_base``, ``replaying`` and
``flit_ready`` in ``abd_replay.v``, about 1,150 ps of logic between an input
and an output. That is the whole port-to-port budget, so with a register
on the ack inputs or on ``rp_flit_ready`` the path would have a cycle to
itself.
