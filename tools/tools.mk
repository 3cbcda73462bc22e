# Commands of the synthesis and simulation tools, included by the Makefile.

GATESYN ?= gatesyn
POPPY ?= poppy

# Simulator of make test and make mutants, run through sim_cocotb.sh
SIM ?= poppy

# Synthesis lint of one build: no latch, no loop, no undriven or multiply driven net.
# $(1) build name, $(2) parameter assignments, $(3) top, $(4) file list
define elab_check
mkdir -p $(BUILD)/elab/$(1) && \
$(GATESYN) lint --top $(3) --rules chip --no-latches \
  $(foreach p,$(2),-G $(p)) -F $(4) >$(BUILD)/elab/$(1)/lint.log 2>&1 \
  || { cat $(BUILD)/elab/$(1)/lint.log; false; }
endef

.PHONY: check-tools
check-tools:
	@for tool in $(GATESYN) $(POPPY); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

include $(dir $(lastword $(MAKEFILE_LIST)))synth.mk
include $(dir $(lastword $(MAKEFILE_LIST)))layout.mk
