export DESIGN_NAME = rmr_rat
export PLATFORM    = asap7

# The netlist comes from the project's synthesis of the default build, named
# by the Makefile, so the flow's own synthesis step only copies it in.
ifeq ($(SYNTH_NETLIST_FILES),)
  $(error SYNTH_NETLIST_FILES must name the synthesized netlist)
endif
export SYNTH_NETLIST_FILES

PNR_HOME := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
export SDC_FILE = $(PNR_HOME)/rmr_rat.sdc

# MACROS
# Predictor RAMs. Their libraries hold one typical corner, which serves both.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_64x20.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram_64x20.lib \
  $(LIB_DIR)/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(PNR_HOME)/macros.tcl

# CORNERS
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# REPORTS
# Slack by corner, area, cells, macros, routing and the clock gates, read by
# pnr/report.py.
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/signoff.tcl
