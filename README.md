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
- Flits of an 8-byte header and fifteen 16-byte slots in up to three runs
  typed by source (control, write, response, stream class). The response
  stream describes itself: each R descriptor gives the number of R data slots
  that follow it, so a run may stop anywhere and go on in the next flit.
- Packer with a one-run-a-cycle planner, weighted deficit round robin, credit
  checks, slot 14 reserved every fourth flit and taken by a waiting
  deterministic message in any flit.
- Replay from a 64-flit RAM with cumulative acks, nak with a toggling nak id
  (one replay per error), replay timer, retrain after repeated replays and a
  registered hand-over to the packer.
- AXI4 slave and master, 512-bit data, 8-bit IDs, 64 outstanding reads and 64
  writes, bursts up to 256 bytes of every size and burst type, one 64-byte
  beat a cycle in both directions, per-ID order, local SLVERR for illegal
  bursts, link loss handled as specified.
- Four stream classes of 64-byte messages with their own credits and
  128-message receive buffers, one message a cycle per class.
- Deterministic class: the sending die stamps each message and puts its
  release time (launch plus its own committed L) in the header, the receiver
  releases it in the first cycle at or after that time or flags it late. L
  can be changed in mid-traffic.
- Time unit: 64-bit time counter, numbered two-way time flits, PI servo,
  eight event timers at absolute time, a timing port.
- APB4 registers with statistics, interrupts and a remote window to the other
  die. The C header is `sw/abd_regs.h`.

The specification is `doc/interface.rst` with the pages under `doc/spec/`.
The microarchitecture is `doc/design.rst` with `doc/design/`, the test plan
`doc/verification.rst` with `doc/verification_link.rst`,
`doc/verification_det.rst` and `doc/verification_formal.rst`, and the review
table `doc/design_review.rst`.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL by unit, `abd_defines.vh`, the shipped file list `abd.f` and one file list per unit build |
| `rtl/checkers/` | bound SystemVerilog assertion checkers |
| `dv/unit/` | unit testbenches (cocotb) |
| `dv/top/`, `dv/lib/` | two-adapter testbench, channel model, reference models, top-level tests |
| `dv/coverage/` | coverage check, test plan cover points and exclusions |
| `dv/model/` | Murphi models of the replay protocol (`make model`) |
| `dv/mutants/` | planted-fault flow and its table |
| `formal/` | SymbiYosys proofs with their harnesses |
| `syn/` | ASAP7 synthesis, timing, gate-level and layout configuration |
| `doc/` | specification, design, verification and review documents |
| `sw/` | register header |

## Running

The test command is `make ci`, which runs `make lint`, `make elab`,
`make test`, `make coverage`, `make formal` and `make mutants`. `.ci/run`
installs the Python packages of `dv/requirements.txt` and calls it. On a
fresh clone it took 29 minutes on 8 cores shared with other builds, about 20
of them in `make test`.
Verilator 5.052, slang, Yosys, SymbiYosys with Yices and Python 3.11 must be
on the path.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build and every unit build |
| `make elab` | Yosys reads the whole design and fails on a latch, loop or driver fault |
| `make test` | every unit and top-level test on fixed seeds, assertions on, random initial state, built with coverage counters |
| `make coverage` | merges the coverage data that `make test` leaves in `build/coverage` (running it first when missing), reports lines and branches per RTL file, fails below 90% or on a test plan cover point never hit |
| `make formal` | the SymbiYosys proofs of `formal/`, failing on any failed, undecided or timed-out proof |
| `make mutants` | each planted fault of `dv/mutants/mutants.rst` against its test, on a copy |
| `make model` | the Murphi models (needs the `rumur` package), outside CI |
| `make synth`, `make -C syn synth-unit UNIT=<module>` | ASAP7 synthesis and slow-corner timing of the adapter or of one unit, outside CI |
| `make gatesim`, `make pnr` | gate-level checks and layout, outside CI |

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
| Payload efficiency, mixed traffic both ways (AXI of random sizes, four stream classes, deterministic at full rate) | 88% | 83.8% and 83.7% | `dv/top/test_top_lanes.py::test_lanes_efficiency[mixed]` (expected failure) |
| Payload efficiency, 256-byte AXI reads and writes alone both ways | 88% | 77.5% and 80.4% | `test_lanes_efficiency[axi_256]` (expected failure) |
| Read bandwidth at the host port, 540 ns unloaded round trip, 64 reads outstanding | 21.3 GB/s | 21.33 GB/s (64.0 bytes a cycle) | `dv/top/test_top_rate.py::test_top_read_bandwidth` |
| Write bandwidth at the host port, 540 ns unloaded round trip | 21.3 GB/s | 21.30 GB/s (63.9 bytes a cycle), just under | `test_top_write_bandwidth` (expected failure) |
| One stream class alone through the link | 1 message a cycle | 1.000 message a cycle, each class | `test_top_stream_rate` |
| Four stream classes saturated both ways | none lost or reordered | 3,000 a class each way in order, 0.456 a class a cycle | `test_top_stream_all` |
| Deterministic latency, shared clock, L = 96, 10,000 messages each way, full random load, maximum skew, one CRC error per 1,000 words spaced apart | zero variation | 96 cycles for every message, none late, each error one replay | `dv/top/test_top_det.py::test_top_det_load_16` |
| The same at 8 lanes after lane failures, 1,000 messages each way | zero variation | 96 cycles for every message | `test_top_det_load_8` |
| The same with clocks 100 ppm apart, 3,000 messages each way | within one cycle of L | every release within one cycle of the model's cycle, none late | `test_top_det_load_ppm` |
| L committed in mid-traffic (32 to 255, back to back, 100 ppm) | none early, none falsely late | every message on its own L, port reopens on the cycle the release floor allows | `test_top_det_commit` |
| Time lock after link up, clocks 100 ppm apart | 20,000 cycles | 1,305 cycles | `test_top_time_hold` |
| Offset between the dies' time after lock, 100 ppm, 100,000 cycles, CRC errors, six damaged time flits | within one cycle (3 ns) | -0.96 to +1.50 ns | `test_top_time_hold` |
| Timers across a step and a set of the master's time | each fires once as specified | every pulse on its predicted cycle, messages in flight stay at 96 cycles | `test_top_time_step_events` |
| Replay restart, nak in to replayed beat at the PHY | 6 cycles | 5 to 6 at 16 lanes (7 with a marker word in the window), 5 to 8 at 8 lanes | `dv/unit/replay/test_replay.py` (`nak_offsets_16`, `restart_budget_8`) |
| Nak out, bad CRC to nak at the lane | 6 cycles | 4 to 6 at 16 lanes, 5 to 8 at 8 lanes | `test_replay.py` (`nak_offsets_16`, `nak_offsets_8`) |
| Deterministic message wait in the packer, full load | 8 cycles (16 lanes), 4 (8 lanes) | 7 and 3 cycles | `dv/unit/packer/test_packer.py` (`slot14_reserved_and_taken`, `eight_lanes`) |
| AXI master side, cycles per 256-byte write and read | 4 | 4.00 and 4.03 | `dv/unit/axi_master/test_axi_master.py` (`throughput`) |
| AXI slave side, cycles per 256-byte read and write | 4 | 4.00 and 4.00 | `dv/unit/axi_slave/test_axi_slave.py` (`read_bandwidth`, `write_bandwidth`) |
| RTL coverage, unit and top-level tests | 90% of lines and of branches | 97.9% of lines, 97.2% of branches, 49 of 49 test plan cover points, 35 of 38 SVA cover properties | `make coverage` |
| Formal proofs | no failure, no undecided proof | 5 of 5 pass: credit, tags and sideband by induction, replay with rxcheck (16 cycles) and release buffer (12 cycles) bounded | `make formal` |
| Planted faults caught | 30, at most 2 waived | 29 killed, 1 waived (M34, equivalent by reasoning) | `make mutants` |
| Replay protocol models | no error | no error, 2.8 million states | `make model` |

Unit synthesis, ASAP7 slow corner (WC), 3.0 ns, before placement, data pins
only, measured with `make -C syn synth-unit UNIT=<module>`:

| Unit | Cells | Flops | RAM macros | Worst setup slack |
|---|---|---|---|---|
| `abd_lane_tx` | 63,874 | 2,409 | none | +894 ps |
| `abd_deskew` | 35,357 | 5,735 | none | +936 ps |
| `abd_lane_rx` | 57,799 | 4,018 | none | +1,032 ps |
| `abd_link` | 4,028 | 643 | none | +1,485 ps |
| `abd_credit` | 2,198 | 169 | none | +1,342 ps |
| `abd_packer` | 137,821 (170,190 before the rework) | 18,524 | none | -621 ps (3.57 ns) |
| `abd_replay` | 58,675 | not reported | 64 x 2,048 bits | +418 ps |
| `abd_rxcheck` | 25,317 | 4,417 | none | +1,499 ps |
| `abd_axi_master` | 335,519 | 31,992 | 32 fakeram7_128x64, 2 fakeregfile_64x64 | +571 ps |
| `abd_axi_slave` | not finished | | | |
| `abd_stream` | 84,830 (131,289 before) | 6,208 | 64 | +1,027 ps |
| `abd_det_tx` | 5,146 | not reported | none | +655 ps |
| `abd_det_release` | 3,475 | not reported | 1 | +560 ps |
| `abd_time` | 18,000 | 2,808 | none | +761 ps |
| `abd_regs` | 6,085 | 939 | none | +554 ps |

The figures of `abd_axi_master` were taken two small RTL changes before the
shipped version, and those of the lane, link, credit and time units on RTL
that has not changed since. `doc/design/synthesis.rst` gives the macro shapes
and worst paths.

## Known issues

Each line is a failing test, a missed target, a feature not yet built or a
weakness found by reasoning, with its reason.

- Payload efficiency is 83.8% with mixed traffic and 77.5% to 80.4% with
  256-byte AXI bursts alone, against 88%, after two attempts (the first
  packer and this one). Under saturated traffic the packer sends sequenced
  flits in only about 92.5% of flit times and leaves about 6,000 slots a
  direction idle in 20,000 cycles. `test_lanes_efficiency` is kept as an
  expected failure.
- Write bandwidth at the host port is 21.30 GB/s (63.9 bytes a cycle), just
  under the 21.3 GB/s target. `test_top_write_bandwidth` is kept as an
  expected failure; the lost cycles have not been traced.
- The packer misses 333 MHz after three attempts. The best figure of the
  shipped planner is 3.57 ns (slack -621 ps) at the slow corner before
  placement. The path runs from the deterministic-message flag of a flit
  register through the choice of the flit that takes a waiting message, the
  room of the flit being built and the run length into `flit_use_reg`. A
  version without the late slot 14 choice met 3.0 ns (2.83 ns) but let a
  message wait longer at 8 lanes. The later-run rule that keeps a repaying
  source within its share adds a deficit compare to this path and has not
  been synthesized.
- `make synth` has not produced a netlist of the whole adapter. It builds
  every unit and joins them, and the AXI slave side (about 230,000 cells
  before its rework) and the AXI master side did not finish ABC mapping in
  the time available. So there is no whole-adapter timing, the gate-level
  AXI test ran with the credit unit alone as a netlist and the reset check
  with 12 of 15 units as netlists, and `make pnr` has not been run.
- The AXI master side is large, about 335,000 cells, most of them in the
  response stream. The slave side's RRESP RAM uses 16 `fakeregfile_128x64`
  at a quarter of their width and its W banks use 4 of the 64 rows of 8
  `fakeram7_64x256`.
- The replay restart misses 6 cycles at 8 lanes (5 to 8 cycles), because the
  lane starts a flit only every fourth cycle, and takes 7 cycles at 16 lanes
  when a marker word falls in the window. `restart_budget_8` is kept as an
  expected failure.
- Zero latency variation under one CRC error per 500 flits holds for errors
  spaced apart. With errors at fully random words two can fall within one
  replay, which L = 96 does not cover, and a few messages are released late
  and flagged (`test_top_det_load_clustered`). The 100 ppm load test sends
  3,000 messages each way, not 10,000.
- A register request resent just before the far die enters SBINIT can reach
  it after its session reopens and run a second time on its emptied store.
  The requester has already answered it with an error (outcome unknown), so
  this matters only for registers with a side effect on access. Stated in the
  link specification, no fix.
- The training channel of the ltsm still sends a training reply that was
  waiting for the line when its store was emptied. The register window drops
  such a reply; the training channel was not changed.
- A far side that breaks the descriptor-then-data order of the response
  stream can deadlock the slave side against its 16-entry expect queue; the
  follow count is not checked there.
- A link loss between a descriptor and its data is tested in the unit tests
  of both AXI sides only; no top-level test places the failure there.
- The replay and release-buffer proofs are bounded (16 and 12 cycles) and do
  not reach a sequence-number wrap or a message's full wait.
- Three SVA cover properties are never hit and `make coverage` only reports
  them: the slave side's response staging above 200 slots (it now drains
  eight slots a cycle), a retrain asked for by the replay limit, and, in the
  rxcheck unit test, a nak sent while one is outstanding.
- Lane repair stays within 2,000 cycles only with a sideband bit time of 6 or
  less and no lost sideband message; one lost message adds about 1,320 cycles.
- The two dies can enter ACTIVE up to one sideband resend period apart when an
  aligned reply is lost; flits sent in that window are recovered by replay.
- A retrain requested through CTRL outside ACTIVE is dropped.
- A time flit waits behind a replay, and a time flit not yet started is lost
  when the link stops, so that exchange is skipped.
- Reed-Solomon FEC, bonding, low-power states, link encryption and a fifth
  stream class are later work.
