# Abha-D2D

Abha-D2D is a die-to-die adapter for a 16-lane short-reach link with two
spare lanes. Two instances face each other and carry AXI4 in both directions,
four credited stream classes and a deterministic-latency class in 256-byte
flits, each half protected by a CRC-32, with go-back-N replay. A sideband bit
in each direction trains the lanes, repairs failed lanes onto the spares and
carries remote register access. The adapter runs on one 333 MHz clock per die
and is written in Verilog-2005 for the ASAP7 reference flow.

```
  AXI slave   AXI master   streams   det     APB    timing
     |            |           |       |       |       |
 +---v----+  +----v----+ +----v---+ +-v---+ +-v--+ +--v---+
 |axi_slv |  |axi_mst  | | stream | | det | |regs| | time |
 +---+----+  +----+----+ +----+---+ +-+---+ +----+ +--+---+
     |  AW AR W    | B R      |       | slot 14       | time flits
 +---v-------------v----------v-------v---------------v--+    +--------+
 |                        packer                         |<---| credit |
 +---------------------------+---------------------------+    +--------+
                             | flits
 +---------------------------v---------+         +---------+
 |   replay (64-flit RAM, CRC, ack/nak)|<--ack---| rxcheck |--> slot bus
 +---------------------------+---------+         +----^----+
                             | beats                  | beats
 +---------------------------v---------+   +----------+----------+
 |  lane_tx (map, PRBS31, markers)     |   | deskew, lane_rx     |
 +---------------------------+---------+   +----------^----------+
                             |                        |
                     phy_tx_data (18x64)      phy_rx_data (18x64)
        link: ltsm and sideband (training, repair, degrade, remote access)
```

## Features

- 18 lanes of 64 bits a cycle, any 16 good lanes (or 8 after degrade) mapped
  in order, lane reversal, PRBS31 additive scrambling per lane and alignment
  markers. A lane is dropped only after several bad markers in a row.
- Per-lane deskew of up to two words, lane test with per-lane error counts.
- Training over the sideband (64-bit messages with CRC-8 and a request tag
  whose resends never run twice), repair onto the spares and degrade to 8
  lanes without resetting the flit layer.
- Flits of 8-byte header and fifteen 16-byte slots in up to three typed runs,
  weighted arbitration, credit returns in every sequenced flit.
- Replay from a 64-flit RAM with cumulative acks, nak with a toggling nak id
  (one replay per error), replay timer and retrain after repeated replays.
- AXI4 slave and master, 512-bit data, 8-bit IDs, 64 outstanding reads and 64
  writes, bursts up to 256 bytes of every size and burst type, per-ID order,
  local SLVERR for illegal bursts, link loss handled as specified.
- Four stream classes of 64-byte messages with their own credits.
- Deterministic class: launch stamp, release at launch time plus L, late flag.
- Time unit: 64-bit time counter, numbered two-way time flits, PI servo,
  eight event timers at absolute time, a timing port.
- APB4 registers with statistics, interrupts and a remote window to the other
  die. The C header is `sw/abd_regs.h`.

The specification is `doc/interface.rst` with the pages under `doc/spec/`.
The microarchitecture is `doc/design.rst` with `doc/design/`, the test plan
`doc/verification.rst` and `doc/verification_link.rst`, and the review table
`doc/design_review.rst`.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL by unit, `abd_defines.vh`, the shipped file list `abd.f` and one file list per unit build |
| `rtl/checkers/` | bound SystemVerilog assertion checkers |
| `dv/unit/` | unit testbenches (cocotb) |
| `dv/top/`, `dv/lib/` | two-adapter testbench, channel model, reference model, top-level tests |
| `dv/model/` | Murphi models of the replay protocol (`make model`) |
| `dv/mutants/` | planted-fault flow and its table |
| `syn/` | ASAP7 synthesis and layout configuration |
| `doc/` | specification, design, verification and review documents |
| `sw/` | register header |

## Running

The test command is `make ci`, which runs `make lint`, `make elab` and
`make test`, then the mutants of the units that have joined (`make mutants`).
`.ci/run` installs the Python packages of `dv/requirements.txt` and calls it.
Verilator 5.052, slang, Yosys and Python 3.11 must be on the path.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build and every unit build |
| `make elab` | Yosys reads the whole design and fails on a latch, loop or driver fault |
| `make test` | every unit and top-level test on fixed seeds, assertions on, random initial state, built with coverage counters |
| `make coverage` | merges the coverage data that `make test` leaves in `build/coverage` (running it first when missing), reports lines and branches per RTL file, fails below 90% or on a test plan cover point never hit |
| `make mutants` | each planted fault of `dv/mutants/mutants.rst` against its test, on a copy |
| `make model` | the Murphi models (needs the `rumur` package), outside CI |
| `make synth`, `make pnr` | ASAP7 synthesis and layout, outside CI |

## Measured results

Every figure below comes from `make test` (the test that measured it is named)
unless the row says otherwise. Top-level figures are two adapters back to back
through the channel model with 8 cycles of latency each way.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Training, reset to both dies ACTIVE | none | 3,429 cycles | `dv/top/test_top_lanes.py::test_lanes_train` |
| Lane repair, failure detected to traffic resumed | 2,000 cycles | 1,232 to 1,496 cycles | `test_lanes_repair`, `test_lanes_degrade` |
| Training with one sideband message lost or corrupted | completes | 4,248 to 4,962 cycles | `test_lanes_sideband` |
| Isolated marker bit errors (64 each way) | no lane lost | 0 replays, 0 retrains, maps kept | `test_lanes_marker_errors` |
| Replays for single damaged flits | one each | 9 replays for 9 damaged flits | `dv/top/test_top_errors.py::test_top_crc_single` |
| Read bandwidth, 540 ns unloaded round trip, 64 reads outstanding | 21.3 GB/s | 12.7 GB/s (38 bytes a cycle) | `dv/top/test_top_axi_errors.py::test_top_axi_bandwidth` |
| Payload efficiency, mixed traffic both ways (AXI of random sizes, four stream classes, deterministic at full rate) | 88% | 77.0% and 77.4% | `dv/top/test_top_lanes.py::test_lanes_efficiency[mixed]` (expected failure) |
| Payload efficiency, 256-byte AXI reads and writes alone both ways | 88% | 45.0% and 46.0% | `test_lanes_efficiency[axi_256]` (expected failure) |
| Read bandwidth at the host port, 540 ns unloaded round trip, 64 reads outstanding | 21.3 GB/s | 12.6 GB/s (37.8 bytes a cycle) | `dv/top/test_top_rate.py::test_top_read_bandwidth` (expected failure) |
| Write bandwidth at the host port, 540 ns unloaded round trip | 21.3 GB/s | 21.36 GB/s (64.1 bytes a cycle) after the packer rework, 14.8 GB/s before | `test_top_write_bandwidth` (passes, mark still set) |
| One stream class alone through the link | 1 message a cycle | 1.000 message a cycle after the packer rework, 0.636 before | `test_top_stream_rate` (passes, mark still set) |
| Four stream classes saturated both ways | none lost or reordered | 3,000 a class each way in order, 0.442 a class a cycle | `test_top_stream_all` |
| Receive latency, PHY to rxcheck input, 16 lanes | 4 cycles | 3 cycles | `dv/unit/lane/test_lane.py` |
| Nak out, bad CRC to nak at the lane | 6 cycles | 4 to 5 cycles | `dv/unit/replay/test_replay.py` (`budgets`) |
| Replay restart, nak in to replayed beat at the PHY | 6 cycles | 6 to 7 cycles | `dv/unit/replay/test_replay.py` (`budgets`) |
| Deterministic message, port to packer hand-over, 16 lanes | a few cycles | 3 idle, 5 at full load | `dv/unit/packer/test_packer.py` (`latency`) |
| Deterministic latency, L = 96, shared clock, 10,000 messages each way, no other traffic | zero variation | 96 cycles for every message, none late | `dv/top/test_top_classes.py::test_top_deterministic` |
| Time lock after link up, clocks 100 ppm apart | 20,000 cycles | about 1,306 cycles | `dv/top/test_top_classes.py::test_top_time_sync` |
| Offset between the dies' time after lock, 100 ppm, 20,000 cycles | within 3 ns | -0.76 to +1.50 ns | `dv/top/test_top_classes.py::test_top_time_sync` |
| Stream classes, four both ways with AXI traffic | none lost or reordered | 2,000 messages each way in order, about 1.5 a cycle | `dv/top/test_top_classes.py::test_top_streams` |
| AXI master side, cycles per 256-byte write and read | 8 | 5.2 and 6.1 | `dv/unit/axi_master/test_axi_master.py` |
| AXI slave side, cycles per 256-byte read | 8 | 6.5 | `dv/unit/axi_slave/test_axi_slave.py` |
| Stream class rate at the port | 1 message a cycle | 1 message a cycle | `dv/unit/stream/test_stream.py` |
| RTL coverage, unit and top-level tests | 90% of lines and of branches | 98.5% of lines, 96.9% of branches | `make coverage` (before the corner-case tests joined) |
| Planted faults caught | 30 of 30, at most 2 waived | 28 killed, 2 waived (M04 proved equivalent with eqy, M34 unobservable) | `make mutants` |
| Replay protocol models | no error | no error, 2.8 million states | `make model` |
| Replay unit, slow corner after clock tree, 3.0 ns | no negative slack | +0.6 ps setup, +0.002 ps hold | `make -C syn pnr` on the replay unit, routing not finished |

## Known issues

Each line is a failing test, a missed target, a feature not yet built or a
weakness found by reasoning, with its reason.

- Payload efficiency is 77% with mixed traffic and 45% to 46% with 256-byte
  AXI bursts alone against the 88% target, and read and write bandwidth are
  12.6 and 14.8 GB/s against 21.3 GB/s. The packer plans at most three runs a
  flit and the response stream alternates R descriptors and R data, so AXI
  flits leave with about 7.4 of their 15 slots. `test_lanes_efficiency`,
  `test_top_read_bandwidth` and `test_top_write_bandwidth` are kept as
  expected failures.
- The packer misses 333 MHz after two attempts. The best figure is a worst
  path of 4.57 ns (slack -1,605 ps) at the slow corner after initial
  placement, measured on the packer alone with Yosys, ABC and OpenROAD (the
  first version had 7.21 ns). The path runs from the arbitration weights
  through the candidate order into the first-run register, and the second
  stage of the planner is about 1.2 ns over as well. The packer is also large,
  about 170,000 cells.
- The replay unit's `rp_flit_ready` is combinational from the ack inputs and
  the lane ready, about 1,150 ps of logic; it closed after placement only by
  resizing.
- The whole adapter has not been synthesized to a netlist: the ORFS synthesis
  of `abd_top` (about 844,000 gates before mapping) had not finished, so
  `make synth` has no cell count or timing yet and `make pnr` has not routed
  any unit to the end. The gate-level test of the netlist has not run.
- The replay restart is 6 to 7 cycles at the PHY against a 6-cycle budget.
- At 8 lanes a deterministic message can wait up to 8 cycles in the packer,
  against 4 cycles in the 8-lane budget.
- With the packer rework, `test_top_read_bandwidth` and both
  `test_lanes_efficiency` cases stop early on the bound checker assertion
  `a_pick_oldest` of the slave-side tags, so their figures are from the tree
  before the rework.
- The deterministic target has been measured at the top level only without
  other traffic: zero variation over 10,000 events while the other classes
  run at full random load with maximum skew and one CRC error per 500 flits
  has not been run, nor the deterministic class with clocks 100 ppm apart at
  the top level. Event timers, changes of L and link loss during stream or
  deterministic traffic have unit tests only.
- Lane repair stays within 2,000 cycles only with a sideband bit time of 6 or
  less and no lost sideband message; one lost message adds about 1,320 cycles.
- The two dies can enter ACTIVE up to one sideband resend period apart when an
  aligned reply is lost; flits sent in that window are recovered by replay.
- A retrain requested through CTRL outside ACTIVE is dropped.
- A time flit held by the packer across a link loss goes out after retraining
  with its old departure stamp; its numbers do not match, so that exchange is
  skipped.
- Commits of L on the two dies at different instants can flag a message late
  that the receiver delivers on time; software should stop the class around a
  commit.
- `make formal` is not built yet.
- Reed-Solomon FEC, bonding, low-power states, link encryption and a fifth
  stream class are later work.
