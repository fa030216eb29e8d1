# OpenROAD flow configuration for ASAP7

BNV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Top module, bnv_top or one unit for a unit-by-unit layout
BNV_TOP ?= bnv_top

export PLATFORM = asap7
export DESIGN_NAME = $(BNV_TOP)
export DESIGN_NICKNAME = $(BNV_TOP)

# Expand the nested file lists, whose paths are relative to the repository
bnv_expand = $(if $(1),$(foreach word,$(shell cat $(BNV_ROOT)/$(1)),$(if $(filter -f,$(word)),,$(if $(filter %.f,$(word)),$(call bnv_expand,$(word)),$(BNV_ROOT)/$(word)))))

export VERILOG_FILES = $(call bnv_expand,syn/macros.f) $(call bnv_expand,rtl/bnv_top.f)
export VERILOG_DEFINES = -D BNV_ASAP7_MACROS
export SDC_FILE = $(BNV_ROOT)/syn/bnv_top.sdc

# Front end and synthesis
export SYNTH_HDL_FRONTEND = slang
# Skip the SAT-based operator sharing because on the full design it ran for
# over 25 minutes without finishing. It only merges operators under exclusive
# conditions, so area comes out a little high and timing is not hurt.
export SYNTH_ARGS = -noabc -noshare
export ADDER_MAP_FILE :=

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros
BNV_MACROS = fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(BNV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BNV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.55
