# SYNTHESIS
SYN := gatesyn

# Design read for latches, loops, undriven and multiply driven nets: top, Build value, file list
SYN_ELAB = $(SYN) lint --rules chip --no-latches --top $(1) -GBuild=$(2) -f $(3)

# SIMULATION
SIM := poppy

# Takes Verilator's options and C++ harnesses
SIM_VERILATE := $(SIM) verilate

# Unit testbench run, with the fields filled in by the test runner
SIM_UNIT := $(SIM) sim -f {filelist} --top {top} --seed {seed} +seed={seed}

TEAM_TOOLS := $(SYN) $(SIM)
