# SymbiYosys proofs, one folder per proof
SBY    ?= sby
OUT    ?= ../build/formal
PROOFS := replay credit tags det sideband
TOOLS  := sby yosys yices-smt2

.PHONY: all tools $(PROOFS)

all: $(PROOFS)

tools:
	@for t in $(TOOLS); do \
	  command -v $$t > /dev/null || { echo "formal: $$t not found"; exit 1; }; \
	done

# Tasks of one proof run in turn. sby exits nonzero on a failed, undecided, timed-out or
# broken proof.
$(PROOFS): tools
	@mkdir -p $(OUT)
	cd $@ && $(SBY) -f --sequential --prefix $(abspath $(OUT))/$@ $@.sby
