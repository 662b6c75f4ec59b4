export PLATFORM        = asap7
export DESIGN_NAME     = rpk_mm
export DESIGN_NICKNAME = rpk_mm

# the synthesized netlist comes from make pnr
export SDC_FILE        = $(dir $(DESIGN_CONFIG))constraint.sdc

export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# placement without its timing- and routability-driven modes, which redo
# their estimates at every checkpoint and are too slow for 422,000 cells;
# the repair after the clock tree fixes timing instead
export GPL_TIMING_DRIVEN       = 0
export GPL_ROUTABILITY_DRIVEN  = 0
export SKIP_INCREMENTAL_REPAIR = 1
export SKIP_LAST_GASP          = 1

export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))../signoff.tcl
