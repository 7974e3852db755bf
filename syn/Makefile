# ASAP7 synthesis, timing and layout through the OpenROAD flow
#
#   make -C syn synth                    whole adapter to a netlist, then STA
#   make -C syn synth-unit UNIT=abd_time one unit to a netlist, then STA
#   make -C syn synth-units              every unit in SYNTH_UNITS, one at a time
#   make -C syn gatesim                  gate-level checks of the joined adapter
#   make -C syn gatesim-axi-units        the AXI check once per unit netlist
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

.PHONY: synth synth-unit synth-units sta sta-check gatesim gatesim-reset gatesim-axi gatesim-axi-units \
        gatesim-reset-units pnr

# The whole adapter is built from the unit netlists. The top level is
# synthesized with every unit as a black box and joined to them, so a unit
# that is already up to date is not synthesized again.
TOP_WORK    = $(WORK)/abd_top
TOP_NETLIST = $(TOP_WORK)/abd_top_full.v
TOP_YOSYS   = $(TOP_WORK)/results/asap7/abd_top/base/1_2_yosys.v
UNIT_NETLISTS = $(foreach u,$(SYNTH_UNITS),$(WORK)/$(u)/$(u)_prefixed.v)

# Slang writes every parameter of a unit onto its black-box instance, and
# OpenSTA and Verilator reject them on a netlist module, so the join drops
# them. That is only safe while abd_top overrides no unit parameter.
synth: synth-units
	@! grep -n '#\s*(' $(ROOT)/rtl/abd_top.v || \
	  { echo "synth: abd_top sets unit parameters, which the unit runs do not see"; exit 1; }
	$(ORFS) WORK_HOME=$(TOP_WORK) ABD_UNIT=abd_top SYNTH_BLACKBOXES="$(SYNTH_UNITS)" $(TOP_YOSYS)
	sed -E '/^  abd_\w+ #\($$/,/^  \) u_/{s/^(  abd_\w+) #\($$/\1/p; s/^  \) (u_\w+ \()$$/  \1/p; d}' \
	  $(TOP_YOSYS) > $(TOP_NETLIST)
	cat $(UNIT_NETLISTS) >> $(TOP_NETLIST)
	@twice=$$(sed -n -E 's/^module\s+(\\\S+|[^ (]+).*/\1/p' $(TOP_NETLIST) | sort | uniq -d); \
	  test -z "$$twice" || { echo "synth: modules defined twice:" $$twice; exit 1; }
	$(MAKE) sta UNIT=abd_top ABD_NETLIST=$(TOP_NETLIST)

UNIT ?= abd_top
# The flow tracks the source files but not the headers, so a header newer
# than the elaborated design sends the unit through synthesis again
UNIT_RTLIL = $(WORK)/$(UNIT)/results/asap7/$(UNIT)/base/1_1_yosys_canonicalize.rtlil

# A netlist synthesized with SYNTH_HIERARCHICAL holds the unit's submodules,
# and two units can specialize a wrapper under the same name. The joined
# and gate-level runs read a copy in which every module other than the unit
# itself carries the unit name as a prefix.
#
# Two runs of one unit would write the same folder, so the second waits for
# the first on a lock and then finds the netlist up to date.
synth-unit:
	@if [ -f $(UNIT_RTLIL) ] && [ -n "$$(find $(ROOT)/rtl -name '*.vh' -newer $(UNIT_RTLIL))" ]; then \
	  rm -f $(UNIT_RTLIL); fi
	mkdir -p $(WORK)/$(UNIT)
	flock $(WORK)/$(UNIT)/synth.lock $(ORFS) WORK_HOME=$(WORK)/$(UNIT) ABD_UNIT=$(UNIT) \
	  $(WORK)/$(UNIT)/$(YOSYS_NETLIST)
	sed -E '/^module $(UNIT)\(/! s/^(\s*(module\s+)?\\?)abd_/\1$(UNIT)__abd_/' \
	  $(WORK)/$(UNIT)/$(YOSYS_NETLIST) > $(WORK)/$(UNIT)/$(UNIT)_prefixed.v
	@if [ -z "$$(find $(WORK)/$(UNIT)/$(YOSYS_NETLIST) $(ROOT)/syn/sta.tcl $(ROOT)/syn/abd.sdc \
	       -newer $(STA_LOG) 2>/dev/null)" ] && [ -f $(STA_LOG) ] && $(MAKE) -s sta-check UNIT=$(UNIT); then \
	  echo "synth-unit: $(UNIT) timing is up to date"; \
	else $(MAKE) sta UNIT=$(UNIT); fi

# One unit after another, and the target fails at the end if any failed
synth-units:
	@failed=""; for unit in $(SYNTH_UNITS); do \
	  $(MAKE) synth-unit UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "synth-units: failed:$$failed"; exit 1; }

# Pre-layout timing at the slow corner. The run fails if the report lacks
# one of its summary lines, and the joined adapter also needs one line per
# unit and the worst path between units.
STA_LOG      = $(WORK)/$(UNIT)/sta_wc.log
STA_SECTIONS = "^sta: cells " "^sta: worst setup -?[0-9]" "^worst slack max " "^sta: time "
STA_JOINED   = "^sta: worst crossing setup -?[0-9]" $(foreach u,$(SYNTH_UNITS),"^sta: unit [a-z_]* $(u) cells [1-9]")

sta:
	cd $(WORK)/$(UNIT) && ABD_UNIT=$(UNIT) FLOW_HOME=$(FLOW_HOME) ABD_NETLIST=$(ABD_NETLIST) \
	  /usr/bin/time -f "sta: time %e s, peak memory %M kB" \
	  sta -no_init -exit -threads $(CORES) $(ROOT)/syn/sta.tcl > sta_wc.log 2>&1 || \
	  { grep "^sta:" $(STA_LOG); tail -5 $(STA_LOG); exit 1; }
	$(MAKE) -s sta-check UNIT=$(UNIT) ABD_NETLIST=$(ABD_NETLIST)

sta-check:
	@for line in $(STA_SECTIONS) $(if $(ABD_NETLIST),$(STA_JOINED)); do \
	  grep -q -E "$$line" $(STA_LOG) || { echo "sta: $(UNIT) report has no line $$line"; exit 1; }; \
	done
	@grep -E "^(tns|wns|worst slack|sta:)" $(STA_LOG)

# Gate-level checks of the netlist from make synth: reset from X in Icarus
# with the platform cell models, then one top-level AXI test in Verilator.
# GATESIM_UNITS picks the unit netlists that stand in for their RTL (abd_top
# for the whole adapter).
CELLS         = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATESIM_AXI   ?= tb_axi_same_id
GATESIM_UNITS ?= abd_top
GATESIM_NETLISTS = $(foreach u,$(GATESIM_UNITS),$(if $(filter abd_top,$(u)),$(TOP_NETLIST),\
                     $(WORK)/$(u)/$(u)_prefixed.v))
empty :=
GATESIM_NAME = $(subst $(empty) $(empty),_,$(strip $(GATESIM_UNITS)))
GATESIM_WORK = $(WORK)/gatesim/$(GATESIM_NAME)

gatesim: gatesim-reset gatesim-axi

# RTL files whose module no netlist replaces, none for the whole adapter
RTL_SOURCES = $(addprefix $(ROOT)/,$(filter-out +%,$(shell cat $(ROOT)/rtl/abd.f)))
GATESIM_RTL = $(if $(filter abd_top,$(GATESIM_UNITS)),,$(foreach f,$(RTL_SOURCES),\
                $(if $(filter $(basename $(notdir $(f))),$(GATESIM_UNITS)),,$(f))))

gatesim-reset:
	rm -rf $(GATESIM_WORK) && mkdir -p $(GATESIM_WORK)
	cd $(GATESIM_WORK) && /usr/bin/time -f "gatesim reset: build %e s, peak memory %M kB" \
	  iverilog -g2012 -I$(ROOT)/rtl -s abd_reset_tb -o reset.vvp \
	  $(ROOT)/syn/gatesim/abd_reset_tb.v $(GATESIM_NETLISTS) $(GATESIM_RTL) \
	  $(wildcard $(CELLS)/*RVT*.v) $(CELLS)/empty.v $(ROOT)/syn/models/fakeram_models.v \
	  > reset_build.log 2>&1 || { tail -20 reset_build.log; exit 1; }
	tail -n 1 $(GATESIM_WORK)/reset_build.log
	cd $(GATESIM_WORK) && /usr/bin/time -f "gatesim reset: run %e s, peak memory %M kB" \
	  vvp -n reset.vvp > reset.log 2>&1; tail -n 30 reset.log
	grep -q "gatesim reset: PASS" $(GATESIM_WORK)/reset.log

gatesim-axi:
	FLOW_HOME=$(FLOW_HOME) CORES=$(CORES) GATESIM_AXI=$(GATESIM_AXI) \
	  GATESIM_BUILD=gatesim/$(GATESIM_NAME) \
	  python3 $(ROOT)/syn/gatesim/run_axi.py $(GATESIM_NETLISTS)

# The same checks once per unit netlist, with the rest of both dies as RTL,
# failing at the end if any unit failed
GATESIM_EACH ?= $(SYNTH_UNITS)
gatesim-axi-units gatesim-reset-units:
	@failed=""; for unit in $(GATESIM_EACH); do \
	  $(MAKE) $(@:-units=) GATESIM_UNITS=$$unit || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "$@: failed:$$failed"; exit 1; }

# Every unit runs the whole flow and then the sign-off checks, and the
# target fails at the end if any unit failed
PNR_CORES ?= 4
pnr:
	@failed=""; for unit in $(PNR_UNITS); do \
	  log=$(WORK)/$$unit/logs/asap7/$$unit/base/signoff.log; \
	  mkdir -p $(WORK)/$$unit && /usr/bin/time -o $(WORK)/$$unit/pnr_time.txt -f "pnr: $$unit %e s, peak memory %M kB" \
	    $(ORFS) WORK_HOME=$(WORK)/$$unit ABD_UNIT=$$unit NUM_CORES=$(PNR_CORES) && \
	  $(ORFS) WORK_HOME=$(WORK)/$$unit ABD_UNIT=$$unit run \
	    RUN_SCRIPT=$(ROOT)/syn/signoff.tcl RUN_LOG_NAME_STEM=signoff && \
	  grep -q "signoff: PASS" $$log || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "pnr: failed:$$failed"; exit 1; }
