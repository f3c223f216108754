LBN_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

ifeq ($(strip $(PNR_TOP)),)
  $(error PNR_TOP must name the unit to lay out)
endif
ifeq ($(strip $(PNR_NETLIST)),)
  $(error PNR_NETLIST must name the synthesized netlist of $(PNR_TOP))
endif

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(LBN_SYN_DIR)/lbn.sdc

# corners
export CORNER = WC
export CORNERS = WC BC

# register-file macro, whose one Liberty file serves both corners
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_64x64.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# The clock gate wrapper places ICGx1 by hand, so ICG cells stay usable.
export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF*

# floorplan
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

ifeq ($(PNR_TOP),lbn_channel)
  export CORE_UTILIZATION = 45
else ifeq ($(PNR_TOP),lbn_reset_sync)
  # Two flops need a fixed core, because the grid's upper straps are 5.4 um apart.
  export DIE_AREA = 0 0 16 16
  export CORE_AREA = 2 2 14 14
else
  export CORE_UTILIZATION = 30
endif

# Modules that synthesis kept stay modules of the routed netlist.
export OPENROAD_HIERARCHICAL = 1

# ports timed from the clock tree
export POST_SYNTH_TCL = $(LBN_SYN_DIR)/pnr/port_reference.tcl
export POST_CTS_TCL = $(LBN_SYN_DIR)/pnr/port_reference.tcl

# reports
export POST_DETAIL_ROUTE_TCL = $(LBN_SYN_DIR)/pnr/route_checks.tcl
export POST_FINAL_REPORT_TCL = $(LBN_SYN_DIR)/pnr/final_checks.tcl
