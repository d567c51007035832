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
MUTANT_UNITS := dpwm vloop link enum lock share seq regs prot top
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

# LAYOUT, full-size die through the stock flow at the slow and fast corners
# Synthesis runs again here with its stages kept for the equivalence check.
PNR_DIR := $(abspath $(BUILD))/pnr
PNR_RESULTS := $(PNR_DIR)/results/asap7/kvr_top/base
PNR_VARS = DESIGN_CONFIG=$(abspath pnr/config.mk) WORK_HOME=$(PNR_DIR) \
  SYNTH_NETLIST_FILES=$(PNR_DIR)/synth/kvr_top.v
PNR_NETLIST := $(PNR_RESULTS)/6_final.v
SYNTH_NETLIST := $(PNR_DIR)/synth/kvr_top.v

.PHONY: pnr equiv gates

pnr:
	@rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)/synth
	@echo "pnr: synthesis"
	@$(PNR_SYNTH_RUN) -top kvr_top -f $(TOP_F) -sdc syn/kvr_top.sdc -reset rst_n -out $(PNR_DIR)/synth \
	  -stages $(PNR_DIR)/synth/stages $(SYNTH_PARAMS) > $(PNR_DIR)/synth/synth.log 2>&1 \
	  || (tail -n 20 $(PNR_DIR)/synth/synth.log; exit 1)
	@echo "pnr: floorplan, placement, clock tree, routing"
	@$(PNR_FLOW) $(PNR_VARS) > $(PNR_DIR)/flow.log 2>&1 || (tail -n 30 $(PNR_DIR)/flow.log; exit 1)
	@echo "pnr: timing per corner and routing check"
	@$(PNR_FLOW) $(PNR_VARS) run RUN_SCRIPT=$(abspath pnr/signoff.tcl) SIGNOFF_REPORT=$(PNR_DIR)/signoff.rpt \
	  > $(PNR_DIR)/signoff.log 2>&1 || (tail -n 30 $(PNR_DIR)/signoff.log; exit 1)
	@$(PY) pnr/pnr_report.py $(PNR_DIR)

# EQUIVALENCE, routed netlist against the RTL
EQUIV_DIR := $(PNR_DIR)/equiv
EQUIV_PARAMS := -G PHASES_PER_DIE=4 -G MAX_DIES=8 -G DITHER_BITS=4

equiv:
	@test -f $(PNR_NETLIST) || (echo "equiv: no routed netlist, run make pnr"; exit 1)
	@test -d $(PNR_DIR)/synth/stages || (echo "equiv: no synthesis stages, run make pnr"; exit 1)
	@rm -rf $(EQUIV_DIR) && mkdir -p $(EQUIV_DIR)/in
	@cp $(PNR_NETLIST) $(EQUIV_DIR)/in/netlist.v
	@cp -r $(PNR_DIR)/synth/stages $(EQUIV_DIR)/in/stages
	@$(EQUIV_REF) --top kvr_top -f $(TOP_F) $(EQUIV_PARAMS) -o $(EQUIV_DIR)/in/ref.v \
	  --findings $(EQUIV_DIR)/findings.txt > $(EQUIV_DIR)/ref.log 2>&1 || (tail -n 20 $(EQUIV_DIR)/ref.log; exit 1)
	@$(EQUIV_JOB) $(EQUIV_DIR) kvr_top clk $(EQUIV_THREADS) $(SYNTH_LIBS)
	@echo "equiv: routed netlist against the RTL"
	@cd $(EQUIV_DIR) && $(EQUIV_RUN) > run.log 2>&1; code=$$?; tail -n 3 run.log; \
	  if [ $$code -eq 0 ]; then echo "equiv: PASS"; else echo "equiv: FAIL (exit $$code)"; exit 1; fi

# GATE LEVEL, the synthesized and routed netlists in the event simulator
# Each netlist's top is renamed so that dv/gates/kvr_top.sv can stand in for
# the RTL top with the testbenches' parameters.
GATES_DIR := $(PNR_DIR)/gates
GATES_TESTS := tb_die_flow tb_gates_reset

gates:
	@test -f $(SYNTH_NETLIST) || (echo "gates: no synthesized netlist, run make pnr"; exit 1)
	@test -f $(PNR_NETLIST) || (echo "gates: no routed netlist, run make pnr"; exit 1)
	@rm -rf $(GATES_DIR) && mkdir -p $(GATES_DIR)
	@set -e; fail=0; for net in synth:$(SYNTH_NETLIST) routed:$(PNR_NETLIST); do \
	  name=$${net%%:*}; file=$${net#*:}; \
	  sed 's/^module kvr_top *(/module kvr_top_netlist (/' $$file > $(GATES_DIR)/$$name.v; \
	  grep -q '^module kvr_top_netlist (' $(GATES_DIR)/$$name.v || { echo "gates: no kvr_top in $$file"; exit 1; }; \
	  for test in $(GATES_TESTS); do \
	    case $$test in \
	      tb_die_flow) args="-f dv/tests/tb_die.f --top tb_die --seed 1 +seed=1 +scenario=flow";; \
	      tb_gates_reset) args="dv/gates/tb_gates_reset.sv --top tb_gates_reset --seed 1";; \
	    esac; \
	    log=$(GATES_DIR)/$$name.$$test.log; \
	    if $(GATE_SIM_CMD) +incdir+rtl/include $(GATES_DIR)/$$name.v dv/gates/kvr_top.sv $$args > $$log 2>&1 \
	        && grep -q "TEST PASSED" $$log && ! grep -q "TEST FAILED" $$log; then \
	      echo "gates: $$name $$test PASS ($$(grep '^RESULT' $$log))"; \
	    else echo "gates: $$name $$test FAIL, see $$log"; fail=1; fi; \
	  done; \
	done; exit $$fail
