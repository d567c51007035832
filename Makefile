# Keynsham-VR build and verification targets. Tool commands are in tools/.

include tools/flow.mk

BUILD ?= build
TOP_F := rtl/kvr_top.f
TEST_SELECT ?=
PY ?= python3
JOBS ?= $(shell nproc)

# Verilator builds share their runtime objects through ccache when it is there
export OBJCACHE ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

.PHONY: all ci lint test sweep elab model formal formal-long synth mutants coverage clean

all: lint test elab

# LINT: each shipped build
LINT_BUILDS := 4_8_4 1_8_0 4_1_4 2_4_2
lint:
	@set -e; for b in $(LINT_BUILDS); do \
	  p=$${b%%_*}; r=$${b#*_}; d=$${r%%_*}; t=$${r#*_}; \
	  echo "lint PHASES_PER_DIE=$$p MAX_DIES=$$d DITHER_BITS=$$t"; \
	  verilator --lint-only -Wall -Wno-DECLFILENAME rtl/lint.vlt -f $(TOP_F) --top-module kvr_top \
	    -GPHASES_PER_DIE=$$p -GMAX_DIES=$$d -GDITHER_BITS=$$t; \
	  slang -q -f $(TOP_F) --top kvr_top -GPHASES_PER_DIE=$$p -GMAX_DIES=$$d -GDITHER_BITS=$$t; \
	done
	@echo "lint: all builds clean"

# TESTS, every list in both simulators unless a line names one, with coverage from the Verilator runs
TEST_RESULTS := $(BUILD)/test/results.tsv
TEST_SOURCES := $(wildcard rtl/*.v rtl/*.f rtl/include/*.vh dv/bfm/*.sv dv/checkers/*.sv formal/*.sv \
  dv/tests/*.sv dv/tests/*.svh dv/tests/*.f dv/tests/*.list dv/tests/cases/* sw/*.h) dv/tests/known_failures.txt dv/run_tests.py dv/verilator.mk

test:
	$(PY) -m pytest -q -p no:cacheprovider dv/model
	$(PY) dv/tests/check_regs_header.py
	$(PY) dv/run_tests.py --build $(BUILD)/test --jobs $(JOBS) $(TEST_SELECT)

# make coverage alone runs the tests first when a source is newer than their results
$(TEST_RESULTS): $(TEST_SOURCES)
	$(MAKE) test

# Longer runs, outside CI
sweep:
	$(PY) dv/run_tests.py --build $(BUILD)/sweep --jobs $(JOBS) --list 'dv/tests/sweep/*.list' $(TEST_SELECT)

elab:
	@mkdir -p $(BUILD)/elab
	$(ELAB_CMD) --top kvr_top -f $(TOP_F) > $(BUILD)/elab/elab.log 2>&1 || (cat $(BUILD)/elab/elab.log; exit 1)
	@tail -n 3 $(BUILD)/elab/elab.log

model:
	$(MAKE) -C model -j 2

# COVERAGE, line and branch in Verilator with the checkers' cover points, from make test's runs
coverage: $(TEST_RESULTS)
	$(PY) dv/coverage.py --tests $(BUILD)/test --build $(BUILD)/coverage $(TEST_SELECT)

# MUTANTS, deliberate one-line faults run on copies of the RTL
MUTANT_UNITS := dpwm vloop link enum lock share seq regs prot
mutants:
	$(PY) dv/mutants/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS) $(MUTANT_UNITS)

# FORMAL, proofs of enumeration at three dies, the short tasks in CI and the deep ones outside
FORMAL_TASKS := start ring lose reset
FORMAL_LONG_TASKS := start_long faults_long reelect reelect_lose unique
formal:
	@mkdir -p $(BUILD)/formal
	cd formal && TMPDIR=/tmp sby -f -j 3 --prefix $(abspath $(BUILD))/formal/kvr_enum kvr_enum.sby $(FORMAL_TASKS)

formal-long:
	@mkdir -p $(BUILD)/formal
	cd formal && TMPDIR=/tmp sby -f -j 3 --prefix $(abspath $(BUILD))/formal/kvr_enum kvr_enum.sby $(FORMAL_LONG_TASKS)

clean:
	rm -rf $(BUILD)

# CONTINUOUS INTEGRATION, the README's test command
# Its steps run in order even under make -j, because coverage reads the test run's results.
.NOTPARALLEL: ci
ci: lint elab test coverage formal mutants

# SYNTHESIS, full-size die at the slow corner
SYNTH_DIR := $(BUILD)/synth
SYNTH_PARAMS := -param PHASES_PER_DIE=4 -param MAX_DIES=8 -param DITHER_BITS=4

synth:
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@$(SYNTH_RUN) -top kvr_top -f $(TOP_F) -sdc syn/kvr_top.sdc -reset rst_n -out $(SYNTH_DIR) $(SYNTH_PARAMS) \
	  > $(SYNTH_DIR)/synth.log 2>&1 || (tail -n 20 $(SYNTH_DIR)/synth.log; exit 1)
	@$(SYNTH_CHECK) $(SYNTH_DIR)
