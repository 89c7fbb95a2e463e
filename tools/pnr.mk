# LAYOUT
# Included by the top-level Makefile after tools.mk. Each unit of the default
# build is synthesized, placed and routed on its own under the stock flow, from
# syn/pnr/config.mk and syn/pnr/constraint.sdc, into $(BUILD)/pnr.

include syn/pnr/config.mk

PNR_DIR    = $(abspath $(BUILD))/pnr
PNR_CORES ?= 3
ROUTER_EXE = $(shell command -v $(ROUTER))
# The hook goes through the environment, where the flow's scripts look for it.
PNR_FLOW   = POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_align.tcl \
             $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
             WORK_HOME=$(PNR_DIR)/flow OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(PNR_CORES)

.PHONY: pnr equiv pnr-check $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-synth-,$(PNR_UNITS)) \
        $(addprefix pnr-flow-,$(PNR_UNITS)) $(addprefix pnr-corners-,$(PNR_UNITS)) $(addprefix equiv-,$(PNR_UNITS))

pnr: $(addprefix pnr-,$(PNR_UNITS))

equiv: $(addprefix equiv-,$(PNR_UNITS))

# $(1) is the unit
define PNR_UNIT_RULES
pnr-$(1): pnr-flow-$(1)
	@$(MAKE) --no-print-directory pnr-corners-$(1)

pnr-synth-$(1):
	@test -n "$$$$FLOW_HOME" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_DIR)/syn/$(1)
	@mkdir -p $(PNR_DIR)/syn/$(1)/ref
	@echo "pnr: synthesis of $(1) ($(PNR_TOP_$(1)))"
	@$(GATESYN) tools/pnr_synth.tcl $(CURDIR) $(PNR_TOP_$(1)) "$(PNR_PARAMS_$(1))" $(PNR_DIR)/syn/$(1) $(PNR_CORES) \
	  $(CURDIR)/syn/pnr/constraint.sdc > $(PNR_DIR)/syn/$(1)/synth.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/syn/$(1)/synth.log; echo "pnr: synthesis of $(1) failed"; exit 1; }

pnr-flow-$(1): pnr-synth-$(1)
	@test -n "$(ROUTER_EXE)" || { echo "pnr: $(ROUTER) is not on PATH"; exit 1; }
	@for stage in logs objects reports results; do rm -rf $(PNR_DIR)/flow/$$$$stage/asap7/$(PNR_TOP_$(1))/$(1); done
	@echo "pnr: layout of $(1), log in $(PNR_DIR)/flow-$(1).log"
	@$(PNR_FLOW) UNIT=$(1) FLOW_VARIANT=$(1) PNR_NETLIST=$(PNR_DIR)/syn/$(1)/$(PNR_TOP_$(1)).v finish \
	  > $(PNR_DIR)/flow-$(1).log 2>&1 || { tail -n 30 $(PNR_DIR)/flow-$(1).log; echo "pnr: layout of $(1) failed"; exit 1; }

# Times the finished layout at each corner on its own and checks it
pnr-corners-$(1):
	@for corner in $(PNR_CORNERS); do \
	  $(PNR_FLOW) UNIT=$(1) FLOW_VARIANT=$(1) CORNERS=$$$$corner run RUN_SCRIPT=$(CURDIR)/syn/pnr/corners.tcl \
	    RUN_LOG_NAME_STEM=6_corners_$$$$corner > $(PNR_DIR)/corners-$(1)-$$$$corner.log 2>&1 \
	    || { tail -n 30 $(PNR_DIR)/corners-$(1)-$$$$corner.log; echo "pnr: $$$$corner timing of $(1) failed"; exit 1; }; \
	done
	@$(PYTHON) syn/pnr/check.py $(PNR_DIR)/flow $(PNR_TOP_$(1)) $(1)

equiv-$(1):
	@bash tools/equiv.sh $(1) $(PNR_TOP_$(1)) $(PNR_DIR)/syn/$(1) \
	  $(PNR_DIR)/flow/results/asap7/$(PNR_TOP_$(1))/$(1)/6_final.v $(PNR_DIR)/equiv/$(1)
endef

$(foreach unit,$(PNR_UNITS),$(eval $(call PNR_UNIT_RULES,$(unit))))

# Checks the finished layouts without running them again
pnr-check:
	@status=0; $(foreach unit,$(PNR_UNITS),$(PYTHON) syn/pnr/check.py $(PNR_DIR)/flow $(PNR_TOP_$(unit)) $(unit) || status=1;) exit $$status
