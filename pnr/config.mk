# Layout of one build on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)

# Netlist from synthesis and the same constraints
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# Slow corner for the flow's own timing, and both for sign-off
export CORNER = WC
export CORNERS = WC BC

# Macros
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(LIB_DIR)/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Keep 10 um around each macro, so that register files whose pins face each
# other have room to turn the 200 pins on each long side. A 2 um halo left
# 2.4 um channels.
export MACRO_PLACE_HALO = 10 10

# Once the macros are placed, turn each macro so that its pins face the wider
# free channel, move it off the power straps above its pin edge and put it on
# the routing tracks
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))macro_place.tcl

# Keep rows, and with them cells, rails and their strap vias, 5 um from the
# sides of each macro. The register files turn some 200 M4 pins up to M5
# within a few microns of their pin edge, and with rows at 2 um the router
# left violations at those pins.
export MACRO_ROWS_HALO_X = 5

# Once the power grid is laid, block M5 over the gap between each macro's pin
# column and its M4 obstruction, where a via reaches the macro's own stripes
export POST_PDN_TCL = $(dir $(DESIGN_CONFIG))macro_pin_gap.tcl

# Units with thousands of ports, such as the front end, need more pin
# positions than two layers at every second track give on their die. Put
# pins on every track of four layers.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Floorplan and placement
export CORE_UTILIZATION = 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# The DMA takes the block data of every core through 5,800 pins. At the common
# settings the router left 370 violations beside one register file where those
# buses cross, and a larger die with a lower density clears them.
ifeq ($(DESIGN_NAME),hnl_dma)
export CORE_UTILIZATION = 22
export PLACE_DENSITY = 0.50
endif

# The one-core top at 30 % placed a parity buffer macro 24 um from the bottom
# edge, below which its pins and the port pins left 1,398 router violations
ifeq ($(DESIGN_NAME),hnl_scpcc_top_1core)
export CORE_UTILIZATION = 27
endif

# The register files of a core take 50 ps of hold on their read addresses at
# BC, while the flow repairs hold at WC only. A core laid out with no margin
# left those addresses up to 23 ps short at BC, so hold is repaired to 30 ps.
ifneq ($(filter hnl_core hnl_scpcc_top_1core,$(DESIGN_NAME)),)
export HOLD_SLACK_MARGIN = 30
endif
