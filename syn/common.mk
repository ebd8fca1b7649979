# Settings shared by the synthesis and layout builds

export BPSW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = $(BPSW_UNIT)
export DESIGN_NICKNAME = $(BPSW_UNIT)

# Sources from the unit's file list
export VERILOG_FILES = $(addprefix $(BPSW_ROOT)/,$(shell cat $(BPSW_ROOT)/rtl/$(BPSW_UNIT).f))
export VERILOG_DEFINES = -DBPSW_ASAP7
export VERILOG_TOP_PARAMS = $(BPSW_PARAMS)
export SDC_FILE = $(BPSW_ROOT)/syn/bpsw.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# An empty map keeps the flow from mapping adders to ripple-carry full adders.
export ADDER_MAP_FILE =

# RAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
