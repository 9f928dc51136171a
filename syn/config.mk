# DESIGN
# The make pnr target gives SYNTH_NETLIST_FILES, OPENROAD_EXE and DESIGN_NAME, the top or one unit.
# Every unit keeps the one nickname, so its results lie under the same path in its own work folder.
SYN_DIR := $(realpath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME ?= ez_cabac_top
export DESIGN_NICKNAME = ez_cabac
export PLATFORM = asap7

export SDC_FILE = $(SYN_DIR)/constraints.sdc
export POST_CTS_TCL = $(SYN_DIR)/post_cts.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/final_report.tcl

# SRAM MACROS
# The RAM wrappers map arrays over 4,096 bits to these three tiles.
MACROS = fakeram7_256x256 fakeram_256x128 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
# The script places the tiles in columns facing channels of cells, each pin centred on an M4 and
# an M5 track, and keeps vias off the pins. A wider halo does not help, because the violations came
# from the vias on the pins and not from crowding (6 um in place of 2 um left the DMA 1,842 of its
# 2,879).
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40

# The binarizer's 28 register-file tiles stand five to a column. At 40% the core is 176 um tall and
# leaves about 1 um between tiles, so the nets across a pair of columns all take M6 over them (409
# router violations, nearly all there). At 30% the gaps are near 6 um, with room on M2 and M4.
ifeq ($(DESIGN_NAME),ez_enc_bin)
export CORE_UTILIZATION = 30
endif

# These units have more port bits than the edge of a 40% die holds at the default two tracks
# between pins (3,870 slots for 7,601 bits in the arithmetic encoder, 6,376 for 7,669 in the
# rate estimator, 6,756 for 9,663 in the decode engine), so their pins go on every track.
PIN_BOUND_UNITS = ez_enc_rec ez_enc_bae ez_rate_est ez_ctx_mem ez_dec_cabac
ifneq ($(filter $(DESIGN_NAME),$(PIN_BOUND_UNITS)),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The context memory's die is sized by its ports and not by its cells. Its three banks of 1,024
# contexts give 21,665 port bits, where a 40% die holds about 16,100 even on every track. At 16%
# the die is 309 um wide and holds 25,612.
ifeq ($(DESIGN_NAME),ez_ctx_mem)
export CORE_UTILIZATION = 16
endif

export PLACE_DENSITY = 0.55
export TNS_END_PERCENT = 100

# TIMING REPAIR
# Hold is repaired 10 ps past zero, since the repair sees estimated wires and the routed ones
# took 0.4 ps from one hold path of the decoder front end at BC.
export HOLD_SLACK_MARGIN = 10
