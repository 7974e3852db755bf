# SymbiYosys proofs, one folder per proof
SBY    ?= sby
OUT    ?= ../build/formal
PROOFS := replay credit tags det sideband
TOOLS  := sby yosys yices-smt2

# One target per task of every proof, so that make -j runs the tasks side by side
tasks_of = $(shell sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^ *$$/d;s/ .*//;p}' $(1)/$(1).sby)
TASKS := $(foreach proof,$(PROOFS),$(addprefix $(proof)_,$(call tasks_of,$(proof))))

# make starts the targets in the order given, so the longest tasks go first
SLOW  := replay_wrap det_wait replay_bmc replay_cover
TASKS := $(SLOW) $(filter-out $(SLOW),$(TASKS))

.PHONY: all tools $(PROOFS) $(TASKS)

all: $(TASKS)

tools:
	@for t in $(TOOLS); do \
	  command -v $$t > /dev/null || { echo "formal: $$t not found"; exit 1; }; \
	done

$(foreach proof,$(PROOFS),$(eval $(proof): $(filter $(proof)_%,$(TASKS))))

proof = $(firstword $(subst _, ,$@))
task  = $(lastword $(subst _, ,$@))

# Each task gets a folder of its own, status database included, because tasks of one proof
# that share a prefix can fail on its lock when run side by side. sby exits nonzero on a
# failed, undecided, timed-out or broken proof.
$(TASKS): tools
	@mkdir -p $(OUT)
	cd $(proof) && $(SBY) -f -d $(abspath $(OUT))/$@ $(proof).sby $(task)
