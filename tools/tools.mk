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
