# ASAP7 synthesis, timing and layout through the OpenROAD flow
#
#   make -C syn synth                    whole adapter to a netlist, then STA
#   make -C syn synth-unit UNIT=abd_time one unit to a netlist, then STA
#   make -C syn synth-units              every unit in SYNTH_UNITS, one at a time
#   make -C syn pnr                      layout of each unit in PNR_UNITS
#   make -C syn pnr PNR_UNITS=abd_replay

SHELL     := /bin/bash
FLOW_HOME ?= /opt/orfs/flow
ROOT      := $(abspath $(CURDIR)/..)

# ABC hangs on a long temporary path or a dumb terminal
export TMPDIR := /tmp
export TERM   ?= xterm
WORK      ?= $(ROOT)/build/syn

PNR_UNITS ?= abd_replay abd_packer abd_rxcheck abd_lane_tx abd_lane_rx \
             abd_deskew abd_link abd_credit abd_stream abd_det_tx \
             abd_det_release abd_time abd_regs abd_axi_slave abd_axi_master

SYNTH_UNITS ?= abd_replay abd_rxcheck abd_credit abd_lane_tx abd_lane_rx \
               abd_deskew abd_link abd_stream abd_det_tx abd_det_release \
               abd_time abd_regs abd_axi_slave abd_axi_master abd_packer

# Synthesis and timing use at most this many cores
CORES ?= 3

ORFS = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk NUM_CORES=$(CORES)
YOSYS_NETLIST = results/asap7/$(UNIT)/base/1_2_yosys.v

.PHONY: synth synth-unit synth-units sta gatesim gatesim-reset gatesim-axi pnr

# The whole adapter is built from the unit netlists. The top level is
# synthesized with every unit as a black box and joined to them, so a unit
# that is already up to date is not synthesized again.
TOP_WORK    = $(WORK)/abd_top
TOP_NETLIST = $(TOP_WORK)/abd_top_full.v
UNIT_NETLISTS = $(foreach u,$(SYNTH_UNITS),$(WORK)/$(u)/results/asap7/$(u)/base/1_2_yosys.v)

synth: synth-units
	$(ORFS) WORK_HOME=$(TOP_WORK) ABD_UNIT=abd_top SYNTH_BLACKBOXES="$(SYNTH_UNITS)" \
	  $(TOP_WORK)/results/asap7/abd_top/base/1_2_yosys.v
	cat $(TOP_WORK)/results/asap7/abd_top/base/1_2_yosys.v $(UNIT_NETLISTS) > $(TOP_NETLIST)
	$(MAKE) sta UNIT=abd_top ABD_NETLIST=$(TOP_NETLIST)

UNIT ?= abd_top
# The flow tracks the source files but not the headers, so a header newer
# than the elaborated design sends the unit through synthesis again
UNIT_RTLIL = $(WORK)/$(UNIT)/results/asap7/$(UNIT)/base/1_1_yosys_canonicalize.rtlil

synth-unit:
	@if [ -f $(UNIT_RTLIL) ] && [ -n "$$(find $(ROOT)/rtl -name '*.vh' -newer $(UNIT_RTLIL))" ]; then \
	  rm -f $(UNIT_RTLIL); fi
	$(ORFS) WORK_HOME=$(WORK)/$(UNIT) ABD_UNIT=$(UNIT) \
	  $(WORK)/$(UNIT)/$(YOSYS_NETLIST)
	$(MAKE) sta UNIT=$(UNIT)

# One unit after another, and the target fails at the end if any failed
synth-units:
	@failed=""; for unit in $(SYNTH_UNITS); do \
	  $(MAKE) synth-unit UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "synth-units: failed:$$failed"; exit 1; }

# Pre-layout timing at the slow corner
sta:
	cd $(WORK)/$(UNIT) && ABD_UNIT=$(UNIT) FLOW_HOME=$(FLOW_HOME) ABD_NETLIST=$(ABD_NETLIST) \
	  sta -no_init -exit -threads $(CORES) $(ROOT)/syn/sta.tcl > sta_wc.log 2>&1
	@grep -E "^(tns|wns|worst slack|sta:)" $(WORK)/$(UNIT)/sta_wc.log

# Gate-level checks of the netlist from make synth: reset from X in Icarus
# with the platform cell models, then one top-level AXI test in Verilator.
# GATESIM_UNITS picks the unit netlists that stand in for their RTL (abd_top
# for the whole adapter).
CELLS         = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATESIM_AXI   ?= tb_axi_same_id
GATESIM_UNITS ?= abd_top
GATESIM_NETLISTS = $(foreach u,$(GATESIM_UNITS),$(if $(filter abd_top,$(u)),$(TOP_NETLIST),\
                     $(WORK)/$(u)/results/asap7/$(u)/base/1_2_yosys.v))

gatesim: gatesim-reset gatesim-axi

# RTL files whose module no netlist replaces, none for the whole adapter
RTL_SOURCES = $(addprefix $(ROOT)/,$(filter-out +%,$(shell cat $(ROOT)/rtl/abd.f)))
GATESIM_RTL = $(if $(filter abd_top,$(GATESIM_UNITS)),,$(foreach f,$(RTL_SOURCES),\
                $(if $(filter $(basename $(notdir $(f))),$(GATESIM_UNITS)),,$(f))))

gatesim-reset:
	mkdir -p $(WORK)/gatesim
	iverilog -g2012 -I$(ROOT)/rtl -s abd_reset_tb -o $(WORK)/gatesim/reset.vvp \
	  $(ROOT)/syn/gatesim/abd_reset_tb.v $(GATESIM_NETLISTS) $(GATESIM_RTL) \
	  $(wildcard $(CELLS)/*RVT*.v) $(CELLS)/empty.v $(ROOT)/syn/models/fakeram_models.v \
	  2> $(WORK)/gatesim/reset_build.log
	cd $(WORK)/gatesim && vvp -n reset.vvp | tee reset.log
	grep -q "gatesim reset: PASS" $(WORK)/gatesim/reset.log

gatesim-axi:
	rm -rf $(ROOT)/build/gatesim_top
	FLOW_HOME=$(FLOW_HOME) CORES=$(CORES) GATESIM_AXI=$(GATESIM_AXI) \
	  python3 $(ROOT)/syn/gatesim/run_axi.py $(GATESIM_NETLISTS)

# Every unit runs the whole flow and then the sign-off checks, and the
# target fails at the end if any unit failed
PNR_CORES ?= 4
pnr:
	@failed=""; for unit in $(PNR_UNITS); do \
	  log=$(WORK)/$$unit/logs/asap7/$$unit/base/signoff.log; \
	  $(ORFS) WORK_HOME=$(WORK)/$$unit ABD_UNIT=$$unit NUM_CORES=$(PNR_CORES) && \
	  $(ORFS) WORK_HOME=$(WORK)/$$unit ABD_UNIT=$$unit run \
	    RUN_SCRIPT=$(ROOT)/syn/signoff.tcl RUN_LOG_NAME_STEM=signoff && \
	  grep -q "signoff: PASS" $$log || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "pnr: failed:$$failed"; exit 1; }
