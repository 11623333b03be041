# =============================================================================
# config.mk : layout settings for one unit on ASAP7
# =============================================================================
# Set by the caller: PNR_UNIT (top module), PNR_NETLIST (synthesized netlist)
# and PNR_SDC (constraints).

export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_UNIT)
export DESIGN_NICKNAME     = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_SDC)

# -----------------------------------------------------------------------------
# Corners: slow (SS, 0.63 V, 100 C) and fast (FF, 0.77 V, 0 C)
# -----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Macros behind the synthesis RAM wrappers
# -----------------------------------------------------------------------------
# The macros have Liberty at one corner only, so both corners read that file.
PNR_MACROS           = fakeram_32x46 fakeram7_256x32 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = $(or $(PNR_MACRO_HALO_$(PNR_UNIT)),2 2)
export GDS_ALLOW_EMPTY  = fake.*

# Wider halo for the request engine, whose eight data macros stood 3 to 6 um
# apart with the default one
PNR_MACRO_HALO_tsy_req_engine = 6 6

# Receive buffer and link agent: each RAM macro's tie cells (one a write
# mask pin) gathered within the default halo beside its pin edge, and two of
# their nets met on the last free M5 track there, so the halo is widened
PNR_MACRO_HALO_tsy_rx_buffer  = 6 6
PNR_MACRO_HALO_tsy_link_agent = 6 6

# Macro pins kept between M5 tracks
export POST_MACRO_PLACE_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/macro_pin_tracks.tcl

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION   = $(or $(PNR_UTILIZATION_$(PNR_UNIT)),45)
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60

# The units have wide flit ports (over 2,000 pins on a small block), so pins
# take every track of two layers each way. The router's die is set by its
# 31,516 ports, not by its cells.
export PLACE_PINS_ARGS    = -min_distance 1 -min_distance_in_tracks
export IO_PLACER_H        = M4 M6
export IO_PLACER_V        = M5 M7
PNR_UTILIZATION_tsy_router = 11

# The token cache's 512 small macros left about 11,000 tracks of global
# routing overflow at 45% utilization, so its die is sized for 30%
PNR_UTILIZATION_tsy_tcache = 30

# -----------------------------------------------------------------------------
# tsy_req_tracker
# -----------------------------------------------------------------------------
# The tracker's macros left global routing congested at 45%
PNR_UTILIZATION_tsy_req_tracker = 35

# Its 40 line RAM macros stand in rows along the top and bottom edges, each
# with a channel for its pins
ifeq ($(PNR_UNIT),tsy_req_tracker)
export MACRO_PLACEMENT_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/tracker_macros.tcl
endif

# The tree builder skewed the tracker's 67,000 registers by up to 333 ps,
# which made setup and hold worse before repair than a balanced tree (WC
# setup -595 against -425 ps, WC hold -543 against -381 ps), so its skew is
# bounded.
ifeq ($(PNR_UNIT),tsy_req_tracker)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 40
endif

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
export SETUP_SLACK_MARGIN = 0
export HOLD_SLACK_MARGIN  = 10

# Reset release timed from clock tree synthesis on
export PRE_CTS_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/reset_timing.tcl

# Per-corner slack and route figures for the project's check
export POST_FINAL_REPORT_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/corner_report.tcl
