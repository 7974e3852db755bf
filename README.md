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
  register access stamped with the far die's session number, so a resend
  from before a far SBINIT is refused, repair onto the spares and degrade to
  8 lanes without resetting the flit layer.
- Flits of an 8-byte header and fifteen 16-byte slots in up to three runs
  typed by source (control, write, response, stream class). The response
  stream describes itself: each R descriptor gives the number of R data slots
  that follow it, so a run may stop anywhere and go on in the next flit.
- Packer with one planning decision a cycle, each placing up to two runs of
  different sources (the second chosen in parallel for every possible first
  source), so a flit of three runs leaves in every flit time. Weighted
  deficit round robin, credit checks from registered counts, slot 14
  reserved every fourth flit, and a waiting deterministic message placed in
  the next reserved flit when that one leaves within 8 cycles, otherwise in a
  flit opened with slot 14 free.
- Replay from a 64-flit RAM with cumulative acks, nak with a toggling nak id
  (one replay per error), replay timer with a floor of 128 cycles, retrain
  after repeated replays without progress (a count that every retrain
  restarts) and a registered hand-over to the packer.
- AXI4 slave and master, 512-bit data, 8-bit IDs, 64 outstanding reads and 64
  writes, bursts up to 256 bytes of every size and burst type, one 64-byte
  beat a cycle in both directions, per-ID order, local SLVERR for illegal
  bursts, link loss handled as specified. A response stream that cannot be
  parsed (an R descriptor whose follow count does not match its data) ends
  every request it could touch with SLVERR and takes the link down, so no
  read returns OKAY with data the far die did not send for it.
- Four stream classes of 64-byte messages with their own credits and
  128-message receive buffers, one message a cycle per class.
- Deterministic class: the sending die stamps each message and puts its
  release time (launch plus its own committed L) in the header, the receiver
  releases it in the first cycle at or after that time or flags it late. L
  can be changed in mid-traffic. A die takes messages only while both dies
  are locked, the far die's lock coming in its time flits. Every accepted
  message is released on the far die or counted as dropped in
  `STAT_DET_DROP` by the die that dropped it; after a link loss each die
  reports the sequence number it expected in its SBINIT request, so the
  sender counts only what never arrived. A release in the cycle of a time
  step is flagged late.
- Time unit: 64-bit time counter, numbered two-way time flits, PI servo,
  arrival stamps held on the earliest lane of the link-up map so that a
  repair or degrade moves no release, a path correction carried over a
  change of master role, lock dropped while both dies claim the master
  role, after 16 sync intervals without a measurement or with the interval
  at 0, eight event timers at absolute time, a timing port.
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
installs the Python packages of `dv/requirements.txt` and ccache when it is
missing, and calls it. Every job count (pytest workers, Verilator make jobs,
formal tasks and mutants) follows the cores the run may use as `nproc`
reports them, so `taskset -c 0,1 bash .ci/run` runs on two cores.

`make test` hands the tests to its workers longest first. Tests that build
the same top from the same sources with the same options share one model
under `build/models`, and `build/<name>` points at it. The two-adapter
testbench is built without `--public-flat-rw`. Its control file
`dv/top/abd_tb_top.vlt` makes the ports writable and only the nets of
`abd_top` and the packer's response port readable inside each die, because a
model in which every signal can be written from VPI evaluates nearly all of
its logic again on every evaluation. A test that reaches a new internal
signal must add it there. The mutant copies are built as `make test` builds
the tree and compile through ccache, so only the modules a mutant changes
are compiled again. `make formal` runs the tasks of every proof side by
side, longest first.

`.ci/run` on a fresh clone of this tree with an empty home passed in 13
minutes 15 seconds on 8 otherwise idle cores (10 of them in `make test`, 262
passed and 2 expected failures). A two-core run (`taskset -c 0,1
bash .ci/run`) was not measured on this tree. An earlier tree with 62 fewer
test cases took 48 minutes 40 seconds that way next to layout and synthesis
runs, and 8 minutes 39 seconds on 8 otherwise idle cores. The two-adapter testbench is built once, and its
build (about 7 CPU-minutes with coverage counters) holds up the top-level
tests at the start. The time and deterministic load tests are the longest
after it.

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
| Training, reset to both dies ACTIVE | none | 3,723 cycles | `dv/top/test_top_lanes.py::test_lanes_train` |
| Lane repair, failure detected to traffic resumed | 2,000 cycles | 1,232 to 1,519 cycles | `test_lanes_repair`, `test_lanes_degrade` |
| Training with one sideband message lost or corrupted | completes | 4,542 to 5,256 cycles | `test_lanes_sideband` |
| Isolated marker bit errors (64 each way) | no lane lost | 0 replays, 0 retrains, maps kept | `test_lanes_marker_errors` |
| Replays for single damaged flits | one each | 9 replays for 9 damaged flits | `dv/top/test_top_errors.py::test_top_crc_single` |
| Payload efficiency, mixed traffic both ways (AXI of random sizes, four stream classes, deterministic at full rate), 20,006 cycles | 88% | 90.6% each way, sequenced flits in 98.8% of the cycles, 3 and 0 of about 2,470 reserved slots sent empty | `dv/top/test_top_lanes.py::test_lanes_efficiency[mixed]` |
| Payload efficiency, 256-byte AXI reads and writes alone both ways at random alignment | 88% (ceiling 89.95% by the flit format, 88.3% with the AXI master side closing an R descriptor every 16 data slots) | 82.6% and 84.4% | `test_lanes_efficiency[axi_256]` (expected failure) |
| Payload efficiency, aligned 256-byte writes or reads from one host only, loaded direction | the one-port ceiling within one point: 53.1% (writes), 50.0% (reads) | 53.1% and 50.0% | `test_lanes_efficiency[writes_one_way]`, `[reads_one_way]` |
| Read bandwidth at the host port, 540 ns unloaded round trip (181 cycles, the nearest at or above 180 that the far memory latency gives), 64 reads outstanding | 21.3 GB/s | 21.33 GB/s (63.98 bytes a cycle) | `dv/top/test_top_rate.py::test_top_read_bandwidth` |
| Write bandwidth at the host port, 540 ns unloaded round trip, steady state over 51,275 cycles | 21.3 GB/s | 21.33 GB/s (63.99 bytes a cycle) | `test_top_write_bandwidth` |
| One stream class alone through the link | 1 message a cycle | 1.000 message a cycle, each class | `test_top_stream_rate` |
| Four stream classes saturated both ways | none lost or reordered | 3,000 a class each way in order, 0.456 a class a cycle | `test_top_stream_all` |
| Deterministic latency, shared clock, L = 96, 10,000 messages each way, full random load, skew of 0 to 2 words, one CRC error per 500 flits at a random word of each 1,000-word block | zero variation | 96 cycles for every message, none late, each error one replay | `dv/top/test_top_det.py::test_top_det_load_16` |
| The same at 8 lanes in both directions after lane failures, 4,500 messages each way | zero variation | 96 cycles for every message | `test_top_det_load_8` |
| The same with clocks 100 ppm apart, 10,000 messages each way | within one cycle of L | L - 1 to L + 1 receiver cycles, every release within one cycle of the model's cycle, none late | `test_top_det_load_ppm` |
| The same errors at fully random words | none early, late ones flagged | L = 96: 6 late each way by 3 to 13 cycles, each flagged and counted; L = 128: none late | `test_top_det_load_clustered`, `test_top_det_load_clustered_l128` |
| Two errors inside one replay window, each way | none early, late ones flagged, on time again after the replays | 2 to 5 late per round, all flagged, every later message on its cycle | `test_top_det_double_error` |
| L committed in mid-traffic (32 to 255, back to back, 100 ppm) | none early, none falsely late | every message on its own L, port reopens on the cycle the release floor allows | `test_top_det_commit` |
| Time lock after link up, clocks 100 ppm apart | 20,000 cycles | 1,307 cycles | `test_top_time_hold` |
| Offset between the dies' time after lock, 100 ppm, 100,000 cycles, CRC errors, six damaged time flits | within one cycle (3 ns) | -0.96 to +1.50 ns | `test_top_time_hold` |
| Time lock and offset under full load with CRC errors and a lane repair, 100 ppm, either die as master | 20,000 cycles, within one cycle | lock 1,309 to 1,311 cycles after link up, offset -0.77 to +1.50 ns | `test_top_time_load` |
| Timers across a step and a set of the master's time | each fires once as specified | every pulse on its predicted cycle, messages in flight stay at 96 cycles | `test_top_time_step_events` |
| Lane repair, degrade, replay-limit retrain, software retrain and die reset between an AXI request and its data, both directions | nothing lost, duplicated or reordered, responses as specified | 14 of 14 cases pass | `dv/top/test_top_link_window.py` |
| Reset of one die under every class, access right after | as specified | both dies pass | `dv/top/test_top_reset_classes.py` |
| Reset of one die for 1 to 3 cycles, for 16 or 20 cycles starting while a read request waits in the AR queue, and of die b for one cycle four times while 8 or more R data slots are owed to the last R descriptor | no checker fires, the link comes back, traffic as the model predicts | 4 of 4 cases pass | `dv/top/test_top_reset_short.py` |
| Link losses under full deterministic load both ways with every other class running: retrain limit, malformed R descriptor, reset of either die (each way) | every accepted message released on the far die or counted in `STAT_DET_DROP`, none early, twice or late unflagged | 6 of 6 cases pass; on both dies accepted = released + dropped, complete when the die is back in ACTIVE (the reset cases within the range the specification allows) | `dv/top/test_top_det_loss.py` |
| Time rules: servo step forward and back over held releases, lane map changes one and both directions (shared clock and 100 ppm), master role moved one die at a time, `SYNC_INTERVAL` 0 on either die, every time flit dropped | releases on their cycle or flagged, never early; ports closed while no lock | 12 of 12 cases pass | `dv/top/test_top_time_rules.py` |
| Master reset for 3 cycles while the slave replays toward it, ten phases of the slave's sync interval, every class running | master's deterministic port closed until the slave locks in the new link, releases on their cycle or flagged | 10 of 10 resets: port closed until the slave's lock, the slave's first time flit of each new link with the lock flag clear, no release off its cycle | `dv/top/test_top_time_rules.py::test_top_time_master_reset` |
| Two lane repairs in opposite directions 1,715 and 2,523 cycles apart and three seeded pairs 700 to 2,000 cycles apart, 100 ppm, skews of 0 to 2 words, deterministic traffic both ways | offset within 3 ns while both are locked, releases within one cycle of L, never early | 4 of 4 cases pass, offset -0.90 to +1.94 ns, lock kept | `test_top_time_repairs_opposite` |
| Sideband at `SB_BIT_TIME` 2 (acts as 3), 3 and 4, transmit clock 100 ppm fast or slow, 3,000 messages back to back | none dropped or misread | none in all six cases | `dv/unit/link/test_sideband_clocks.py` |
| 1,000 frames each cut at a random bit by a transmitter reset of 1 to 16 cycles | no message accepted that was not sent whole | none | `test_sideband_clocks[reset_cuts_frames]` |
| `SB_BIT_TIME` 2 on both dies, one clock 100 ppm fast, 150 remote reads each way | every read right, `STAT_SB_ERR` 0 | every read right, 0 on both dies | `dv/top/test_top_sideband_ppm.py` |
| Reset of one die starting in the cycle a held deterministic message is due, and at random points under full load | every valid and ready output and `m_det_late` low in every reset cycle | none high | `dv/top/test_top_reset_det.py` |
| `REPLAY_TIMEOUT` 0 with every ack toward one die lost, a timeout lowered under a running timer, a far die's lane repair while our no-progress level is high | no wait without bound, repairs kept | 5 of 5 cases pass: 8 replays a round 128 cycles apart, 3 retrains, then the link is taken down; the far repair keeps the link | `dv/top/test_top_link_rules.py` |
| Register window after seven give-ups on a cut sideband | reopens without SBINIT | a flush reopens it, every access answered once | `test_top_det.py::test_top_remote_registers_giveup` |
| R descriptor follow count corrupted on the far die's packer port (short and long) | no OKAY read with data the far die did not send, every request answered once | none, `STAT_RSP_ERR` 1 and interrupt bit 8, both dies lose the link and train again, the new link answers normally | `dv/top/test_top_faults.py::test_top_rsp_malformed` |
| Filler first beat with a valid second beat on the receive lanes | second beat dropped and counted | dropped, `STAT_BEAT_DROP` counts it, no broken flit delivered | `test_top_faults.py::test_top_lone_second_beat` |
| Remote `STAT_CLEAR` whose resend is in flight across the far die's SBINIT | runs at most once | ends with an error, counters cleared once | `test_top_faults.py::test_top_remote_clear_across_sbinit` |
| Retrain written to `CTRL` outside ACTIVE | refused visibly | counted in `STAT_RETRAIN_DROP`, no retrain | `test_top_faults.py::test_top_retrain_outside_active` |
| Data errors that a retrain does not cure (one lane damaged in the second beat of every sequenced flit), under AXI and stream load both ways, replay timeout 160, replay limit 2, retrain limit 3 | no hang: the link is taken down after the retrain limit, every outstanding request ends | link down 4,900 to 5,200 cycles after the fault (3 retrains, 12 replays, `STAT_LINK_FAIL` 1, interrupt bits 1 and 9), every outstanding request ended with SLVERR within 282 to 1,385 cycles, new link up about 4,240 cycles later and checked against the models; also with the fault kept through two losses, both dies counting, software retrains and a limit of 0 | `dv/top/test_top_retrain_limit.py` |
| Soak: every class at once on both dies with a seeded schedule of 14 link events (bit errors, bursts, timeouts, lane failures down to 8 lanes, software retrains, a lost sideband frame), three seeds | nothing lost, duplicated or reordered, deterministic releases on their cycle or flagged, statistics matching the events, time locked with equal visible times | 3 of 3 seeds pass; before the time unit fixes of this tree seed 701 fired a time checker at a retrain and seed 703 slewed the slave's time by a wrong measurement after a long replay at 8 lanes | `dv/top/test_top_soak.py` |
| AXI corner cases: WRAP and FIXED bursts, 256-beat INCR and 4 KB page ends, every refused-burst rule, narrow unaligned transfers with sparse strobes, 40 IDs with 96 requests open, errors mid-burst, stalls at both ends, retrains, replays, 8 lanes, a reset of either die | every byte and response as the reference model allows, orderings as specified | 23 of 23 cases pass | `dv/top/test_top_axi_corners.py` |
| Register map and interrupts: reset values and access types of every register, unmapped addresses, counters and their clear, every interrupt source but bit 8 raised through the ports, the remote window, event timers to the cycle | as the register table and the time specification give | 13 of 13 cases pass | `dv/top/test_top_regs.py` |
| Class rules: stream head-of-line independence at 16 and 8 lanes, weights, credits across resets, retrains and a degrade; deterministic class across a degrade, a retrain and a reset of either die with both senders offering throughout, release buffer near full, L = 32 under errors, 8 lanes at 100 ppm; time steps and relock at 100 ppm | as specified | 20 of 20 cases pass | `dv/top/test_top_class_rules.py` |
| Replay restart, nak in to replayed beat at the PHY | design budget 6 cycles at 16 lanes, 8 at 8 lanes, one more with a marker word | 5 to 6 at 16 lanes (7 with a marker word), 5 to 8 at 8 lanes (9 with a marker word) | `dv/unit/replay/test_replay.py` (`nak_offsets_16`, `restart_budget_8`) |
| Nak out, bad CRC to nak at the lane | design budget 6 cycles at 16 lanes, 8 at 8 lanes, one more with a marker word | 4 to 6 at 16 lanes, 5 to 8 at 8 lanes (9 with a marker word) | `test_replay.py` (`nak_offsets_16`, `restart_budget_8`) |
| Deterministic message wait in the packer, acceptance to hand-over, full load | 8 cycles (16 lanes), 4 (8 lanes) | 7 and 3 cycles, 5 at 8 lanes when slots arrive late | `dv/unit/packer/test_packer_review.py` (`handover_bound_16_lanes`, `handover_bound_8_lanes`), `test_packer.py` (`eight_lanes_late_slots` an expected failure) |
| The same between two adapters, waits in which the replay unit keeps its rate | 8 cycles (16 lanes), 4 (8 lanes) | 7 cycles at 16 lanes (about 9,400 messages a die); at 8 lanes 34 of about 4,250 messages a die wait 5 | `dv/top/test_top_det.py` (`test_top_det_load_16`, `test_top_det_load_ppm`, `test_top_det_handover_8` an expected failure) |
| Three-run flits, one in every flit time | every flit time used, every flit of three runs | 16 lanes: 1,000 flits in 1,000 flit times, 834 with three runs; 8 lanes: 500 of 500 | `test_packer.py` (`three_runs_every_flit` an expected failure, `three_runs_eight_lanes`) |
| Credit loop of every class between two adapters at 16 lanes, each class saturated (packing specification, Credit loops) | each pool covers its loop at the port rate | covered for data, streams and one-way responses (margins 88, 77 and 227 units); AW and AR short by 22 and 16 units at one 64-byte request a cycle; the two-way response loop grows with the pool | `dv/top/test_top_credit.py` (logs only), `test_lanes_efficiency[axi_256]` |
| AXI master side, cycles per 256-byte write and read | 4 | 4.00 and 4.03 | `dv/unit/axi_master/test_axi_master.py` (`throughput`) |
| AXI slave side, cycles per 256-byte read and write | 4 | 4.00 and 4.00 | `dv/unit/axi_slave/test_axi_slave.py` (`read_bandwidth`, `write_bandwidth`) |
| RTL coverage, unit and top-level tests | 90% of lines and of branches | 98.2% of lines, 97.4% of branches, 63 of 63 test plan cover points, 56 of 59 SVA cover properties | `make coverage` |
| Formal proofs | no failure, no undecided proof | 5 of 5 proofs (12 tasks) pass: credit, tags and the sideband register window with sessions by induction; replay with rxcheck bounded at 16 cycles (4-flit buffer, 8-bit numbers) and at 28 cycles across a sequence-number wrap during a replay (2-flit buffer, 2-bit numbers); release buffer bounded at 12 cycles, with a wait of up to 8 cycles reached | `make formal` |
| Planted faults caught | 30, at most 2 waived | 34 rows: 32 killed, 2 waived (M05 proved equivalent with eqy, M34 equivalent by reasoning), no row moved | `make mutants` |
| Replay protocol models | no error | no error, 2.8 million states | `make model` |

Synthesis, ASAP7 slow corner (WC), 3.0 ns clock, before placement, data pins
only. `make synth` synthesizes each unit on its own with
`make -C syn synth-unit UNIT=<module>` (the packer and both AXI sides keep
their larger submodules), synthesizes `abd_top` with the units as black boxes,
joins the sixteen netlists and times the whole adapter as one design. Every
row below is from one `make synth` run on the RTL before the changes listed
after the table. Fourteen unit netlists
whose RTL did not change were taken from the previous run the same day
(`doc/design/synthesis.rst` says how). A figure in parentheses is the one
before the last change of that unit. The whole adapter's worst path was
-520 ps two runs ago.
The macros are fakeram7 (`ram`) and fakeregfile (`regfile`) shapes.

| Unit | Cells | Flops | RAM macros | Worst setup slack | Worst path |
|---|---|---|---|---|---|
| `abd_lane_tx` | 49,897 (63,874) | 2,409 | none | +828 ps (+894 ps) | `ls_tx_mode[0]` to `lt_beat_ready` |
| `abd_deskew` | 35,357 | 5,735 | none | +936 ps | `ls_rx_map[14]` to `dk_lane_failed[14]` |
| `abd_lane_rx` | 57,475 (57,946) | 4,020 | none | +1,051 ps | `ls_rx_map[3]` to `sel_reg[10]` |
| `abd_link` | 4,344 (4,346) | 681 | none | +1,449 ps (+1,506 ps) | `dk_lane_failed[13]` to the ltsm's cycle count |
| `abd_credit` | 2,284 | 169 | none | +1,317 ps | `pk_cr_use_valid` to `cr_avail[58]` |
| `abd_packer` | 206,277 (202,938) | 18,746 | none | +217 ps (-520 ps) | `ls_active` to `pk_rsp_take[2]` |
| `abd_replay` | 58,806 (58,220) | 7,606 | 8 ram 64x256 | +339 ps (+351 ps) | `rx_ack_seq[0]` to `rp_beat_data` |
| `abd_rxcheck` | 25,317 | 4,417 | none | +1,499 ps | `lr_beat_data[401]` to the CRC register |
| `abd_axi_master` | 232,584 | 25,068 | 32 ram 128x64, 6 regfile 32x46, 6 regfile 64x64 | +740 ps | `ls_flush` to `am_rcv_free[0]` |
| `abd_axi_slave` | 234,981 | 24,748 | 20 regfile 128x64, 32 regfile 64x64 | +355 ps | `s_axi_awlen[3]` to `s_axi_awready` |
| `abd_stream` | 84,830 | 6,208 | 64 regfile 64x64 | +1,027 ps | `m_stream_ready[2]` to `st_rcv_free[8]` |
| `abd_det_tx` | 5,146 | 988 | none | +655 ps | `tm_mono[0]` to `s_det_ready` |
| `abd_det_release` | 3,475 | 908 | 1 ram 64x256 | +560 ps | `tm_mono[13]` to `m_det_late` |
| `abd_time` | 18,061 (18,277) | 2,811 | none | +735 ps (+796 ps) | `cfg_time_master` to `tp_locked` |
| `abd_regs` | 6,833 (6,596) | 1,075 | none | +533 ps (+495 ps) | `s_apb_penable` to `s_apb_prdata[0]` |
| whole adapter (`abd_top`) | 1,016,585 (1,016,800) | 104,951 | 169: 41 ram, 128 regfile | +270 ps (+270 ps) | the AXI slave path; worst path between units +1,166 ps |

Most units changed after that run, and the whole adapter has not been
synthesized again. Each changed unit was synthesized alone on its new RTL
(`make -C syn synth-unit UNIT=<module>`), and every one stays positive at
3.0 ns:

| Unit | Change | Cells | Worst setup slack |
|---|---|---|---|
| `abd_axi_master` | split into parts for layout | 233,906 | +742 ps |
| `abd_axi_slave` | split into parts for layout, response staging for 448 units (one output gated with `rst_n` later, not synthesized again) | 234,981 | +355 ps |
| `abd_packer` | copy stages, top-level logic and planner split | 204,976 | +129 ps |
| `abd_replay` | flit data moved into three submodules | 59,139 | +275 ps |
| `abd_time` | lock, two masters and silence rules, path correction only at a role change | 19,029 (3,037 flops) | +846 ps |
| `abd_det_tx`, `abd_det_release`, `abd_det_loss` | deterministic loss count, step flag; release outputs gated with `rst_n` | 5,204, 3,503 (908 flops), 1,152 | +740, +466, +1,109 ps |
| `abd_link` | far lane failure, map requests in RESET, SBINIT and FAILED; sideband break, receiver arming, bit time floor of 3 | 4,373 (685 flops) | +1,442 ps |
| `abd_regs` | replay timer floor, `STAT_DET_DROP`, `REMOTE_CTRL` bit 1 reading 0 | 7,026 (1,109 flops) | +538 ps |
| `abd_lane_tx` | OFF held to the end of a flit slot | 50,046 | +808 ps |
| `abd_deskew` | marker error gated with `rst_n`, then the stamp tap of the link-up map | 35,152, then 36,079 (5,830 flops) | +944 ps, then +942 ps |

The port delays of `syn/abd.sdc` are given against the clock at a reference
flop of the block (`-reference_pin`), so after CTS they follow the insertion
delay of the block's own tree. They used to assume 600 ps at the slow corner
and 350 ps at the fast one, while CTS gives about 50 to 130 ps in a small
unit (`abd_credit`), and the fast-corner output hold budget then failed on
every output by about 260 ps.

Layout (`make pnr`), stock ORFS flow, one `syn/config.mk` and `syn/abd.sdc`,
CTS with the real clock tree, detailed routing, sign-off by `syn/signoff.tcl`
at the WC and BC corners. Hold into a RAM macro needs more buffers than the
flow allows by default, so every layout with a RAM wrapper lets hold repair
insert up to one buffer per instance and repeats a repair that ran out of
that budget while it makes progress (`syn/hold_buffers.tcl`). In those
layouts a hook after CTS (`syn/clock_tree.tcl`) also delays the clock
tree's early leaves so that every macro clock pin leads every flop by about
40 ps at the fast corner, because CTS left macro leaves up to 95 um from
their macros and hold repair then buffered most macro inputs. Only the
runs marked "hook" in the table below had it. A unit past
40,000 cells is laid out submodule by submodule, each named by its module in
`PNR_UNITS` (`doc/design/synthesis.rst`, section Layout, lists them, and a
part that its unit instantiates with other parameters goes through a wrapper
of `syn/abd_reduced.v`, which also holds the unit's registers that drive a
part's inputs). The clock tree inserts 43 to 340 ps, under the latency the
SDC used to assume, and the port delays follow it through the reference
flop. The rows of `abd_regs`, `abd_det_release`, `abd_link`, `abd_deskew`
and `abd_time` are runs on the present RTL of those units.

| Unit | Size | Cells after layout | Area | Utilization | WC setup, hold | BC setup, hold | Router DRC | Clock tree insertion | Run time, peak memory | Result | Make target |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `abd_credit` | whole | 2,765 | 323 um2 | 44.7% | +1,177.8 ps, +80.1 ps | +1,650.1 ps, +28.0 ps | 0 | 50 to 122 ps | 17 min, 1.9 GB | pass | `make -C syn pnr PNR_UNITS=abd_credit` |
| `abd_det_tx` | whole, with the loss count | 5,415 | 793 um2 | 43% | +649.5 ps, +42.6 ps | +921.6 ps, +29.3 ps | 0 | WC 117 to 136 ps, BC 64 to 76 ps | 26 min, 2.7 GB | pass | `make -C syn pnr PNR_UNITS=abd_det_tx` |
| `abd_link` | whole, with the sideband break, receiver arming and bit time floor | 4,883 | 663 um2 | 45% | +793.3 ps, +39.4 ps | +978.0 ps, +29.3 ps | 0 | WC 133 to 160 ps, BC 68 to 82 ps | 9 min, 2.2 GB | pass | `make -C syn pnr PNR_UNITS=abd_link` |
| `abd_det_release` | whole, outputs gated with `rst_n`, hook | 4,680 | 2,266 um2 | 43% | +366.5 ps, +27.6 ps | +796.6 ps, +18.8 ps | 0 | WC 154 to 248 ps, BC 84 to 135 ps | 10 min, 3.7 GB | pass | `make -C syn pnr PNR_UNITS=abd_det_release` |
| `abd_regs` | whole | 7,927 | 1,121 um2 | 45% | +149.5 ps, +70.2 ps | +680.1 ps, +23.4 ps | 0 | WC 120 to 147 ps, BC 67 to 86 ps | 17 min, 6.8 GB | pass | `make -C syn pnr PNR_UNITS=abd_regs` |
| `abd_deskew` | whole, with the stamp tap of the link-up map | 38,507 | 5,313 um2 | 43% | +374.6 ps, +60.5 ps | +988.9 ps, +25.4 ps | 0 | WC 216 to 246 ps, BC 128 to 150 ps | 43 min, 12.9 GB | pass | `make -C syn pnr PNR_UNITS=abd_deskew` |
| `abd_replay` | `abd_crc32`, one of its two CRC engines | 9,388 | 1,474 um2 | 42% | +1,459.8 ps, +87.0 ps | +1,781.6 ps, +32.7 ps | 0 | WC 88 to 101 ps, BC 49 to 57 ps | 65 min, 4.0 GB | pass | `make -C syn pnr PNR_UNITS=abd_crc32` |
| `abd_lane_tx` | `abd_lane_tx_lane`, one of its 18 lanes | 713 | 100 um2 | 48% | +1,627.8 ps, +72.2 ps | +1,856.1 ps, +28.3 ps | 0 | WC 87 to 98 ps, BC 43 to 49 ps | 7 min, 1.2 GB | pass | `make -C syn pnr PNR_UNITS=abd_lane_tx_lane` |
| `abd_lane_rx` | `abd_lane_rx_lane`, one of its 18 lanes | 1,183 | 170 um2 | 46% | +974.5 ps, +42.7 ps | +1,068.5 ps, +27.8 ps | 0 | WC 111 to 127 ps, BC 52 to 61 ps | 16 min, 3.2 GB | pass | `make -C syn pnr PNR_UNITS=abd_lane_rx_lane` |
| `abd_axi_master` | `abd_axi_master_arq`, the AR request queue, hook | 3,439 | 1,334 um2 | 42% | +1,211.2 ps, +51.2 ps | +1,657.7 ps, +29.1 ps | 0 | WC 128 to 395 ps, BC 87 to 210 ps | 17 min, 2.5 GB | pass (hold buffers down from 1,811 to 2) | `make -C syn pnr PNR_UNITS=abd_axi_master_arq` |
| `abd_axi_master` | `abd_axi_master_idq`, the W or R ID list | 8,558 | 1,351 um2 | 41% | +301.4 ps, +72.8 ps | +745.1 ps, +31.4 ps | 0 | WC 128 to 154 ps, BC 72 to 91 ps | 55 min, 3.9 GB | pass | `make -C syn pnr PNR_UNITS=abd_axi_master_idq` |
| `abd_stream` | `abd_stream_tx`, the transmit side of one class | 8,045 | 1,084 um2 | 41% | +988.8 ps, +48.0 ps | +1,074.9 ps, +30.8 ps | 0 | WC 119 to 140 ps, BC 67 to 80 ps | 57 min, 3.4 GB | pass | `make -C syn pnr PNR_UNITS=abd_stream_tx` |
| `abd_time` | whole, time request dropped at a link loss, path correction only at a role change | 19,664 | 2,848 um2 | 43% | +479.8 ps, +56.8 ps | +979.6 ps, +26.1 ps | 0 | WC 161 to 197 ps, BC 92 to 114 ps | 22 min, 7.1 GB | pass | `make -C syn pnr PNR_UNITS=abd_time` |
| `abd_rxcheck` | whole | 28,931 | 4,448 um2 | 44% | +1,229.4 ps, +54.0 ps | +1,636.2 ps, +25.2 ps | 0 | WC 200 to 239 ps, BC 119 to 149 ps | 103 min, 9.9 GB | pass (second attempt, the first was stopped) | `make -C syn pnr PNR_UNITS=abd_rxcheck` |
| `abd_axi_master` | `abd_axi_master_awq`, the AW request queue, with the unit's `written_reg` in its wrapper | 8,648 | 1,652 um2 | 43% | +95.9 ps, +54.5 ps | +1,114.7 ps, +30.9 ps | 0 | WC 125 to 171 ps, BC 69 to 103 ps | 53 min, 3.5 GB | pass | `make -C syn pnr PNR_UNITS=abd_axi_master_awq` |
| `abd_packer` | `abd_packer_buf`, one of the four stream buffers, on a 105 um die | 13,290 | 1,816 um2 | 18% | +414.0 ps, +55.8 ps | +806.7 ps, +25.3 ps | 0 | WC 197 to 226 ps, BC 115 to 138 ps | 67 min (26 min to global routing, then 41 min resumed), 7.3 GB | pass (second attempt; the first stopped in pin placement, a run on the new die was stopped by a memory cap in detailed routing and resumed there) | `make -C syn pnr PNR_UNITS=abd_packer_buf` |
| `abd_packer` | `abd_packer_buf_wide`, the W or response buffer, on a 125 um die | 19,245 | 2,423 um2 | 17% | +366.9 ps, +69.7 ps | +792.3 ps, +26.9 ps | 0 | WC 193 to 222 ps, BC 112 to 134 ps | 59 min (26 min to global routing, then 33 min resumed), 10.5 GB | pass (third attempt; two runs stopped by memory caps of 4 and 8 GB in detailed routing) | `make -C syn pnr PNR_UNITS=abd_packer_buf_wide` |
| `abd_axi_slave` | `abd_axi_slave_tag_table`, both tag tables, with the reorder engine's registers on their inputs | 8,951 | 1,249 um2 | 42% | +93.5 ps, +41.7 ps | +1,106.6 ps, +29.6 ps | 0 | WC 127 to 152 ps, BC 71 to 90 ps | 51 min, 3.9 GB | pass | `make -C syn pnr PNR_UNITS=abd_axi_slave_tag_table` |
| `abd_stream` | `abd_stream_rx`, the receive buffer of one class, hook | 15,667 | 5,171 um2 | 42% | +342.6 ps, +60.2 ps | +1,052.7 ps, +30.0 ps | 0 | WC 236 to 424 ps, BC 150 to 282 ps | 102 min, 7.5 GB | pass (fourth run; the third failed BC hold by 7.8 ps without the hook) | `make -C syn pnr PNR_UNITS=abd_stream_rx` |
| `abd_det_loss` | whole | 1,184 | 157 um2 | 43% | +1,055.1 ps, +44.9 ps | +1,106.4 ps, +31.6 ps | 0 | WC 109 to 126 ps, BC 52 to 60 ps | 12 min, 1.6 GB | pass | `make -C syn pnr PNR_UNITS=abd_det_loss` |
| `abd_lane_tx` | `abd_lane_tx_map`, one of its two lane-map slices | 15,021 | 1,625 um2 | 41% | +223.3 ps, +68.9 ps | +684.0 ps, +30.9 ps | 0 | WC 104 to 126 ps, BC 55 to 73 ps | 65 min, 5.8 GB | pass | `make -C syn pnr PNR_UNITS=abd_lane_tx_map` |
| `abd_lane_rx` | `abd_lane_rx_unmap`, one of its two unmap slices | 14,892 | 1,466 um2 | 40% | +375.9 ps, +156.3 ps | +755.5 ps, +70.0 ps | 0 | no flop | 83 min, 2.9 GB | pass | `make -C syn pnr PNR_UNITS=abd_lane_rx_unmap` |
| `abd_axi_master` | `abd_axi_master_ctrl`, issue, flush and credits | 2,134 | 275 um2 | 52% | +511.7 ps, +62.6 ps | +852.8 ps, +30.6 ps | 0 | WC 116 to 134 ps, BC 59 to 70 ps | 16 min, 1.7 GB | pass | `make -C syn pnr PNR_UNITS=abd_axi_master_ctrl` |
| `abd_axi_master` | `abd_axi_master_w_seq`, the W beat sequencer | 1,644 | 235 um2 | 43% | +466.6 ps, +63.1 ps | +839.6 ps, +29.0 ps | 0 | WC 111 to 129 ps, BC 56 to 68 ps | 15 min, 1.7 GB | pass | `make -C syn pnr PNR_UNITS=abd_axi_master_w_seq` |
| `abd_axi_master` | `abd_axi_master_rq`, the R input FIFO, through a wrapper | 5,451 | 792 um2 | 44% | +1,175.6 ps, +51.3 ps | +1,605.3 ps, +31.4 ps | 0 | WC 134 to 152 ps, BC 68 to 79 ps | 39 min, 2.7 GB | pass | `make -C syn pnr PNR_UNITS=abd_axi_master_rq` |
| `abd_axi_master` | `abd_axi_master_rsp_desc`, the response descriptors and their queue | 6,203 | 980 um2 | 42% | +1,026.3 ps, +56.2 ps | +1,093.8 ps, +31.5 ps | 0 | WC 120 to 141 ps, BC 66 to 80 ps | 19 min, 3.3 GB | pass | `make -C syn pnr PNR_UNITS=abd_axi_master_rsp_desc` |
| `abd_axi_slave` | `abd_axi_slave_reorder_data`, the R data engine and the reorder RAM, hook | 12,242 | 5,666 um2 | 43% | +570.7 ps, +78.6 ps | +885.0 ps, +30.7 ps | 0 | WC 179 to 343 ps, BC 111 to 195 ps | 33 min, 6.7 GB | pass | `make -C syn pnr PNR_UNITS=abd_axi_slave_reorder_data` |
| `abd_axi_master` | `abd_axi_master_w_buffer`, the W buffer banks with the W staging registers, hook | 2,891 (synthesis) | | 20% | | | | | 82 min, 1.1 GB | fail, global routing congestion (CTS passes with 3,197 hold buffers, was 18,164) | `make -C syn pnr PNR_UNITS=abd_axi_master_w_buffer` |
| `abd_packer` | `abd_packer_buf_ctrl`, the AW and AR buffers, through a wrapper | 2,937 | 410 um2 | 53% | +648.3 ps, +43.1 ps | +923.6 ps, +27.2 ps | 0 | WC 131 to 152 ps, BC 65 to 78 ps | 29 min, 2.0 GB | pass | `make -C syn pnr PNR_UNITS=abd_packer_buf_ctrl` |

The cell counts after layout exclude filler, decap and tap cells for every
row but `abd_credit` and `abd_det_tx`. The runs that were stopped or failed
are in the known issues.

Gate-level checks (`make gatesim` targets, outside CI). The whole joined
netlist of the previous `make synth` run (1,016,800 cells, before the far
lock of the deterministic port changed `abd_time`) left reset from X in
Icarus with all 24 control outputs known for 200 cycles
(`make -C syn gatesim-reset`, build 165 s and 10.2 GB, run 188 s and
3.6 GB). The joined netlist of the final run has not had that check, but
the final `abd_time` netlist, and those of the five other units whose RTL
changed last session, each passed it with the rest of both dies as RTL
(`make -C syn gatesim-reset-units`). The top-level AXI test
`tb_axi_same_id` passed in Verilator with `abd_lane_tx`, `abd_lane_rx`,
`abd_replay`, `abd_link`, `abd_regs` and the previous `abd_time` as gates in
both dies in one build, with `abd_deskew`, `abd_rxcheck`, `abd_credit`,
`abd_stream`, `abd_det_tx` and `abd_det_release` in another, with the final
`abd_time` alone, and with `abd_packer` alone
(`make -C syn gatesim-axi GATESIM_UNITS="<units>"`). It also passed with
`abd_axi_master` alone and with `abd_axi_slave` alone as gates. The
synthesis design document (Gate-level runs) gives the build time, memory and
settings of each run. Those runs are of earlier RTL for `abd_time`,
`abd_link`, `abd_regs`, `abd_det_release` and `abd_deskew`. The netlists of
their present RTL each passed the reset check with the rest of both dies as
RTL (`make -C syn gatesim-reset-units GATESIM_EACH="abd_time abd_deskew
abd_link abd_regs abd_det_release"`, each built in under 5 s), and
`tb_axi_same_id` passed with all five as gates in one build
(`make -C syn gatesim-axi GATESIM_UNITS="abd_time abd_deskew abd_link
abd_regs abd_det_release"`, 5 minutes, 0.9 GB).

## Known issues

Each line is a failing test, a missed target, a feature not yet built or a
weakness found by reasoning, with its reason.

- The packer is 204,976 cells (`make -C syn synth-unit UNIT=abd_packer`,
  +129 ps) against the architecture's figure of about 200,000. The planner
  works out the second run's length, deficit and grant for every candidate
  source beside the choice, which closed 3.0 ns and added about 3,400 cells.
- `test_lanes_efficiency[axi_256]` reaches 82.6% and 84.4% against 88%
  (expected failure). Flit times are all used, but 5.1 and 3.3 points of raw
  are idle slots: 1.5 and 0.7 for want of response credit, 1.5 and 1.4 for
  want of slots and 2.0 and 1.2 under the packing rules. In this two-way
  traffic R data waits in the far staging buffer for the host's R port, and
  the buffer grows with the response pool, so its credit loop (about 86 cycles
  with 320 units, 123 with 448) is not covered by any pool. The pool of 448
  units gained 0.5 and 0.1 points over 320. The R and B descriptors the AXI
  master side sends (0.97 a read, 4.2 writes a B descriptor) cap full flits at
  87.7%.
- The AW and AR credit pools (32 units) cover one 256-byte burst every four
  cycles but not one 64-byte request a cycle, which needs 54 and 48 units.
  Single-beat writes and reads are held to 0.57 and 0.64 a cycle
  (`dv/top/test_top_credit.py`, logged, no target). The request queues need
  wider counts through the AXI master side to grow.
- The packer plans from `cr_avail` of two cycles before, which the packing
  specification now states, so a returned credit unit can reach a flit one
  flit later than a count of one cycle would give
  (`credit_return_reaches_closing_decision`, expected failure). Without the
  extra register `three_runs_every_flit` and `eight_lanes_late_slots` passed,
  but at 8 lanes between two adapters the planner's count of planned units
  went below zero at a kept tentative slot 14 and, with that corrected, a
  stream class underflowed its credit (`a_no_underflow`, not traced).
- In the packer unit tests `three_runs_every_flit` places three runs in 834
  of 1,000 flits against 900, and `eight_lanes_late_slots` (a deterministic
  wait of 5 cycles against 4 at 8 lanes when slots arrive late) is unchanged;
  both are expected failures. After a retrain from 16 to 8 lanes a message
  can wait up to 7 cycles (stated in the packing specification, tested only
  on the probe's scripted self-check).
- At 8 lanes between two adapters, 34 of about 4,250 deterministic messages a
  die are handed over 5 cycles after acceptance against 4, when a flit
  already offered without the message is handed over in the next cycle
  (`test_top_det_handover_8`, expected failure; `test_top_det_load_8` logs
  them). L = 96 holds with at least 16 cycles of slack. At 8 lanes about
  three quarters of the reserved slots go out empty at the full
  deterministic rate.
- An AW in slot 14 at 16 lanes is rare with the two-run planner (about 2 in
  1,500 flits), so the review test for it aims its messages at such flits.
- Layout (`make pnr`) does not cover the adapter yet. On their present RTL,
  whole units pass for `abd_credit`, `abd_det_tx`, `abd_det_loss`,
  `abd_det_release`, `abd_rxcheck`, `abd_link`, `abd_regs`, `abd_deskew`
  and `abd_time`, and these
  parts pass: `abd_crc32`, one lane and one map slice of each lane unit, the
  AXI master's AR queue, AW queue, ID list, control, W sequencer, R input
  FIFO and response descriptors, the AXI slave's tag table and R data
  engine, the packer's stream, wide and AW/AR buffers, and both halves of
  one stream class. Every unit past 40,000 cells is now split into parts of under
  35,000 cells, each with a configuration in `syn/config.mk`
  (`doc/design/synthesis.rst`, Reduced configurations), but these parts have
  not been laid out: the AXI master's ingest stage, W staging, W fetch, W
  beat, W output, R data queue, response offer and R beat unit, the other
  eight parts of the AXI slave's staging, W buffer and reorder engine, the
  packer's planner, copy slice, merge and flit registers, the replay unit's
  slots, deadline and beat parts. Parts
  with many ports for their cells need far more memory than their size
  suggests: the packer's merge part (5,902 cells, 6,402 ports, on a die
  sized for its pins) was stopped by the kernel at 13.5 GB in its first pass
  of detailed routing, and the replay beat part (6,229 cells, 5,138 ports)
  was stopped at 14.9 GB to free memory, both while a CI run shared the
  machine. The replay unit's own logic (about 1,500 cells), the AXI slave's
  top level and the stream unit's top level lie in no part. The AXI master's
  W buffer banks now pass CTS with the clock tree hook (3,197 hold buffers
  against 18,164 before) but fail global routing on congestion at the edges
  of the macro block where the write data comes in (sixth run); macro
  placement and fewer, larger macros were not tried. The share of the
  adapter's cells in passing parts is not given, because `make synth` has
  not been run on the split RTL. Neither has the reset check of the joined
  netlist, nor `tb_axi_same_id` with the final unit netlists as gates.
- The AXI slave's W buffer uses 8 of the 64 rows of its register files,
  because its 1,024-bit read port, which lets the packer take 8 slots a
  cycle, needs 16 macros of 64 bits whatever the depth.
- After retrains that make no progress the link is taken down, so a fault
  that a retrain does not cure ends every outstanding request instead of
  holding it for ever. Some cases remain (review rows E1 to E15). A fault
  that stays repeats the loss and a full training about every 15,000
  cycles at the register defaults (an estimate, not measured).
- `REPLAY_TIMEOUT` reads back what was written, but values of 1 to 127 act
  as 128 (and `SYNC_INTERVAL` likewise), so software sees another number
  than the one in use. The floor of 128 rests on the link round trip of
  about 64 cycles that the requirements size the replay buffer for; with
  the standard channel of 8 cycles each way the round trip is about 40.
  Every ack lost takes the link down after about 7,800 cycles at the
  register defaults (estimated; `test_top_link_rules.py` checks the
  sequence of replays and retrains, not that figure). A repeated lane test
  or aligned request is still answered from the sideband store in RESET and
  FAILED (harmless by the review, not tested), and no test covers a
  `REPLAY_LIMIT` field of 0 at the top level. A map request that arrives in
  RESET, SBINIT or FAILED is tested in the link unit testbench only.
- The deterministic loss count is exact for every link loss without a reset.
  At a reset of one die the specification allows stated exceptions
  (messages the reset die held, and a report that never came), which
  `test_top_det_loss.py` checks as a range, not an exact count. The count can
  also be short or double when the far die is silent for a whole SBINIT of
  ours (held in reset, unpowered, or losing every sideband frame), and in
  the rare case of two far reports before the range is settled (not
  tested). The loss-count unit copies the replay unit's ack rule instead of
  reading its state, which only a checker guards. The loss-count RTL was
  written before its review came back; the review's findings were then
  worked in (review rows G6 to G8).
- A step of the sending die's own time leaves the release times it has
  already stamped as they are, so messages launched on the old base arrive
  early or late against the far die without a flag (review row G8). Only a
  step of the receiving die's time flags its releases. The time unit's
  silence limit keeps a locked slave from drifting far enough to step.
- A path difference between the two directions that is already there when
  the link comes up is not seen, so the slave's base may sit up to half a
  cycle from the master's, and the path correction goes back to 0 at every
  link loss. Up to 16 sync intervals (4,096 cycles at the default) can pass
  without a measurement before the lock drops, which allows 0.4 cycles of
  drift at 100 ppm, and a retrain longer than about 4,000 cycles drops the
  lock. No register shows the path correction or the far die's role.
- At 8 lanes with three stream classes saturated, a fourth class held off by
  its sink stopped one or two messages short of its plateau of 134
  outstanding in one seed (`ABD_TB_SEED=2`), and reached it once the other
  classes stopped. On the present tree the same seed reaches 134 in all eight
  plateaus, each with the sender's credit at zero and the receive buffer
  holding 128, so the case was not traced. Found by reasoning: a return
  offers the class with the most units waiting, so a class with a unit or
  two waiting loses every offer while saturated classes each free more than
  that between flits, and its units wait as long as those classes run. Such
  a return can wait without bound, and it would explain the case if the held
  class had freed a unit or two just before its sink stopped.
- The register-window session rule is tested in the link unit testbench and
  the sideband proof. Between two adapters a resend always reaches the far
  die while it is still in SBINIT, so the top-level test
  (`test_top_remote_clear_across_sbinit`) also passes without the rule. A
  stale copy could still run if a die entered SBINIT 16 times while one
  request is outstanding, which the ltsm cannot do that fast (argued, not
  tested).
- After a malformed R descriptor the link is taken down one cycle after
  `as_rsp_err`. If the far die's deskew fails the lanes before our SBINIT
  request arrives, it goes through RETRAIN and FAILED, counts a retrain and a
  training failure, and trains only after its back-off (8,786 cycles in the
  link unit test). No top-level test reads `STAT_RSP_ERR` after two malformed
  descriptors.
- The replay proof reaches a sequence-number wrap during a replay only from
  a clean start (its first two flits pass without errors), and the
  release-buffer proof reaches waits of up to 8 cycles, not the full L range
  of 32 to 255.
- Zero latency variation under one CRC error per 500 flits holds when the
  errors are spaced one replay window apart. With errors at fully random
  words two can fall in one replay window, which L = 96 does not cover, and a
  few messages are released late and flagged (`test_top_det_load_clustered`);
  at L = 128 none are. The 8-lane load test sends 4,500 messages each way in
  `make test` to keep its run time near 5 minutes; a run of 10,000 each way
  (`ABD_DET_COUNT=10000`) passed once outside it.
- Three SVA cover property instances were never hit in the last coverage
  run, and `make coverage` only reports them: the two malformed-descriptor
  covers of the AXI slave's reorder checker in the reorder unit build (the
  AXI slave unit test hits them), and the nak sent while one is outstanding
  in the rxcheck unit build (the top-level tests hit it).
- Lane repair stays within 2,000 cycles only with a sideband bit time of 6 or
  less and no lost sideband message; one lost message adds about 1,320 cycles.
- The two dies can enter ACTIVE up to one sideband resend period apart when an
  aligned reply is lost; flits sent in that window are recovered by replay.
- A reset of one die now sends a break of 76 bit times on its sideband line,
  which the far die takes as a far reset, so training after a reset takes
  about 294 cycles longer at the default bit time (3,723 cycles in
  `test_lanes_train`). A receiver whose own reset ends inside a far break of
  which it sees less than 75 bit times arms only on the idle before the far
  die's resend, one resend period later (argued, not tested at the top
  level). Dies with different bit times are not tested, and a die reset
  alone returns to bit time 4 until software writes it again. The sideband
  checker's line checks stop after a change of `SB_BIT_TIME` until the next
  reset, because they assume the bit time in use since reset. No top-level
  test shows the far die's break handling in every ltsm state (the link unit
  test does, `far_break_in_every_state`).
- A servo step while a far time flit is still in the deskew taps leaves a
  stamp taken before the step with that flit (review row H8, unchanged by
  the stamp tap rule, not tested). The slave steps only before lock.
- `make synth` was not run on this tree. The five units changed last
  (`abd_time`, `abd_link`, `abd_regs`, `abd_det_release`, `abd_deskew`)
  were synthesized and laid out alone, and their netlists passed the reset
  check one at a time and `tb_axi_same_id` together, with the rest of both
  dies as RTL.
- A time flit waits behind a replay, and a time flit not yet started is lost
  when the link stops, so that exchange is skipped.
- Reed-Solomon FEC, bonding, low-power states, link encryption and a fifth
  stream class are later work.
