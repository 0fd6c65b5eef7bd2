# OpenROAD flow settings for Savona-IFU on ASAP7 at 333 MHz.
# UNIT names the top module (sav_top or one of its units) and SIZES picks the build.
# TAGE=1 builds sav_tage in place of the gshare table, in a variant of its own.
UNIT ?= sav_top
SIZES ?= default
TAGE ?= 0

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = savona_ifu
export FLOW_VARIANT = $(UNIT)-$(SIZES)$(if $(filter 1,$(TAGE)),-tage)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL ?= 1
# Parts that synthesis would fold into their unit for their size, kept so that each is
# timed at its ports and laid out on its own.
# Elaboration names each module after its instance.
KEEP_sav_icache = sav_icache_fill$$sav_icache.u_fill sav_icache_snoop$$sav_icache.u_snoop \
  sav_icache_move$$sav_icache.u_move
KEEP_sav_bpu = sav_bpu_pred$$sav_bpu.u_pred
# Synthesis folds the parts of a module kept here into it, so the parts of sav_tage are
# kept as well, as in its own synthesis.
TAGE_PARTS = hist ids loop pred tables update
KEEP_sav_bpu += $(if $(filter 1,$(TAGE)),sav_tage$$sav_bpu.g_tage.u_tage \
  $(foreach part,$(TAGE_PARTS),sav_tage_$(part)$$sav_bpu.g_tage.u_tage.u_$(part)))
export SYNTH_KEEP_MODULES = $(strip $(KEEP_$(UNIT)))
# sav_tage is a block of its own with its own source and macro lists.
ifeq ($(UNIT),sav_tage)
RTL_LIST = rtl/tage.f
MACRO_LIST = rtl/tage_macros.f
else
RTL_LIST = rtl/sav.f
MACRO_LIST = rtl/macros.f
endif
export VERILOG_FILES := $(addprefix $(SAV_ROOT)/,$(shell cat $(SAV_ROOT)/$(RTL_LIST)))
export SDC_FILE = $(SAV_ROOT)/syn/constraints.sdc

# BUILD SIZES
# The smallest tested build. A unit takes only the parameters its own header declares.
SMALL_BtbEntries = 1024
SMALL_FtqDepth = 8
SMALL_MshrCount = 4
SMALL_PbLines = 4
SMALL_IdCount = 8
SMALL_TaggedEntries = 256
UNIT_FILE := $(SAV_ROOT)/$(filter %/$(UNIT).sv,$(shell cat $(SAV_ROOT)/$(RTL_LIST)))
UNIT_PARAMS := $(shell sed -nE 's/^ *parameter +(int +unsigned|bit) +([A-Za-z]+) *=.*/\2/p' $(UNIT_FILE))

# TAGE BUILD
# The small TAGE build also takes the smallest tested tagged tables.
TAGE_UseTage = 1
SMALL_TAGE_TageTaggedEntries = 256
ifeq ($(TAGE),1)
ifeq ($(filter UseTage,$(UNIT_PARAMS)),)
$(error TAGE=1 needs a unit that declares UseTage (sav_top, sav_bpu or sav_bpu_pred))
endif
else ifneq ($(TAGE),0)
$(error TAGE must be 0 or 1)
endif

BUILD_PREFIXES = $(if $(filter small,$(SIZES)),SMALL_) $(if $(filter 1,$(TAGE)),TAGE_) \
  $(if $(filter small,$(SIZES)),$(if $(filter 1,$(TAGE)),SMALL_TAGE_))
param_value = $(firstword $(foreach prefix,$(BUILD_PREFIXES),$($(prefix)$(1))))
TOP_PARAMS := $(strip $(foreach name,$(UNIT_PARAMS),$(if $(call param_value,$(name)),$(name) $(call param_value,$(name)))))
ifeq ($(SIZES),small)
export VERILOG_TOP_PARAMS := $(TOP_PARAMS)
else ifneq ($(SIZES),default)
$(error SIZES must be default or small)
else ifneq ($(TOP_PARAMS),)
export VERILOG_TOP_PARAMS := $(TOP_PARAMS)
endif

# MACROS
# Every model listed in the macro list is a platform macro of the same name.
MACROS := $(basename $(notdir $(shell cat $(SAV_ROOT)/$(MACRO_LIST))))
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

# FLOORPLAN AND PLACEMENT
# The cache parts with the most pins per cell place their pins one track apart instead of
# two. sav_icache_lookup and sav_icache_move still have more pins than the edge of a 40%
# die holds, and sav_icache_arrays needs room between its macros. The clock pin of
# sav_icache_lookup sat one track from signal pins on M5, on a 30% and on a 28% die, and the
# router left two spacing violations there, so that pin is placed first with 1 um of the edge
# to itself (syn/clock_pin.tcl).
PINS_DENSE = -min_distance 1 -min_distance_in_tracks
PLACE_PINS_ARGS_sav_icache_arrays = $(PINS_DENSE)
PLACE_PINS_ARGS_sav_icache_fill = $(PINS_DENSE)
PLACE_PINS_ARGS_sav_icache_lookup = $(PINS_DENSE)
PLACE_PINS_ARGS_sav_icache_move = $(PINS_DENSE)
PLACE_PINS_ARGS_sav_icache_walk = $(PINS_DENSE)
export PLACE_PINS_ARGS = $(PLACE_PINS_ARGS_$(UNIT))
PRE_IO_PLACEMENT_TCL_sav_icache_lookup = $(SAV_ROOT)/syn/clock_pin.tcl
export PRE_IO_PLACEMENT_TCL = $(PRE_IO_PLACEMENT_TCL_$(UNIT))
CORE_UTILIZATION_sav_icache_arrays = 25
CORE_UTILIZATION_sav_icache_lookup = 30
CORE_UTILIZATION_sav_icache_move = 20
# Without the gshare macro, sav_bpu_pred of the TAGE build needs a 20% die for the pins.
ifeq ($(TAGE),1)
CORE_UTILIZATION_sav_bpu_pred = 20
endif
export CORE_UTILIZATION ?= $(or $(CORE_UTILIZATION_$(UNIT)),40)
export PLACE_DENSITY ?= 0.5

# REPORTS
export POST_FINAL_REPORT_TCL = $(SAV_ROOT)/syn/corners.tcl
