# GATE-LEVEL TESTS
# Included by the top-level Makefile after tools.mk. One build is synthesized
# flat, then one top-level test runs on its netlist in Verilator, and the
# netlist is reset from unknown state in the four-state simulator.

GATE_DIR   = $(abspath $(BUILD))/gate
GATE_BUILD ?= r1k
GATE_TEST  ?= track_l1c
GATE_SEED  ?= 16
GATE_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell

.PHONY: gate-sim gate-synth gate-top gate-reset

gate-sim: gate-top gate-reset

gate-synth:
	@test -n "$$FLOW_HOME" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(GATE_DIR)/synth
	@mkdir -p $(GATE_DIR)/synth
	@echo "gate: synthesis of $(GATE_BUILD) into $(GATE_DIR)/synth"
	@$(GATESYN) tools/synth.tcl $(CURDIR) $(GATE_BUILD) $(GATE_DIR)/synth $(JOBS) $(SYNTH_MEMORY_BITS) \
	  > $(GATE_DIR)/synth/synth.log 2>&1 || { tail -n 30 $(GATE_DIR)/synth/synth.log; echo "gate: synthesis failed"; exit 1; }

gate-top: gate-synth
	DV_OUT=$(GATE_DIR)/top DV_JOBS=2 dv/tb/gate/run.sh $(GATE_DIR)/synth/$(TOP).v $(GATE_TEST) $(GATE_SEED) $(GATE_BUILD)

# The sequential cells are the library's own four-state models here, so every
# flip-flop starts unknown.
gate-reset: gate-synth
	@mkdir -p $(GATE_DIR)/reset
	cd $(GATE_DIR)/reset && $(SIMULATOR) sim -nospecify --top mls_gate_reset_tb --seed 1 \
	  $(CURDIR)/rtl/pkg/mls_axi_pkg.sv $(CURDIR)/dv/tb/gate/mls_gate_reset_tb.sv $(GATE_DIR)/synth/$(TOP).v \
	  $(GATE_CELLS)/asap7sc7p5t_AO_RVT_TT_201020.v $(GATE_CELLS)/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
	  $(GATE_CELLS)/asap7sc7p5t_OA_RVT_TT_201020.v $(GATE_CELLS)/asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
	  $(GATE_CELLS)/asap7sc7p5t_SEQ_RVT_TT_220101.v $(GATE_CELLS)/empty.v \
	  -F $(CURDIR)/rtl/macros/macros.f > $(GATE_DIR)/reset/sim.log 2>&1 \
	  || { tail -n 30 $(GATE_DIR)/reset/sim.log; echo "gate: reset from unknown state failed"; exit 1; }
	@tail -n 1 $(GATE_DIR)/reset/sim.log
	@grep -q "^PASS gate reset" $(GATE_DIR)/reset/sim.log || { echo "gate: reset from unknown state failed"; exit 1; }
