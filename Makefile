# Milos-GNSS build and test entry points

BUILD    ?= build
BUILDS   := default r1k r2k r4k r16k c32 c12 l10k
TOP      := mls_gnss
PYTHON   ?= python3
JOBS     ?= $(shell nproc)

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/gate.mk
include formal/formal.mk

.PHONY: all lint lint-verilator lint-slang test test-release-seeds test-times coverage elab mutants fft-full recovery recovery-model search-full half-bin-full cl-window-full random-sweep clean

all: lint test elab

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	@set -e; for b in $(BUILDS); do \
	  echo "verilator lint: $$b"; \
	  verilator --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt -F rtl/mls_gnss.f -F rtl/macros/macros.f -F rtl/builds/$$b.f; \
	done

lint-slang:
	@set -e; for b in $(BUILDS); do \
	  echo "slang lint: $$b"; \
	  slang --quiet --top $(TOP) -F rtl/mls_gnss.f -F rtl/macros/macros.f -F rtl/builds/$$b.f; \
	done

# TESTS
# The unit tests, the model checks and every top-level build and test share one pool of JOBS cores.
test:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --build $(BUILD)/test --list dv/tests.txt --top dv/tb/top/tests.txt

# SEEDS OF A RELEASE
# Seeds that make test no longer runs, because the seeds it keeps reach every line, branch and cover
# point that they reach. Each release runs them.
test-release-seeds:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --build $(BUILD)/release-seeds --top dv/tb/top/release_seeds.txt

# TEST TIMES
# Writes the CPU seconds of the top-level tests of the last make test into dv/tb/top/times.txt.
test-times:
	$(PYTHON) dv/run_tests.py --build $(BUILD)/test --top dv/tb/top/tests.txt --save-times

# COVERAGE
# Merges the coverage data that the test runs of make test wrote, so it runs after make test.
coverage:
	$(PYTHON) dv/scripts/coverage.py --data $(BUILD)/test --exclusions dv/cover/exclusions.txt --out $(BUILD)/coverage

# ELABORATION CHECK
elab:
	@set -e; mkdir -p $(BUILD)/elab; for b in $(BUILDS); do \
	  echo "elab: $$b"; \
	  $(ELAB_CMD) $(addprefix --ours ,$(wildcard rtl/macros/*.sv)) -F rtl/mls_gnss.f -F rtl/builds/$$b.f > $(BUILD)/elab/$$b.log 2>&1 || { cat $(BUILD)/elab/$$b.log; exit 1; }; \
	done

# FULL-SIZE FFT TIMING
fft-full:
	BUILD_DIR=$(abspath $(BUILD))/fft-full SIZES=65536 dv/tb/fft/run.sh

# RECOVERY TARGET
recovery:
	DV_OUT=$(abspath $(BUILD))/recovery JOBS=$(JOBS) dv/tb/top/recovery.sh

recovery-model:
	DV_OUT=$(abspath $(BUILD))/recovery-model JOBS=$(JOBS) RECOVERY_MODEL=1 dv/tb/top/recovery.sh

# FULL-SIZE SEARCH TIMING
search-full:
	BUILD_DIR=$(abspath $(BUILD))/search-full dv/tb/search/run.sh

# HALF-BIN PASS ON THE FULL GRID
# A 10 ms dwell on 65,536 points is about 4.2 million cycles, so it runs outside make test.
half-bin-full:
	DV_OUT=$(abspath $(BUILD))/half-bin-full DV_JOBS=2 dv/tb/top/run.sh acq_half_bin_10ms 33 default

# CL JOBS ON A 20 MS DWELL
# Four CL jobs on one 20 ms capture on 1,024 points, about 7.5 million cycles.
cl-window-full:
	DV_OUT=$(abspath $(BUILD))/cl-window-full DV_JOBS=2 dv/tb/top/run.sh acq_cl_window_20ms 38 l10k

# RANDOM MIX SWEEP
# SWEEP_SEEDS seeds of random_mix from 1001 on the r1k build, JOBS at a time, outside make test.
SWEEP_SEEDS ?= 100

random-sweep:
	@out=$(abspath $(BUILD))/random-sweep; \
	DV_OUT=$$out DV_COVERAGE=0 DV_JOBS=2 dv/tb/top/run.sh random_mix 1000 r1k > /dev/null; \
	[ -x $$out/build_r1k/Vtb ] || { echo "random-sweep: no testbench, see $$out/build_r1k/build.log"; exit 1; }; \
	rm -rf $$out/sweep; mkdir -p $$out/sweep; \
	seq 1001 $$((1000 + $(SWEEP_SEEDS))) | xargs -P $(JOBS) -I{} sh -c \
	  "$$out/build_r1k/Vtb random_mix {} +verilator+rand+reset+2 +verilator+seed+{} > $$out/sweep/{}.log 2>&1"; \
	passed=$$(grep -l '^PASS' $$out/sweep/*.log | wc -l); \
	grep -h '^FAIL' $$out/sweep/*.log; \
	echo "random_mix: $$passed passed of $(SWEEP_SEEDS)"; \
	[ $$passed -eq $(SWEEP_SEEDS) ]

# MUTANTS
# MUTANTS_WAIT names a file whose presence marks make test finished, so the rows can run beside it.
MUTANTS_WAIT ?=

mutants:
	DV_COVERAGE=0 $(PYTHON) dv/mutants/run.py --jobs $(JOBS) --build $(BUILD)/mutants --baseline $(BUILD)/test/results.txt \
	  $(if $(MUTANTS_WAIT),--wait-for $(MUTANTS_WAIT))

clean:
	rm -rf $(BUILD)
