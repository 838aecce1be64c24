# ============================================================================
# config.mk : OpenROAD flow configuration, ASAP7
# ============================================================================

export PLATFORM              = asap7
export DESIGN_NAME          ?= gw_core
export GW_BUILD             ?= handset
export DESIGN_NICKNAME       = $(DESIGN_NAME)_$(GW_BUILD)
export GW_ROOT              ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_FILES         = $(addprefix $(GW_ROOT)/,$(shell grep -v '^+' $(GW_ROOT)/rtl/gw_$(GW_BUILD).f))
export VERILOG_INCLUDE_DIRS  = $(GW_ROOT)/rtl/common
# gw_clk_gate instantiates OPENROAD_CLKGATE under GW_ICG. The platform's map
# file turns it into the ICG cell only if OPENROAD_CLKGATE is defined too,
# and into a plain wire otherwise.
export VERILOG_DEFINES       = -D GW_MACROS -D GW_ICG -D OPENROAD_CLKGATE
export SDC_FILE              = $(GW_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND    = slang
export SYNTH_HIERARCHICAL    = 1
export SYNTH_MEMORY_MAX_BITS = 16384

# ASAP7 macros used by gw_ram_1p and gw_ram_1r1w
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
export CORNER                = WC
export CORNERS               = WC BC
export WC_LIB_FILES          = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES          = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO      = 2 2
export GDS_ALLOW_EMPTY       = fake.*
export ADDER_MAP_FILE       :=

export CORE_UTILIZATION      = 40
export PLACE_DENSITY         = 0.55
