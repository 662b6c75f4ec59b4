# layouts by the stock OpenROAD flow with laypnr in place of openroad, from
# netlists of gatesyn, and the equivalence of the routed netlists by eqcheck

FLOW_HOME  ?= /opt/orfs/flow
LAYPNR     ?= $(shell command -v laypnr)
PNR_BUILD  := $(BUILD)/pnr
PNR_CORES  ?= 4
PNR_SYN    := $(PNR_BUILD)/syn
PNR_RESULT  = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base

# make pnr runs these, one after the other: a lane and the quotient datapath
# of the multiplier, and the key store and operand memory with their RAM macros
PNR_LAYOUTS := rpk_mm_lane rpk_keystore rpk_mm_quot rpk_opmem
# the whole multiplier, and the rest of the instance with both multipliers as
# macros of its layout
PNR_EXTRA   := rpk_mm rpk_top

# per layout: file list, synthesis constraints, box and the flow's last target
PNR_FILES_rpk_mm       := $(RTL)/rpk_mm.f
PNR_SDC_rpk_mm         := syn/rpk_mm.sdc
PNR_GOAL_rpk_mm        := generate_abstract
PNR_FILES_rpk_mm_lane  := $(RTL)/rpk_mm.f
PNR_SDC_rpk_mm_lane    := syn/rpk_mm.sdc
PNR_GOAL_rpk_mm_lane   := finish
PNR_FILES_rpk_mm_quot  := $(RTL)/rpk_mm.f
PNR_SDC_rpk_mm_quot    := syn/rpk_mm.sdc
PNR_GOAL_rpk_mm_quot   := finish
PNR_FILES_rpk_keystore := syn/pnr/rpk_keystore/files.f
PNR_SDC_rpk_keystore   := syn/rpk_top.sdc
PNR_GOAL_rpk_keystore  := finish
PNR_FILES_rpk_opmem    := syn/pnr/rpk_opmem/files.f
PNR_SDC_rpk_opmem      := syn/rpk_top.sdc
PNR_GOAL_rpk_opmem     := finish
PNR_FILES_rpk_top      := $(RTL)/rpk_top.f
PNR_SDC_rpk_top        := syn/rpk_top.sdc
PNR_BOX_rpk_top        := rpk_mm $(call PNR_RESULT,rpk_mm)/rpk_mm_WC.lib
PNR_GOAL_rpk_top       := finish

PNR_ALL := $(PNR_LAYOUTS) $(PNR_EXTRA)

.PHONY: pnr pnr-check equiv $(addprefix pnr-,$(PNR_ALL)) $(addprefix pnr-syn-,$(PNR_ALL)) \
        $(addprefix pnr-check-,$(PNR_ALL)) $(addprefix equiv-,$(PNR_ALL)) $(addprefix equiv-syn-,$(PNR_ALL))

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

# the multiplier unit by unit, as one equivalence run of the whole takes more
# memory than the machine gives: each unit synthesized alone, then the top
# with the units as boxes
PNR_MM_UNITS := rpk_mm_ctrl rpk_mm_store rpk_mm_lane rpk_mm_accum rpk_mm_quot rpk_mm_fin
PNR_UNITS    := $(PNR_SYN)/units
PNR_EMPTY :=
PNR_SPACE := $(PNR_EMPTY) $(PNR_EMPTY)
PNR_COMMA := ,

.PHONY: equiv-units-rpk_mm
equiv-units-rpk_mm:
	@mkdir -p $(PNR_UNITS)
	@fails=0; for unit in $(PNR_MM_UNITS) rpk_mm; do \
	  boxes=; [ $$unit = rpk_mm ] && boxes="$(subst $(PNR_SPACE),$(PNR_COMMA),$(PNR_MM_UNITS))"; \
	  TMPDIR=/tmp $(GATESYN) tools/pnr_synth.tcl $$unit $(RTL)/rpk_mm.f syn/rpk_mm.sdc $(PNR_UNITS) $$boxes \
	    >$(PNR_UNITS)/$$unit.log 2>&1 || { echo "FAIL: synthesis of $$unit"; fails=$$((fails + 1)); continue; }; \
	  FLOW_HOME=$(FLOW_HOME) bash tools/equiv.sh $$unit $(RTL)/rpk_mm.f $(PNR_UNITS)/$$unit.v \
	    $(PNR_UNITS)/$${unit}_stages $(PNR_BUILD)/eq/units/$$unit $$boxes \
	    >$(PNR_UNITS)/$$unit.eq.log 2>&1; tail -n 1 $(PNR_UNITS)/$$unit.eq.log; \
	  grep -q ': proved$$' $(PNR_UNITS)/$$unit.eq.log || fails=$$((fails + 1)); \
	done; echo "$$fails units failed"; [ $$fails -eq 0 ]
