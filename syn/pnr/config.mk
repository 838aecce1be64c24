# ============================================================================
# config.mk : layout flow of gw_core, reduced build, ASAP7
# ============================================================================

export PLATFORM              = asap7
export DESIGN_NAME           = gw_core
export DESIGN_NICKNAME       = gw_core_layout
export GW_ROOT              ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export VERILOG_FILES         = $(addprefix $(GW_ROOT)/,$(shell grep -v '^+' $(GW_ROOT)/rtl/gw_layout.f))
export VERILOG_INCLUDE_DIRS  = $(GW_ROOT)/rtl/common
# gw_clk_gate instantiates OPENROAD_CLKGATE under GW_ICG. The platform's map
# file turns it into the ICG cell only if OPENROAD_CLKGATE is defined too,
# and into a plain wire otherwise.
export VERILOG_DEFINES       = -D GW_MACROS -D GW_ICG -D OPENROAD_CLKGATE
export SDC_FILE              = $(GW_ROOT)/syn/pnr/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND    = slang
export SYNTH_ARGS            = -noabc
export SYNTH_MEMORY_MAX_BITS = 16384
export ADDER_MAP_FILE       :=

# Macros of gw_ram_1p and gw_ram_1r1w
export ADDITIONAL_LEFS       = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                               $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                               $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
                               $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                               $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS       = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                               $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                               $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib \
                               $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                               $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY       = fake.*

# With 2 um halos global routing overflowed beside the macros' pin edges.
# Wider halos leave pin-access channels there.
export MACRO_PLACE_HALO      = 6 6

# Corners
export CORNER                = WC
export CORNERS               = WC BC
export WC_LIB_FILES          = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES          = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION      = 35
export PLACE_DENSITY         = 0.55

# Global routing goes on past residual overflow and writes its congestion
# report, so detailed routing can clear the overflow or the report shows
# where it sits.
export GLOBAL_ROUTE_ARGS     = -congestion_iterations 50 -congestion_report_iter_step 10 -allow_congestion -verbose

# Detailed routing of the 16-lane core held more than 20 GB at any thread
# count. The 8-lane core is routed with four threads on a machine with swap.
export NUM_CORES             = 4

# Hold repair aims 10 ps above zero at both corners (the platform's time
# unit is the picosecond). Without a margin the repair left a BC hold path in
# gw_scl_spc at +1.4 ps on global-route parasitics, and extraction of the
# routed wires took 5.4 ps from it.
export HOLD_SLACK_MARGIN     = 10

# Sign-off figures after routing, read by scripts/pnr_report.py
export POST_FINAL_REPORT_TCL = $(GW_ROOT)/syn/pnr/signoff.tcl
