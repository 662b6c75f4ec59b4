# layouts by the stock OpenROAD flow with laypnr in place of openroad, from
# netlists of gatesyn, and the equivalence of the routed netlists by eqcheck

FLOW_HOME  ?= /opt/orfs/flow
LAYPNR     ?= $(shell command -v laypnr)
PNR_BUILD  := $(BUILD)/pnr
PNR_CORES  ?= 4
PNR_SYN    := $(PNR_BUILD)/syn
PNR_RESULT  = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base

# make pnr runs these, one after the other
PNR_LAYOUTS := rpk_mm rpk_keystore
# the rest of the instance, with both multipliers as macros of the first layout
PNR_EXTRA   := rpk_top

# per layout: file list, synthesis constraints, box and the flow's last target
PNR_FILES_rpk_mm       := $(RTL)/rpk_mm.f
PNR_SDC_rpk_mm         := syn/rpk_mm.sdc
PNR_GOAL_rpk_mm        := generate_abstract
PNR_FILES_rpk_keystore := syn/pnr/rpk_keystore/files.f
PNR_SDC_rpk_keystore   := syn/rpk_top.sdc
PNR_GOAL_rpk_keystore  := finish
PNR_FILES_rpk_top      := $(RTL)/rpk_top.f
PNR_SDC_rpk_top        := syn/rpk_top.sdc
PNR_BOX_rpk_top        := rpk_mm $(call PNR_RESULT,rpk_mm)/rpk_mm_WC.lib
PNR_GOAL_rpk_top       := finish

PNR_ALL := $(PNR_LAYOUTS) $(PNR_EXTRA)

.PHONY: pnr pnr-check equiv $(addprefix pnr-,$(PNR_ALL)) $(addprefix pnr-syn-,$(PNR_ALL)) \
        $(addprefix pnr-check-,$(PNR_ALL)) $(addprefix equiv-,$(PNR_ALL))

pnr:
	@for layout in $(PNR_LAYOUTS); do $(MAKE) --no-print-directory pnr-$$layout || exit 1; done

$(addprefix pnr-syn-,$(PNR_ALL)): pnr-syn-%:
	@mkdir -p $(PNR_SYN)
	set -o pipefail; TMPDIR=/tmp $(GATESYN) tools/pnr_synth.tcl $* $(PNR_FILES_$*) $(PNR_SDC_$*) $(PNR_SYN) \
	  $(PNR_BOX_$*) 2>&1 | tee $(PNR_SYN)/$*.log

pnr-rpk_top: pnr-rpk_mm

$(addprefix pnr-,$(PNR_ALL)): pnr-%: pnr-syn-%
	@mkdir -p $(PNR_BUILD)/$*
	set -o pipefail; $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(ROOT)/syn/pnr/$*/config.mk WORK_HOME=$(PNR_BUILD)/$* \
	  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) SYNTH_NETLIST_FILES=$(PNR_SYN)/$*.v $(PNR_GOAL_$*) \
	  2>&1 | tee $(PNR_BUILD)/$*.log
	python3 syn/pnr/check_reports.py $(PNR_BUILD)/$* $*

# the report check alone, on the last layouts
pnr-check: $(addprefix pnr-check-,$(PNR_LAYOUTS))

$(addprefix pnr-check-,$(PNR_ALL)): pnr-check-%:
	python3 syn/pnr/check_reports.py $(PNR_BUILD)/$* $*

# routed netlists against the RTL, on the last layouts
equiv: $(addprefix equiv-,$(PNR_LAYOUTS))

$(addprefix equiv-,$(PNR_ALL)): equiv-%:
	FLOW_HOME=$(FLOW_HOME) bash tools/equiv.sh $* $(PNR_FILES_$*) $(call PNR_RESULT,$*)/6_final.v \
	  $(PNR_SYN)/$*_stages $(PNR_BUILD)/eq/$* $(firstword $(PNR_BOX_$*))

# the synthesized netlists against the RTL, before layout
$(addprefix equiv-syn-,$(PNR_ALL)): equiv-syn-%:
	FLOW_HOME=$(FLOW_HOME) bash tools/equiv.sh $* $(PNR_FILES_$*) $(PNR_SYN)/$*.v \
	  $(PNR_SYN)/$*_stages $(PNR_BUILD)/eq/$*_syn $(firstword $(PNR_BOX_$*))
