# Tool commands of the flow. Only this folder names the team's tools.

GATESYN  ?= gatesyn
SIMULATOR ?= poppy
EQCHECK  ?= eqcheck
ROUTER   ?= laypnr

# Synthesis reader: the whole design, no latch but the clock gate, no loop, no undriven or doubly driven net.
ELAB_CMD = $(GATESYN) lint --top $(TOP) --rules chip --no-latches --blackbox mls_clock_gate

.PHONY: tools-check
tools-check:
	@for t in $(GATESYN) verilator slang; do command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done

# FORMAL HARNESSES IN THE SIMULATOR
# Runs the concurrent form of every proof property on random legal traffic.
FORMAL_SIM_SEEDS ?= 1 2

.PHONY: formal-sim
formal-sim:
	@set -e; for p in $(FORMAL_PROOFS); do \
	  top=$$(basename formal/$$p/*_prove_tb.sv .sv); \
	  for s in $(FORMAL_SIM_SEEDS); do \
	    echo "formal-sim: $$p seed $$s"; \
	    $(SIMULATOR) sim -F formal/$$p/sim.f --top $$top --seed $$s; \
	  done; \
	done
