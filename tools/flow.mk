# Tool commands of the flow. The rest of the build names only these variables.

# SIMULATION
# The first error ends a run, as it does in Verilator, so a failing test stops early.
SIM_CMD := poppy sim --stop-after-errors 1
SIM_LINT_CMD := poppy sim --lint-only

# SYNTHESIS, ELABORATION CHECK, EQUIVALENCE, PLACE AND ROUTE
SYNTH_CMD := gatesyn
ELAB_CMD := gatesyn lint --rules chip --no-latches
EQUIV_CMD := eqcheck
PNR_EXE := /usr/local/bin/laypnr

export SIM_CMD SIM_LINT_CMD

# SYNTHESIS SETTINGS
# The stock flow's slow corner on the primary threshold voltage (RVT), with
# its dont-use list, tie cells and wire values. Libraries are read gzipped.
SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR := $(SYNTH_PLATFORM)/lib/NLDM
export SYNTH_LIBS := $(addprefix $(SYNTH_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
export SYNTH_LEFS := $(SYNTH_PLATFORM)/lef/asap7_tech_1x_201209.lef \
  $(SYNTH_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef
export SYNTH_RC := $(SYNTH_PLATFORM)/setRC.tcl
export SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
export SYNTH_TIE_HIGH := TIEHIx1_ASAP7_75t_R H
export SYNTH_TIE_LOW := TIELOx1_ASAP7_75t_R L
export SYNTH_PORT_BUFFER := BUFx2_ASAP7_75t_R
export SYNTH_THREADS ?= $(shell nproc)

# SYNTHESIS RUN AND CHECK
SYNTH_RUN = $(SYNTH_CMD) tools/synth.tcl
SYNTH_CHECK = $(PY) tools/synth_check.py

# PLACE AND ROUTE
# The stock flow runs on laypnr, with gatesyn's netlist in place of its own synthesis.
PNR_CORES ?= 4
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES)
PNR_SYNTH_RUN = SYNTH_THREADS=$(PNR_CORES) $(SYNTH_RUN)

# EQUIVALENCE
# gatesyn writes the word-level reference, and equiv_job.sh the job for eqcheck,
# which takes inputs only from a folder below the one it runs in.
EQUIV_REF = $(SYNTH_CMD) ref
EQUIV_JOB = sh tools/equiv_job.sh
EQUIV_RUN = $(EQUIV_CMD) --config job.yaml
EQUIV_THREADS ?= 4

# GATE-LEVEL SIMULATION
# Poppy runs the netlist from x on the kit's functional cell models, without
# their timing checks. empty.v holds the tap and fill cells.
GATE_CELL_DIR := $(SYNTH_PLATFORM)/verilog/stdcell
GATE_CELLS := $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(GATE_CELL_DIR)/empty.v
GATE_SIM_CMD = $(SIM_CMD) -nospecify $(GATE_CELLS)
