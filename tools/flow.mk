# Tool commands of the flow. The rest of the build names only these variables.

# SIMULATION
SIM_CMD := poppy sim
SIM_LINT_CMD := poppy sim --lint-only

# SYNTHESIS, ELABORATION CHECK, EQUIVALENCE, PLACE AND ROUTE
SYNTH_CMD := gatesyn
ELAB_CMD := gatesyn lint --rules chip --no-latches
EQUIV_CMD := eqcheck
PNR_EXE := /usr/local/bin/laypnr

export SIM_CMD
