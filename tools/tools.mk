# SYNTHESIS
SYN := gatesyn

# Design read for latches, loops, undriven and multiply driven nets: top, Build value, file list.
# The clock gate wrapper holds the one intended latch, so it is read as a black box. The RAM
# macros are black boxes too, declared by their simulation models from the Makefile's MACRO_LIST,
# which are trusted and not judged.
SYN_GATE_WRAPPER := rmr_clock_gate
SYN_MACRO_MODELS = $(shell cat $(MACRO_LIST))
SYN_ELAB = $(SYN) lint --rules chip --no-latches --blackbox $(SYN_GATE_WRAPPER) \
  $(foreach model,$(SYN_MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model)))) \
  --top $(1) -GBuild=$(2) -f $(3)

# Netlist, reports and figures of one build: top, Build value, file list, output folder.
# Libraries, cells barred from use, the clock gate cell, constraints, path groups and reset come
# from the Makefile.
SYN_SCRIPT := tools/synth.tcl
SYN_RUN = $(SYN) $(SYN_SCRIPT) top $(1) params Build=$(2) files $(3) out $(4) \
  libs "$(SYN_LIBS)" dont_use "$(SYN_DONT_USE)" clock_gate "$(SYN_CLOCK_GATE)" \
  sdc $(SYN_SDC) groups $(SYN_GROUPS) reset $(SYN_RESET) threads $(NPROC)

# SIMULATION
SIM := poppy

# Takes Verilator's options and C++ harnesses
SIM_VERILATE := $(SIM) verilate

# Unit testbench run, with the fields filled in by the test runner
SIM_UNIT := $(SIM) sim -f {filelist} --top {top} --seed {seed} +seed={seed}

TEAM_TOOLS := $(SYN) $(SIM)
