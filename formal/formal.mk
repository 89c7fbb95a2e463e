# FORMAL PROOFS
# Each proof folder holds NAME.sby with the tasks prove and cover. A proof passes only
# when every task has left its PASS marker, so an undecided or missing run fails.

FORMAL_PROOFS ?= cdc_fifo jobq dma_rings lane_fifo loop_queue regs_axil lane_slots snapshot loop_fsm code_busy \
                 verify_target jump_bound handover_target
FORMAL_TASKS  := prove cover
FORMAL_BUILD   = $(abspath $(BUILD))/formal
SBY           ?= sby

.PHONY: formal formal-tools $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs passed"

formal-tools:
	@for t in $(SBY) yosys yosys-smtbmc yices-smt2 bitwuzla boolector btormc yosys-abc; do \
	  command -v $$t >/dev/null || { echo "formal: missing tool $$t"; exit 1; }; \
	done

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%: formal-tools
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(addprefix $(FORMAL_BUILD)/$*_,$(FORMAL_TASKS))
	@cd formal/$* && $(SBY) -f --prefix $(FORMAL_BUILD)/$* $*.sby $(FORMAL_TASKS) \
	  > $(FORMAL_BUILD)/$*.log 2>&1 || { tail -n 30 $(FORMAL_BUILD)/$*.log; echo "formal: $* failed"; exit 1; }
	@for task in $(FORMAL_TASKS); do \
	  test -f $(FORMAL_BUILD)/$*_$$task/PASS || { tail -n 30 $(FORMAL_BUILD)/$*.log; echo "formal: $* $$task did not pass"; exit 1; }; \
	done
	@echo "formal: $* passed"
