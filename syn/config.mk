# Layout settings for one unit of the bridge, or the whole bridge

export PLATFORM = asap7
export PNR_TOP ?= pal_bridge
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)

# The synthesized netlist and the constraints that built it
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# Time the release of rst_n at every reset pin. Synthesis leaves it as a
# false path, because its net is not buffered before placement.
export TIME_RESET = 1

# RAM macros of the cell stores, link tables and descriptor rings
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macro_place.tcl

# Sign-off at the slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# The admission unit's 20 macros and its accounting logic congest routing:
# global routing fails at 40%, and at 30% detailed routing leaves a few
# violations beside its register files, so it is laid out at 25%
ifeq ($(PNR_TOP),pal_adm)
export CORE_UTILIZATION ?= 25
endif
# The flit link encoder has 1,860 ports on 583 um2 of cells. At 40% its die
# edge holds only 1,692 pin slots, so it is laid out at 25%
ifeq ($(PNR_TOP),pal_fl_enc)
export CORE_UTILIZATION ?= 25
endif
# The replay controller's three register files need a core 85 um wide for
# the row of macro_place.tcl. At 40% its core is 50 um wide, and the macro
# placer put a register file's pin edge under an M5 stripe, which left 478
# detailed routing violations, so it is laid out at 12%
ifeq ($(PNR_TOP),pal_rpl)
export CORE_UTILIZATION ?= 12
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# Repair hold with a margin, because the cell-store macro data pins ended a
# few ps short at the fast corner without one
export HOLD_SLACK_MARGIN = 20
