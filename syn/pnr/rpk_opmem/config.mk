export PLATFORM        = asap7
export DESIGN_NAME     = rpk_opmem
export DESIGN_NICKNAME = rpk_opmem

# the synthesized netlist comes from make pnr
export SDC_FILE        = $(dir $(DESIGN_CONFIG))constraint.sdc

RAM_LIB                = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(RAM_LIB)

export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(RAM_LIB)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(RAM_LIB)

export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))../signoff.tcl
