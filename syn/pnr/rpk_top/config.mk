export PLATFORM        = asap7
export DESIGN_NAME     = rpk_top
export DESIGN_NICKNAME = rpk_top

# the synthesized netlist comes from make pnr, with both multipliers as boxes
export SDC_FILE        = $(dir $(DESIGN_CONFIG))constraint.sdc

# abstract, timing models and layout of the multiplier's own layout
MM_RESULTS             = $(WORK_HOME)/../rpk_mm/results/asap7/rpk_mm/base
RAM_LIB                = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef $(MM_RESULTS)/rpk_mm.lef
export ADDITIONAL_LIBS = $(RAM_LIB) $(MM_RESULTS)/rpk_mm_WC.lib
export ADDITIONAL_GDS  = $(MM_RESULTS)/6_final.gds

export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(RAM_LIB) $(MM_RESULTS)/rpk_mm_WC.lib
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(RAM_LIB) $(MM_RESULTS)/rpk_mm_BC.lib

export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))../signoff.tcl
