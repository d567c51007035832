# Compiler settings of the simulator's test builds, read after the generated makefile

# DESIGN AND RUNTIME
OPT_FAST := -O1
OPT_SLOW := -O0
OPT_GLOBAL := -O1

# LARGE FILES
# A testbench's tasks are inlined into its initial blocks, which gives the stack,
# die and sequencer testbenches one function of 100,000 to 200,000 lines. Its file
# took most of a build at -O1, while the runs spend their time in the design, so a
# file over 5 MB is compiled unoptimized. The precompiled header is built at -O1
# and the compiler rejects it at another level, so these files read the plain header.
LARGE := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +5M -printf '%f '))
$(LARGE): OPT_FAST := -O0
$(LARGE): VK_PCH_I_FAST := -include $(VM_PREFIX)__pch.h
