export PLATFORM        = asap7
export DESIGN_NAME     ?= kt_mud
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
  $(error SYNTH_NETLIST_FILES must name the synthesized netlist of $(DESIGN_NAME))
endif

# NETLIST AND CONSTRAINTS
export SDC_FILE      := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/constraints.sdc
export VERILOG_FILES  = $(SYNTH_NETLIST_FILES)

# RAM MACROS
# The macros are taken from the cell names of the netlist, so each unit
# reads exactly the views of the RAMs that it instantiates.
export ADDITIONAL_LEFS := $(foreach macro,$(sort $(shell grep -ohE 'fake(ram7|ram|regfile)_[0-9]+x[0-9]+' $(SYNTH_NETLIST_FILES))),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS := $(patsubst %.lef,%.lib,$(subst /lef/,/lib/NLDM/,$(ADDITIONAL_LEFS)))
export GDS_ALLOW_EMPTY  = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# A unit with RAM macros usually needs its own DIE_AREA and CORE_AREA,
# because a square core sized by utilization can be shorter than one macro.
# Such settings go in syn/<unit>.mk.
-include $(dir $(SDC_FILE))$(DESIGN_NAME).mk

ifeq ($(strip $(DIE_AREA)),)
  export CORE_UTILIZATION ?= 40
endif
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# PORT TIMING AFTER THE CLOCK TREE
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(dir $(SDC_FILE))port_budget.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(dir $(SDC_FILE))corner_report.tcl
