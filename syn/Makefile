# ASAP7 synthesis, timing and layout through the OpenROAD flow
#
#   make -C syn synth                 whole adapter to a netlist, then STA
#   make -C syn pnr                   layout of each unit in PNR_UNITS
#   make -C syn pnr PNR_UNITS=abd_replay

SHELL     := /bin/bash
FLOW_HOME ?= /opt/orfs/flow
ROOT      := $(abspath $(CURDIR)/..)
WORK      ?= $(ROOT)/build/syn

PNR_UNITS ?= abd_replay abd_packer abd_rxcheck abd_lane_tx abd_lane_rx \
             abd_deskew abd_link abd_credit abd_stream abd_det_tx \
             abd_det_release abd_time abd_regs abd_axi_slave abd_axi_master

ORFS = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk

.PHONY: synth sta pnr

synth:
	$(ORFS) WORK_HOME=$(WORK)/abd_top ABD_UNIT=abd_top synth
	$(MAKE) sta UNIT=abd_top

# Pre-layout timing at the slow corner
UNIT ?= abd_top
sta:
	cd $(WORK)/$(UNIT) && ABD_UNIT=$(UNIT) FLOW_HOME=$(FLOW_HOME) \
	  sta -no_init -exit -threads 4 $(ROOT)/syn/sta.tcl > sta_wc.log 2>&1
	@grep -E "^(tns|wns|worst slack)" $(WORK)/$(UNIT)/sta_wc.log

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
