# Winterthur-TSN OpenROAD flow configuration

WTS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7

# Design and sources
export DESIGN_NAME ?= wts_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export VERILOG_FILES ?= $(addprefix $(WTS_ROOT)/,$(filter %.v,$(shell cat $(WTS_ROOT)/rtl/wts_rtl.f)))
export VERILOG_INCLUDE_DIRS = $(WTS_ROOT)/rtl/include
export VERILOG_DEFINES = -DWTS_ASAP7_MACROS
export VERILOG_TOP_PARAMS ?= $(subst =, ,$(patsubst -G%,%,$(filter -G%,$(shell cat $(WTS_ROOT)/rtl/wts_full.f))))
export SDC_FILE = $(WTS_ROOT)/syn/constraint.sdc

# Front end and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Corners, slow one for synthesis
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Every macro the RAM wrappers can instantiate
WTS_MACROS = fakeram7_64x21 \
  fakeram7_64x25 \
  fakeram7_64x28 \
  fakeram7_64x256 \
  fakeram7_128x64 \
  fakeram7_256x32 \
  fakeram7_256x34 \
  fakeram7_256x256 \
  fakeram7_2048x39 \
  fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(WTS_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(WTS_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Macro placement and stream-out
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
