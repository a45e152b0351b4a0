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
# SYN_SEED other than 0 draws another order of the gates in synthesis; make synth uses 0.
SYN_SEED ?= 0
SYN_RUN = $(SYN) $(SYN_SCRIPT) top $(1) params Build=$(2) files $(3) out $(4) seed $(SYN_SEED) \
  libs "$(SYN_LIBS)" dont_use "$(SYN_DONT_USE)" clock_gate "$(SYN_CLOCK_GATE)" \
  sdc $(SYN_SDC) groups $(SYN_GROUPS) reset $(SYN_RESET) threads $(NPROC)

# SIMULATION
SIM := poppy

# Takes Verilator's options and C++ harnesses
SIM_VERILATE := $(SIM) verilate

# Unit testbench run, with the fields filled in by the test runner
SIM_UNIT := $(SIM) sim -f {filelist} --top {top} --seed {seed} +seed={seed}

# Gate-level runs of a synthesized netlist. The cell and macro models are libraries, whose
# modules are never tops, and the cells' timing checks are off.
SIM_LIBRARY = $(addprefix -v ,$(1))
SIM_GATE = $(SIM) sim --top $(1) -GBuild=$(2) -nospecify --timescale 1ns/1ps -DRMR_NETLIST $(3)

# LAYOUT
ROUTER := laypnr

# The stock flow runs the router in place of OpenROAD
ROUTER_FLOW_ARGS = OPENROAD_EXE=$(shell command -v $(ROUTER))

# EQUIVALENCE
EQ := eqcheck
EQ_COMMA := ,
EQ_SPACE := $(subst ,, )

# Word-level reference of the RTL for the equivalence check: top, Build value, file list, output
# file. The RAM macros and the clock gate cell come from the libraries, as in synthesis, so both
# sides hold them as cells and they are compared at their pins.
EQ_REF = $(SYN) ref --top $(1) -GBuild=$(2) -DRMR_CLOCK_GATE_CELL=$(SYN_CLOCK_GATE) \
  $(addprefix --lib ,$(SYN_LIBS)) --ignore-assertions --findings $(4).findings -o $(4) -f $(3)

# Job of one proof: job file, top, clock, libraries, wall budget in seconds. The checker refuses
# inputs in its working folder, so the reference lies in ref/, the netlist in net/ and the stages
# of synthesis, which guide the search, in net/stages. The routed netlist is proved with the same
# stages, which lead to the netlist that the layout started from.
EQ_JOB_RTL = printf '%s\n' \
  "input_paths:" \
  "  - ['ref/ref.v', 'ref/ref.v.boxes']" \
  "  - ['net/netlist.v', 'ref/ref.v.boxes']" \
  "verilog_design1_top: '$(2)'" \
  "verilog_design2_top: '$(2)'" \
  "liberty_files: [$(subst $(EQ_SPACE),$(EQ_COMMA) ,$(strip $(4)))]" \
  "mode: replace" \
  "golden_x: free" \
  "coarse_cells: true" \
  "clock: ['$(3)']" \
  "hints: ['net/stages']" \
  "budget_wall_s: $(5)" \
  "report_json: report.json" \
  > $(1)

# Runs a job in its own folder. Only exit 0 is a proof.
EQ_RUN = cd $(1) && $(EQ) --config $(notdir $(2))

TEAM_TOOLS := $(SYN) $(SIM) $(ROUTER) $(EQ)
