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
| `make test` | every unit and top-level test on fixed seeds, assertions on, random initial state |
| `make mutants` | each planted fault of `dv/mutants/mutants.rst` against its test, on a copy |
| `make model` | the Murphi models (needs the `rumur` package), outside CI |
| `make synth`, `make pnr` | ASAP7 synthesis and layout, outside CI |

## Measured results

RESULTS_TABLE

## Known issues

KNOWN_ISSUES
