# One layout configuration for every unit: DESIGN_NAME comes from the make
# call, the unit's own settings from its row of units.mk. A row named
# otherwise than its module (PNR_NAME) keeps that name for its results.
PNR_DIR := $(dir $(DESIGN_CONFIG))
include $(PNR_DIR)units.mk

PNR_NAME ?= $(DESIGN_NAME)
PNR_ROW := $(PNR_UNIT.$(PNR_NAME))
ifeq ($(strip $(PNR_ROW)),)
$(error no row for unit '$(PNR_NAME)' in $(PNR_DIR)units.mk)
endif

export PLATFORM        = asap7
export DESIGN_NAME
export DESIGN_NICKNAME = $(PNR_NAME)

# the synthesized netlist comes from make pnr
export SDC_FILE        = $(PNR_DIR)constraint.sdc

export CORE_UTILIZATION  = $(word 3,$(PNR_ROW))
export CORE_ASPECT_RATIO = $(word 4,$(PNR_ROW))
export CORE_MARGIN       = 2
export PLACE_DENSITY     = $(word 5,$(PNR_ROW))

# macros
PNR_MACROS := $(word 6,$(PNR_ROW))
RAM_LIB     = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
ifeq ($(PNR_MACROS),ram)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(RAM_LIB)
PNR_WC_LIBS = $(RAM_LIB)
PNR_BC_LIBS = $(RAM_LIB)
endif
# units laid out before, from their abstracts
ifeq ($(PNR_MACROS),mm)
PNR_BLOCK_RESULTS = $(WORK_HOME)/../$(1)/results/asap7/$(1)/base
export ADDITIONAL_LEFS = $(foreach b,$(PNR_BLOCKS.$(PNR_NAME)),$(call PNR_BLOCK_RESULTS,$(b))/$(b).lef)
export ADDITIONAL_LIBS = $(foreach b,$(PNR_BLOCKS.$(PNR_NAME)),$(call PNR_BLOCK_RESULTS,$(b))/$(b)_WC.lib)
export ADDITIONAL_GDS  = $(foreach b,$(PNR_BLOCKS.$(PNR_NAME)),$(call PNR_BLOCK_RESULTS,$(b))/6_final.gds)
PNR_WC_LIBS = $(ADDITIONAL_LIBS)
PNR_BC_LIBS = $(foreach b,$(PNR_BLOCKS.$(PNR_NAME)),$(call PNR_BLOCK_RESULTS,$(b))/$(b)_BC.lib)
# the top's own power grid, and the units placed by hand; the flow's macro
# placer had placed none after ten minutes
export PDN_TCL = $(PNR_DIR)$(PNR_NAME)_pdn.tcl
export MACRO_PLACEMENT_TCL = $(PNR_DIR)$(PNR_NAME)_macros.tcl
endif

export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(PNR_WC_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(PNR_BC_LIBS)

export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

# the unit's further settings; dense_pins puts pins on every track of the
# pin layers, not every other one, and pins_on_four_layers adds M6 and M7 to
# the pin layers M4 and M5
PNR_EXTRA := $(wordlist 7,$(words $(PNR_ROW)),$(PNR_ROW))
ifneq ($(filter dense_pins,$(PNR_EXTRA)),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
ifneq ($(filter pins_on_four_layers,$(PNR_EXTRA)),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif
$(foreach setting,$(PNR_EXTRA),$(if $(findstring =,$(setting)),$(eval export $(setting))))

export POST_FINAL_REPORT_TCL = $(PNR_DIR)signoff.tcl
