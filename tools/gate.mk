# GATE-LEVEL TESTS
# Included by the top-level Makefile after tools.mk and pnr.mk. The targets are
# listed in dv/tb/gate/tests.txt, and gate-sim runs them all.

GATE_DIR   = $(abspath $(BUILD))/gate
GATE_BUILD ?= r1k
GATE_TEST  ?= track_l1c
GATE_SEED  ?= 16
GATE_TOP_TEST ?= acq_l2c_cm
GATE_TOP_SEED ?= 8
GATE_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_FE    = $(PNR_DIR)/flow/results/asap7/mls_fe_port/fe/6_final.v

.PHONY: gate-sim gate-synth gate-top gate-top-fe gate-reset

# A failing target marked known is reported and does not fail the run.
gate-sim:
	@status=0; while read -r target rest; do \
	  case "$$target" in ""|"#"*) continue ;; esac; \
	  if $(MAKE) --no-print-directory $$target; then echo "PASS $$target"; \
	  elif echo "$$rest" | grep -qw known; then echo "KNOWN ISSUE $$target"; \
	  else echo "FAIL $$target"; status=1; fi; \
	done < dv/tb/gate/tests.txt; exit $$status

gate-synth:
	@test -n "$$FLOW_HOME" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(GATE_DIR)/synth
	@mkdir -p $(GATE_DIR)/synth
	@echo "gate: synthesis of $(GATE_BUILD) into $(GATE_DIR)/synth"
	@$(GATESYN) tools/synth.tcl $(CURDIR) $(GATE_BUILD) $(GATE_DIR)/synth $(JOBS) $(SYNTH_MEMORY_BITS) \
	  > $(GATE_DIR)/synth/synth.log 2>&1 || { tail -n 30 $(GATE_DIR)/synth/synth.log; echo "gate: synthesis failed"; exit 1; }

# The whole synthesized block, built by poppy verilate with the harness of the
# RTL tests. Verilator's front end was stopped on the r1k netlist at 10 GB, and
# poppy needs about 7 GB. The run is capped and is the first process the
# kernel kills when memory runs short, so the other jobs on the machine keep
# theirs. The netlist runs about 400 cycles per CPU second, so the test is the
# acquisition job (114,000 cycles) and not track_l1c (1,350,000).
GATE_TOP_BUILD  ?= $(SIMULATOR) verilate
GATE_TOP_FLAGS  ?=
GATE_TOP_MEMORY ?= 16000000 # kB of address space

gate-top: gate-synth
	echo 1000 > /proc/self/oom_score_adj; ulimit -v $(GATE_TOP_MEMORY); \
	DV_OUT=$(GATE_DIR)/top DV_JOBS=1 DV_VERILATOR="$(GATE_TOP_BUILD)" DV_GATE_FLAGS="$(GATE_TOP_FLAGS)" \
	  dv/tb/gate/run.sh $(GATE_DIR)/synth/$(TOP).v $(GATE_TOP_TEST) $(GATE_TOP_SEED) $(GATE_BUILD)

# The routed front-end port (make pnr-fe) in both bands, beside the RTL of the
# other units. Its parameters are those of the r1k build.
gate-top-fe:
	DV_OUT=$(GATE_DIR)/top-fe DV_JOBS=2 dv/tb/gate/run.sh $(GATE_FE) $(GATE_TEST) $(GATE_SEED) $(GATE_BUILD) mls_fe_port

# The sequential cells are the library's own four-state models here, so every
# flip-flop starts unknown.
gate-reset: $(if $(wildcard $(GATE_DIR)/synth/$(TOP).v),,gate-synth)
	@mkdir -p $(GATE_DIR)/reset
	@cd $(GATE_DIR)/reset && $(SIMULATOR) sim -nospecify --top mls_gate_reset_tb --seed 1 \
	  $(CURDIR)/rtl/pkg/mls_axi_pkg.sv $(CURDIR)/dv/tb/gate/mls_gate_reset_tb.sv $(GATE_DIR)/synth/$(TOP).v \
	  $(GATE_CELLS)/asap7sc7p5t_AO_RVT_TT_201020.v $(GATE_CELLS)/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
	  $(GATE_CELLS)/asap7sc7p5t_OA_RVT_TT_201020.v $(GATE_CELLS)/asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
	  $(GATE_CELLS)/asap7sc7p5t_SEQ_RVT_TT_220101.v $(GATE_CELLS)/empty.v \
	  -F $(CURDIR)/rtl/macros/macros.f > $(GATE_DIR)/reset/sim.log 2>&1 \
	  || { grep -m 5 "ERROR" $(GATE_DIR)/reset/sim.log; tail -n 1 $(GATE_DIR)/reset/sim.log; echo "gate: reset from unknown state failed"; exit 1; }
	@tail -n 1 $(GATE_DIR)/reset/sim.log
	@grep -q "^PASS gate reset" $(GATE_DIR)/reset/sim.log || { echo "gate: reset from unknown state failed"; exit 1; }
