# DESIGN
KT_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
KT_TOP ?= kt_top
KT_SYNTH_DIR ?= $(KT_SYN_DIR)/../build/synth

export PLATFORM = asap7
export DESIGN_NAME = $(KT_TOP)

# The netlist comes from our own synthesis run, so the flow only copies it
export SYNTH_NETLIST_FILES = $(KT_SYNTH_DIR)/$(KT_TOP).v
export SDC_FILE = $(KT_SYN_DIR)/kt_top.sdc
export PRE_FLOORPLAN_TCL = $(KT_SYN_DIR)/reset_cut.tcl
export PRE_CTS_TCL = $(KT_SYN_DIR)/reset_timing.tcl

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export MACRO_PLACE_HALO = 2 2

# The fakeram macros have no layout, so their GDS cells stay empty
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# The engine's rate unit has some 1,570 ports on about 600 um2 of cells. At
# the usual utilization its edge holds too few pin slots, so its core is
# spread out instead.
ifeq ($(KT_TOP),kt_pol_rate)
export CORE_UTILIZATION ?= 25
endif
# The reset synchronizer is two flops. At the usual utilization its core
# would be narrower than one pitch of the power straps (5.4 um), so it gets a
# fixed core that holds two of them each way.
ifeq ($(KT_TOP),kt_rst_sync)
export DIE_AREA ?= 0 0 16.2 16.2
export CORE_AREA ?= 2.16 2.16 14.04 14.04
else
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
endif
export PLACE_DENSITY ?= 0.60
