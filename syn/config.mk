# Layout settings for the stock flow on asap7, for the whole block or one unit
# The Makefile sets LCW_UNIT and LCW_NETLIST, the synthesized netlist of that unit.
LCW_SYN_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
LCW_UNIT ?= lcw_top_mimo

export PLATFORM = asap7
export DESIGN_NAME = $(LCW_UNIT)
export DESIGN_NICKNAME = $(LCW_UNIT)

# The netlist comes from our own synthesis run
export SYNTH_NETLIST_FILES = $(LCW_NETLIST)
export VERILOG_FILES = $(LCW_NETLIST)
export SDC_FILE = $(LCW_SYN_DIR)/lcw_top_mimo.sdc

# Corners: setup is fixed at the slow corner and hold is checked at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind lcw_ram_1p and lcw_ram_1r1w
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export MACRO_PLACE_HALO = 2 2

# The fake macros have no layout, so their GDS cells stay empty
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Hold repair keeps a little margin, because the fast corner sees the same input delay of 0
export HOLD_SLACK_MARGIN ?= 5
export SETUP_SLACK_MARGIN ?= 0

# Pins. Every unit takes the twelve job contexts, and most pass the sideband or eight lanes on,
# so the smaller dies carry several thousand port bits. Pins take two layers on each side and
# may sit one track apart.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# A second hold repair after the clock tree and after global routing
export POST_CTS_TCL = $(LCW_SYN_DIR)/hold_cts.tcl
export POST_GLOBAL_ROUTE_TCL = $(LCW_SYN_DIR)/hold_grt.tcl

# Time-outs in seconds of the layout and of the equivalence check, read by the Makefile
LCW_TIMEOUT = 1800
LCW_EQUIV_BUDGET = 1200

# Per-unit settings
ifeq ($(LCW_UNIT),lcw_qr)
# With eight antennas the unit synthesizes to 247,000 cells. Its layout took 28 minutes and
# its equivalence check 4 minutes on three cores of a loaded machine, and it keeps the
# time-out and the equivalence budget of lcw_chyp for a slower machine.
LCW_TIMEOUT = 7200
LCW_EQUIV_BUDGET = 3600
endif

ifeq ($(LCW_UNIT),lcw_llr)
# 142,000 cells took 14 minutes to lay out on four cores
LCW_TIMEOUT = 3600
# The equivalence check of the 225,000-cell unit was still undecided after 20 minutes
LCW_EQUIV_BUDGET = 3600
# Hold buffers on the combining inputs took the last 31 ps of setup after routing
export SETUP_SLACK_MARGIN = 100
endif

ifeq ($(LCW_UNIT),lcw_chyp)
# 446,000 cells took 32 minutes to lay out on four cores of a loaded machine
LCW_TIMEOUT = 7200
# The equivalence check of this unit was still open after 20 minutes
LCW_EQUIV_BUDGET = 3600
endif

ifeq ($(LCW_UNIT),lcw_top_mimo)
# The whole block is about 2.5 times lcw_chyp and has not been laid out yet
LCW_TIMEOUT = 28800
# The equivalence check grows faster than the cell count
LCW_EQUIV_BUDGET = 14400
endif
