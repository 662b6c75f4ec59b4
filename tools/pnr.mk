# layouts of the units by the stock OpenROAD flow with laypnr in place of
# openroad, from netlists of gatesyn, and the equivalence of the routed
# netlists by eqcheck; the units and their settings are the rows of
# syn/pnr/units.mk, the configuration syn/pnr/config.mk

include syn/pnr/units.mk

FLOW_HOME  ?= /opt/orfs/flow
LAYPNR     ?= $(shell command -v laypnr)
PNR_BUILD  := $(BUILD)/pnr
PNR_CORES  ?= 4
PNR_SYN    := $(PNR_BUILD)/syn
PNR_SDC    := syn/pnr/constraint.sdc
PNR_RESULT  = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base
PNR_FILES   = $(RTL)/$(word 1,$(PNR_UNIT.$(1)))
PNR_PREFIX  = $(word 2,$(PNR_UNIT.$(1)))

PNR_EMPTY :=
PNR_SPACE := $(PNR_EMPTY) $(PNR_EMPTY)
PNR_COMMA := ,
# boxes of a top and their timing models, from the units' own layouts
PNR_BOXES    = $(subst $(PNR_SPACE),$(PNR_COMMA),$(PNR_BLOCKS.$(1)))
PNR_BOX_LIBS = $(foreach b,$(PNR_BLOCKS.$(1)),$(call PNR_RESULT,$(b))/$(b)_WC.lib)

PNR_ALL := $(PNR_UNITS) $(PNR_TOPS)

.PHONY: pnr pnr-check equiv $(addprefix pnr-abstract-,$(PNR_UNITS)) $(addprefix pnr-,$(PNR_ALL)) $(addprefix pnr-syn-,$(PNR_ALL) $(PNR_SPLIT)) \
        $(addprefix pnr-check-,$(PNR_ALL)) $(addprefix equiv-,$(PNR_ALL)) $(addprefix equiv-syn-,$(PNR_ALL))

# every unit, one after the other; the list of those that failed at the end
pnr:
	@fails=; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || fails="$$fails $$unit"; \
	done; if [ -n "$$fails" ]; then echo "FAIL: layouts of$$fails"; exit 1; fi

$(addprefix pnr-syn-,$(PNR_ALL) $(PNR_SPLIT)): pnr-syn-%:
	@mkdir -p $(PNR_SYN)
	set -o pipefail; TMPDIR=/tmp $(GATESYN) tools/pnr_synth.tcl $* $(call PNR_FILES,$*) $(PNR_SDC) $(PNR_SYN) \
	  $(call PNR_PREFIX,$*) $(call PNR_BOXES,$*) $(call PNR_BOX_LIBS,$*) 2>&1 | tee $(PNR_SYN)/$*.log

# the hook has the virtual clock of the ports follow the arrival of the
# unit's tree
$(addprefix pnr-,$(PNR_ALL)): pnr-%: pnr-syn-%
	@rm -rf $(PNR_BUILD)/$*
	@mkdir -p $(PNR_BUILD)/$*
	set -o pipefail; $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(ROOT)/syn/pnr/config.mk DESIGN_NAME=$* WORK_HOME=$(PNR_BUILD)/$* \
	  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) POST_FLOORPLAN_TCL=$(ROOT)/tools/pnr_hook.tcl \
	  SYNTH_NETLIST_FILES=$(PNR_SYN)/$*.v finish \
	  2>&1 | tee $(PNR_BUILD)/$*.log
	python3 syn/pnr/check_reports.py $(PNR_BUILD)/$* $*

# abstract and timing models of a unit's last layout, for a top that takes
# it as a macro
$(addprefix pnr-abstract-,$(PNR_UNITS)): pnr-abstract-%:
	set -o pipefail; $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(ROOT)/syn/pnr/config.mk DESIGN_NAME=$* WORK_HOME=$(PNR_BUILD)/$* \
	  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) POST_FLOORPLAN_TCL=$(ROOT)/tools/pnr_hook.tcl \
	  SYNTH_NETLIST_FILES=$(PNR_SYN)/$*.v generate_abstract 2>&1 | tee $(PNR_BUILD)/$*.abstract.log

$(addprefix pnr-syn-,$(PNR_TOPS)): pnr-syn-%: $(foreach b,$(PNR_BLOCKS.rpk_mm),pnr-abstract-$(b))

# the report check alone, on the last layouts
pnr-check:
	@fails=; for unit in $(PNR_UNITS); do \
	  python3 syn/pnr/check_reports.py $(PNR_BUILD)/$$unit $$unit || fails="$$fails $$unit"; \
	done; if [ -n "$$fails" ]; then echo "FAIL: reports of$$fails"; exit 1; fi

$(addprefix pnr-check-,$(PNR_ALL)): pnr-check-%:
	python3 syn/pnr/check_reports.py $(PNR_BUILD)/$* $*

# routed netlists against the RTL, on the last layouts
equiv:
	@fails=; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory equiv-$$unit || fails="$$fails $$unit"; \
	done; if [ -n "$$fails" ]; then echo "FAIL: equivalence of$$fails"; exit 1; fi

$(addprefix equiv-,$(PNR_ALL)): equiv-%:
	FLOW_HOME=$(FLOW_HOME) bash tools/equiv.sh $* $(call PNR_FILES,$*) $(call PNR_RESULT,$*)/6_final.v \
	  $(PNR_SYN)/$*_stages $(PNR_BUILD)/eq/$* $(call PNR_BOXES,$*)

# the synthesized netlists against the RTL, before layout
$(addprefix equiv-syn-,$(PNR_ALL)): equiv-syn-%:
	FLOW_HOME=$(FLOW_HOME) bash tools/equiv.sh $* $(call PNR_FILES,$*) $(PNR_SYN)/$*.v \
	  $(PNR_SYN)/$*_stages $(PNR_BUILD)/eq/$*_syn $(call PNR_BOXES,$*)

# the multiplier unit by unit, as one equivalence run of the whole takes more
# memory than the machine gives: each unit synthesized alone, then the top
# with the units as boxes
PNR_UNITS_EQ := $(PNR_SYN)/units

.PHONY: equiv-units-rpk_mm
equiv-units-rpk_mm:
	@mkdir -p $(PNR_UNITS_EQ)
	@fails=0; for pair in $(foreach u,$(PNR_BLOCKS.rpk_mm) rpk_mm,$(u):$(call PNR_PREFIX,$(u))); do \
	  unit=$${pair%%:*}; prefix=$${pair#*:}; \
	  boxes=; [ $$unit = rpk_mm ] && boxes="$(call PNR_BOXES,rpk_mm)"; \
	  TMPDIR=/tmp $(GATESYN) tools/pnr_synth.tcl $$unit $(RTL)/rpk_mm.f $(PNR_SDC) $(PNR_UNITS_EQ) "$$prefix" $$boxes \
	    >$(PNR_UNITS_EQ)/$$unit.log 2>&1 || { echo "FAIL: synthesis of $$unit"; fails=$$((fails + 1)); continue; }; \
	  FLOW_HOME=$(FLOW_HOME) bash tools/equiv.sh $$unit $(RTL)/rpk_mm.f $(PNR_UNITS_EQ)/$$unit.v \
	    $(PNR_UNITS_EQ)/$${unit}_stages $(PNR_BUILD)/eq/units/$$unit $$boxes \
	    >$(PNR_UNITS_EQ)/$$unit.eq.log 2>&1; tail -n 1 $(PNR_UNITS_EQ)/$$unit.eq.log; \
	  grep -q ': proved$$' $(PNR_UNITS_EQ)/$$unit.eq.log || fails=$$((fails + 1)); \
	done; echo "$$fails units failed"; [ $$fails -eq 0 ]
