# SYNTHESIS
# Included by the top-level Makefile after tools.mk. Each build is synthesized
# flat at the ASAP7 slow corner against syn/mls_gnss.sdc, into $(BUILD)/synth.

SYNTH_THREADS ?= $(JOBS)

# Builds from so many seeds, keeping the best by the layout estimate (FLOW-047 in the log).
# The netlist of the gate-level runs (tools/gate.mk) is built once, from the default seed.
SYNTH_TRIES ?= 3

# Any array over 4,096 bits must go through a RAM wrapper.
SYNTH_MEMORY_BITS ?= 4096

SYNTH_DIR = $(abspath $(BUILD))/synth

.PHONY: synth synth-reduced

# $(1) is the build name under rtl/builds
define SYNTH_RUN
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(SYNTH_DIR)/$(1)
	@mkdir -p $(SYNTH_DIR)/$(1)
	@echo "synth: $(1) into $(SYNTH_DIR)/$(1)"
	@$(GATESYN) tools/synth.tcl $(CURDIR) $(1) $(SYNTH_DIR)/$(1) $(SYNTH_THREADS) $(SYNTH_MEMORY_BITS) $(SYNTH_TRIES) \
	  > $(SYNTH_DIR)/$(1)/synth.log 2>&1 || { tail -n 40 $(SYNTH_DIR)/$(1)/synth.log; echo "synth: $(1) failed"; exit 1; }
	@bash tools/synth_check.sh $(SYNTH_DIR)/$(1)
endef

synth:
	$(call SYNTH_RUN,default)

synth-reduced:
	$(call SYNTH_RUN,r16k)
