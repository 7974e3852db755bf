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
- Training over the sideband (64-bit messages with CRC-8, request tags and
  stored replies, so a resend is answered without running again), remote
  register access, repair onto the spares and degrade to 8 lanes without
  resetting the flit layer.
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
fresh clone it took 37 minutes on 8 cores shared with a synthesis run, 30 of
them in `make test` (117 passed, 4 expected failures).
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
| Deterministic latency, shared clock, L = 96, 10,000 messages each way, full random load, skew of 0 to 2 words, one CRC error per 500 flits at a random word of each 1,000-word block | zero variation | 96 cycles for every message, none late, each error one replay | `dv/top/test_top_det.py::test_top_det_load_16` |
| The same at 8 lanes in both directions after lane failures, 4,500 messages each way | zero variation | 96 cycles for every message | `test_top_det_load_8` |
| The same with clocks 100 ppm apart, 10,000 messages each way | within one cycle of L | L - 1 to L + 1 receiver cycles, every release within one cycle of the model's cycle, none late | `test_top_det_load_ppm` |
| The same errors at fully random words | none early, late ones flagged | L = 96: 6 late each way by 3 to 13 cycles, each flagged and counted; L = 128: none late | `test_top_det_load_clustered`, `test_top_det_load_clustered_l128` |
| Two errors inside one replay window, each way | none early, late ones flagged, on time again after the replays | 2 to 5 late per round, all flagged, every later message on its cycle | `test_top_det_double_error` |
| L committed in mid-traffic (32 to 255, back to back, 100 ppm) | none early, none falsely late | every message on its own L, port reopens on the cycle the release floor allows | `test_top_det_commit` |
| Time lock after link up, clocks 100 ppm apart | 20,000 cycles | 1,305 cycles | `test_top_time_hold` |
| Offset between the dies' time after lock, 100 ppm, 100,000 cycles, CRC errors, six damaged time flits | within one cycle (3 ns) | -0.96 to +1.50 ns | `test_top_time_hold` |
| Time lock and offset under full load with CRC errors and a lane repair, 100 ppm, either die as master | 20,000 cycles, within one cycle | lock 1,307 cycles after link up, offset -0.77 to +1.47 ns | `test_top_time_load` |
| Timers across a step and a set of the master's time | each fires once as specified | every pulse on its predicted cycle, messages in flight stay at 96 cycles | `test_top_time_step_events` |
| Lane repair, degrade, replay-limit retrain, software retrain and die reset between an AXI request and its data, both directions | nothing lost, duplicated or reordered, responses as specified | 14 of 14 cases pass | `dv/top/test_top_link_window.py` |
| Reset of one die under every class, access right after | as specified | both dies pass | `dv/top/test_top_reset_classes.py` |
| Register window after seven give-ups on a cut sideband | reopens without SBINIT | a flush reopens it, every access answered once | `test_top_det.py::test_top_remote_registers_giveup` |
| Replay restart, nak in to replayed beat at the PHY | 6 cycles | 5 to 6 at 16 lanes (7 with a marker word in the window), 5 to 8 at 8 lanes | `dv/unit/replay/test_replay.py` (`nak_offsets_16`, `restart_budget_8`) |
| Nak out, bad CRC to nak at the lane | 6 cycles | 4 to 6 at 16 lanes, 5 to 8 at 8 lanes | `test_replay.py` (`nak_offsets_16`, `nak_offsets_8`) |
| Deterministic message wait in the packer, full load | 8 cycles (16 lanes), 4 (8 lanes) | 7 and 3 cycles | `dv/unit/packer/test_packer.py` (`slot14_reserved_and_taken`, `eight_lanes`) |
| AXI master side, cycles per 256-byte write and read | 4 | 4.00 and 4.03 | `dv/unit/axi_master/test_axi_master.py` (`throughput`) |
| AXI slave side, cycles per 256-byte read and write | 4 | 4.00 and 4.00 | `dv/unit/axi_slave/test_axi_slave.py` (`read_bandwidth`, `write_bandwidth`) |
| RTL coverage, unit and top-level tests | 90% of lines and of branches | 98.0% of lines, 96.9% of branches, 49 of 49 test plan cover points, 39 of 44 SVA cover properties | `make coverage` |
| Formal proofs | no failure, no undecided proof | 5 of 5 pass: credit, tags and the sideband register window by induction, replay with rxcheck (16 cycles) and release buffer (12 cycles) bounded | `make formal` |
| Planted faults caught | 30, at most 2 waived | 29 killed, 1 waived (M34, equivalent by reasoning) | `make mutants` |
| Replay protocol models | no error | no error, 2.8 million states | `make model` |

Synthesis, ASAP7 slow corner (WC), 3.0 ns clock, before placement, data pins
only. `make synth` synthesizes each unit on its own with
`make -C syn synth-unit UNIT=<module>` (the packer and both AXI sides keep
their larger submodules), synthesizes `abd_top` with the units as black boxes,
joins the sixteen netlists and times the whole adapter as one design. Every
figure below comes from one `make synth` run on the shipped RTL. The macros
are fakeram7 (`ram`) and fakeregfile (`regfile`) shapes.

| Unit | Cells | Flops | RAM macros | Worst setup slack | Worst path |
|---|---|---|---|---|---|
| `abd_lane_tx` | 63,874 | 2,409 | none | +894 ps | `ls_tx_mode[0]` to `lt_beat_ready` |
| `abd_deskew` | 35,357 | 5,735 | none | +936 ps | `ls_rx_map[14]` to `dk_lane_failed[14]` |
| `abd_lane_rx` | 58,272 | 4,018 | none | +1,072 ps | `ls_rx_map[5]` to `sel_reg[35]` |
| `abd_link` | 4,151 | 653 | none | +1,510 ps | `dk_lane_failed[1]` to the ltsm request |
| `abd_credit` | 2,284 | 169 | none | +1,317 ps | `pk_cr_use_valid` to `cr_avail[58]` |
| `abd_packer` | 147,298 (170,190 before its rework) | 18,675 | none | +88 ps | `ls_active` to `pk_rsp_take[3]` |
| `abd_replay` | 58,675 | 7,600 | 8 ram 64x256 | +418 ps | `rx_ack_seq[0]` to `rp_beat_data` |
| `abd_rxcheck` | 25,317 | 4,417 | none | +1,499 ps | `lr_beat_data[401]` to the CRC register |
| `abd_axi_master` | 271,916 (335,519 before) | 32,487 | 32 ram 128x64, 2 regfile 64x64 | +728 ps | `ls_flush` to `am_rcv_free[0]` |
| `abd_axi_slave` | 240,283 (241,049 before) | 23,230 | 20 regfile 128x64, 48 regfile 64x64 | +244 ps | `s_axi_awlen[3]` to `s_axi_awready` |
| `abd_stream` | 84,830 (131,289 before its rework) | 6,208 | 64 regfile 64x64 | +1,027 ps | `m_stream_ready[2]` to `st_rcv_free[8]` |
| `abd_det_tx` | 5,146 | 988 | none | +655 ps | `tm_mono[0]` to `s_det_ready` |
| `abd_det_release` | 3,475 | 908 | 1 ram 64x256 | +560 ps | `tm_mono[13]` to `m_det_late` |
| `abd_time` | 18,000 | 2,808 | none | +761 ps | `cfg_time_master` to `tp_locked` |
| `abd_regs` | 6,359 | 971 | none | +484 ps | `s_apb_psel` to `s_apb_prdata[21]` |
| whole adapter (`abd_top`) | 1,025,237 | 111,276 | 175 (41 ram, 134 regfile) | +244 ps | the AXI slave path above; worst path between units +1,102 ps |

Gate-level checks (`make gatesim` targets, outside CI): every one of the
fifteen unit netlists, each in place of its RTL in the adapter, leaves reset
from X in Icarus with every control output known for 200 cycles
(`make -C syn gatesim-reset-units`). The top-level AXI test `tb_axi_same_id`
passes in Verilator with the netlist of `abd_credit`, `abd_link`,
`abd_det_tx`, `abd_det_release`, `abd_time` or `abd_regs` in place of its RTL
in both dies (`make -C syn gatesim-axi-units`).
`doc/design/synthesis.rst` gives the flow, the macro shapes and the runs not
made.

## Known issues

Each line is a failing test, a missed target, a feature not yet built or a
weakness found by reasoning, with its reason.

- Payload efficiency is 83.8% with mixed traffic and 77.5% to 80.4% with
  256-byte AXI bursts alone, against 88%, after two attempts (the first
  packer and this one). `test_lanes_efficiency` is kept as an expected
  failure. At the top level sequenced flits take about 93% of the flit times
  under saturated traffic, while the packer alone, with every source
  saturated, uses 99.9% of them (`dv/unit/packer`, `weights_honoured`). So
  the gap lies in what reaches the packer (source buffers or credits); a
  probe points that way but the cause is not proven.
- Write bandwidth at the host port is 21.30 GB/s (63.9 bytes a cycle), just
  under the 21.3 GB/s target. `test_top_write_bandwidth` is kept as an
  expected failure. The slave side takes W at 64 bytes a cycle without a gap
  (6,400 beats in 6,400 cycles), but the test measures between B responses,
  and the far master side holds B responses for up to 16 cycles to share a
  descriptor, which stretches the window by 9 cycles in 5,637.
- The gate-level AXI test has run with six of the fifteen unit netlists. With
  a larger unit (the AXI slave, deskew, receive check) Verilator did not
  finish building the two-die testbench in the time available, and the whole
  joined netlist was not simulated, in Icarus or in Verilator. `make pnr` and
  hold timing have not been run.
- The AXI master side is still large: 271,916 cells, most of them the
  32,487 flops of its request, response and prefetch queues, which could move
  into register files at the cost of a cycle of latency. The slave side's W
  buffer uses 8 of the 64 rows of its register files and its staging banks 20
  of 64.
- When an R descriptor's follow count does not match its data, the slave side
  flags it (`STAT_RSP_ERR`) and ends the reads it is sure of with SLVERR, but
  the other reads that the descriptor names can get wrong data with OKAY.
- The replay restart misses 6 cycles at 8 lanes (5 to 8 cycles), because the
  lane starts a flit only every fourth cycle, and takes 7 cycles at 16 lanes
  when a marker word falls in the window. `restart_budget_8` is kept as an
  expected failure.
- Zero latency variation under one CRC error per 500 flits holds when the
  errors are spaced one replay window apart. With errors at fully random
  words two can fall in one replay window, which L = 96 does not cover, and a
  few messages are released late and flagged (`test_top_det_load_clustered`);
  at L = 128 none are. The 8-lane load test sends 4,500 messages each way in
  `make test` to keep its run time near 5 minutes; a run of 10,000 each way
  (`ABD_DET_COUNT=10000`) passed once outside it.
- The deterministic and time tests pass no coverage options to the simulator,
  so they add nothing to `make coverage`.
- `.ci/run` takes 37 minutes on a shared machine, above the half hour that CI
  aims at. The deterministic load tests take 4 to 9 minutes each.
- After a lane map change the flit monitor of the testbench can lock onto a
  wrong lane order under which a sparse first beat passes its CRC, and then
  drops that flit. The link-window tests turn on its pair search, which finds
  an order that suits both beats; the other tests do not.
- Inside a data frame the lane receiver still delivers a second beat whose
  first beat was filler, and the receive check pairs it with a first beat
  held from an earlier slot. That needs a flit whose second beat went out as
  filler, which the transmitter sends only if its source breaks the rule to
  offer the second beat. A filler word with four particular bit errors then
  passes the CRC and completes such a flit. Found by review, no test.
- A register request resent just before the far die enters SBINIT can reach
  it after its session reopens and run a second time on its emptied store.
  The requester has already answered it with an error (outcome unknown), so
  this matters only for registers with a side effect on access. Stated in the
  link specification, no fix.
- The training channel of the ltsm still sends a training reply that was
  waiting for the line when its store was emptied. The register window drops
  such a reply; the training channel was not changed.
- Five SVA cover property instances are never hit, and `make coverage` only
  reports them: the two malformed-descriptor covers of the AXI slave's reorder
  checker in the reorder unit build and in the two-adapter build (the AXI
  slave unit test hits them), and the nak sent while one is outstanding in the
  rxcheck unit build (the top-level tests hit it).
- The replay and release-buffer proofs are bounded (16 and 12 cycles) and do
  not reach a sequence-number wrap or a message's full wait.
- Lane repair stays within 2,000 cycles only with a sideband bit time of 6 or
  less and no lost sideband message; one lost message adds about 1,320 cycles.
- The two dies can enter ACTIVE up to one sideband resend period apart when an
  aligned reply is lost; flits sent in that window are recovered by replay.
- A retrain requested through CTRL outside ACTIVE is dropped.
- A time flit waits behind a replay, and a time flit not yet started is lost
  when the link stops, so that exchange is skipped.
- Reed-Solomon FEC, bonding, low-power states, link encryption and a fifth
  stream class are later work.
