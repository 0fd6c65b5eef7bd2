# OpenROAD flow settings for sav_top on ASAP7 at 333 MHz.
export PLATFORM = asap7
export DESIGN_NAME = sav_top
export DESIGN_NICKNAME = savona_ifu

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL ?= 1
export VERILOG_FILES = $(addprefix $(SAV_ROOT)/,$(shell cat $(SAV_ROOT)/rtl/sav.f))
export SDC_FILE = $(SAV_ROOT)/syn/constraints.sdc

MACROS = fakeram7_256x256 fakeram7_2048x39 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.5
