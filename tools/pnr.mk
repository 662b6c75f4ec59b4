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
# a row named otherwise lays out the module PNR_MODULE.<row> with the
# parameters PNR_PARAMS.<row>
PNR_MODULE  = $(or $(PNR_MODULE.$(1)),$(1))
PNR_PARAM_ARGS = $(addprefix -parameter ,$(PNR_PARAMS.$(1)))

PNR_EMPTY :=
PNR_SPACE := $(PNR_EMPTY) $(PNR_EMPTY)
PNR_COMMA := ,
# boxes of a top and their timing models, from the units' own layouts
PNR_BOXES    = $(subst $(PNR_SPACE),$(PNR_COMMA),$(PNR_BLOCKS.$(1)))
PNR_BOX_LIBS = $(foreach b,$(PNR_BLOCKS.$(1)),$(call PNR_RESULT,$(b))/$(b)_WC.lib)

PNR_ALL  := $(PNR_UNITS) $(PNR_TOPS)
PNR_ROWS := $(PNR_ALL) $(PNR_SPLIT)

.PHONY: pnr pnr-check pnr-force equiv $(addprefix pnr-abstract-,$(PNR_UNITS)) $(addprefix pnr-,$(PNR_ALL)) \
        $(addprefix pnr-syn-,$(PNR_ROWS)) $(addprefix pnr-check-,$(PNR_ALL)) $(addprefix equiv-,$(PNR_ALL)) \
        $(addprefix equiv-syn-,$(PNR_ALL))

# every unit, one after the other; the list of those that failed at the end
pnr:
	@fails=; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || fails="$$fails $$unit"; \
	done; if [ -n "$$fails" ]; then echo "FAIL: layouts of$$fails"; exit 1; fi

# each step runs only when what it reads has changed; a row's settings are
# kept in <row>.row, rewritten only when they differ, and synthesis replaces
# the netlist only when the new one differs, so a change of the RTL lays out
# again only the units whose netlist it changes
pnr-force:

$(PNR_ROWS:%=$(PNR_BUILD)/%.row): $(PNR_BUILD)/%.row: pnr-force
	@mkdir -p $(@D)
	@echo '$(PNR_UNIT.$*) | $(PNR_MODULE.$*) $(PNR_PARAMS.$*) | $(PNR_BLOCKS.$*)' >$@.new
	@if cmp -s $@.new $@; then rm $@.new; else mv $@.new $@; fi

PNR_LISTS := $(sort $(foreach r,$(PNR_ROWS),$(word 1,$(PNR_UNIT.$(r)))))
$(foreach l,$(PNR_LISTS),$(eval PNR_SOURCES.$(l) := $(RTL)/$(l) $(shell grep -x 'rtl/.*\.v' $(RTL)/$(l)) $(wildcard $(RTL)/*.vh)))
$(foreach r,$(PNR_ROWS),$(eval $(PNR_SYN)/$(r).stamp: $(PNR_SOURCES.$(word 1,$(PNR_UNIT.$(r))))))
$(foreach t,$(PNR_TOPS),$(eval $(PNR_SYN)/$(t).stamp $(PNR_BUILD)/$(t).done: $(PNR_BLOCKS.$(t):%=$(PNR_BUILD)/%.abstract)))
$(foreach t,$(PNR_TOPS),$(eval $(PNR_BUILD)/$(t).done: $(wildcard syn/pnr/$(t)_*.tcl)))

# a row with parameters is first compared with the instance it names
PNR_ELAB = $(PNR_SYN)/elab/$(1)
PNR_SOURCES_TOP = $(shell grep -x 'rtl/.*\.v' $(RTL)/rpk_top.f) $(MACRO_MODELS)
define PNR_PARAM_CHECK
@mkdir -p $(call PNR_ELAB,$(1))
$(GATESYN) elab --top rpk_top --keep-hier --ignore-assertions -I $(RTL) -o $(call PNR_ELAB,$(1))/rpk_top.v \
  $(PNR_SOURCES_TOP) >$(call PNR_ELAB,$(1))/elab.log 2>&1
$(GATESYN) elab --top $(call PNR_MODULE,$(1)) $(addprefix -G ,$(PNR_PARAMS.$(1))) --keep-hier --ignore-assertions \
  -I $(RTL) -o $(call PNR_ELAB,$(1))/unit.v $(PNR_SOURCES_TOP) >>$(call PNR_ELAB,$(1))/elab.log 2>&1
python3 tools/pnr_params.py $(call PNR_ELAB,$(1))/rpk_top.v rpk_top $(call PNR_PREFIX,$(1)) \
  $(call PNR_ELAB,$(1))/unit.v $(call PNR_MODULE,$(1))
endef

$(PNR_ROWS:%=$(PNR_SYN)/%.stamp): $(PNR_SYN)/%.stamp: $(PNR_BUILD)/%.row $(PNR_SDC) tools/pnr_synth.tcl tools/keep_rpk_top.txt
	$(if $(PNR_PARAMS.$*),$(call PNR_PARAM_CHECK,$*))
	@rm -rf $(PNR_SYN)/new/$* && mkdir -p $(PNR_SYN)/new/$*
	set -o pipefail; TMPDIR=/tmp $(GATESYN) tools/pnr_synth.tcl $(call PNR_MODULE,$*) $(call PNR_FILES,$*) $(PNR_SDC) \
	  $(PNR_SYN)/new/$* $(call PNR_PREFIX,$*) $(call PNR_PARAM_ARGS,$*) $(call PNR_BOXES,$*) $(call PNR_BOX_LIBS,$*) \
	  2>&1 | tee $(PNR_SYN)/$*.log
	@new=$(PNR_SYN)/new/$*/$(call PNR_MODULE,$*); \
	if cmp -s $$new.v $(PNR_SYN)/$*.v; then echo "netlist of $* unchanged"; else \
	  rm -rf $(PNR_SYN)/$*_stages && mv $$new.v $(PNR_SYN)/$*.v && mv $${new}_stages $(PNR_SYN)/$*_stages; fi
	@rm -rf $(PNR_SYN)/new/$*
	@touch $@

$(PNR_ROWS:%=$(PNR_SYN)/%.v): $(PNR_SYN)/%.v: $(PNR_SYN)/%.stamp
	@test -f $@

$(addprefix pnr-syn-,$(PNR_ROWS)): pnr-syn-%: $(PNR_SYN)/%.v

# the layout; the hook has the virtual clock of the ports follow the arrival
# of the unit's tree
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/pnr/config.mk \
  PNR_NAME=$(1) DESIGN_NAME=$(call PNR_MODULE,$(1)) WORK_HOME=$(PNR_BUILD)/$(1) OPENROAD_EXE=$(LAYPNR) \
  NUM_CORES=$(PNR_CORES) POST_FLOORPLAN_TCL=$(ROOT)/tools/pnr_hook.tcl SYNTH_NETLIST_FILES=$(PNR_SYN)/$(1).v

$(PNR_ALL:%=$(PNR_BUILD)/%.done): $(PNR_BUILD)/%.done: $(PNR_SYN)/%.v $(PNR_BUILD)/%.row syn/pnr/config.mk $(PNR_SDC) \
                                   syn/pnr/signoff.tcl tools/pnr_hook.tcl
	@rm -rf $(PNR_BUILD)/$* $@
	@mkdir -p $(PNR_BUILD)/$*
	set -o pipefail; $(call PNR_FLOW,$*) finish 2>&1 | tee $(PNR_BUILD)/$*.log
	@touch $@

$(addprefix pnr-,$(PNR_ALL)): pnr-%: $(PNR_BUILD)/%.done
	python3 syn/pnr/check_reports.py $(PNR_BUILD)/$* $* $(call PNR_MODULE,$*)

# abstract and timing models at WC and BC of a unit's layout, for a top that
# takes it as a macro, once the unit passes the report check
$(PNR_UNITS:%=$(PNR_BUILD)/%.abstract): $(PNR_BUILD)/%.abstract: $(PNR_BUILD)/%.done
	python3 syn/pnr/check_reports.py $(PNR_BUILD)/$* $* $(call PNR_MODULE,$*)
	set -o pipefail; $(call PNR_FLOW,$*) do-generate_abstract 2>&1 | tee $(PNR_BUILD)/$*.abstract.log
	@touch $@

$(addprefix pnr-abstract-,$(PNR_UNITS)): pnr-abstract-%: $(PNR_BUILD)/%.abstract

# the report check alone, on the last layouts
pnr-check:
	@fails=; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-check-$$unit || fails="$$fails $$unit"; \
	done; if [ -n "$$fails" ]; then echo "FAIL: reports of$$fails"; exit 1; fi

$(addprefix pnr-check-,$(PNR_ALL)): pnr-check-%:
	python3 syn/pnr/check_reports.py $(PNR_BUILD)/$* $* $(call PNR_MODULE,$*)

# routed netlists against the RTL, on the last layouts
equiv:
	@fails=; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory equiv-$$unit || fails="$$fails $$unit"; \
	done; if [ -n "$$fails" ]; then echo "FAIL: equivalence of$$fails"; exit 1; fi

$(addprefix equiv-,$(PNR_ALL)): equiv-%:
	FLOW_HOME=$(FLOW_HOME) EQ_PARAMS='$(PNR_PARAMS.$*)' bash tools/equiv.sh $(call PNR_MODULE,$*) $(call PNR_FILES,$*) $(call PNR_RESULT,$*)/6_final.v \
	  $(PNR_SYN)/$*_stages $(PNR_BUILD)/eq/$* $(call PNR_BOXES,$*)

# the synthesized netlists against the RTL, before layout
$(addprefix equiv-syn-,$(PNR_ALL)): equiv-syn-%:
	FLOW_HOME=$(FLOW_HOME) EQ_PARAMS='$(PNR_PARAMS.$*)' bash tools/equiv.sh $(call PNR_MODULE,$*) $(call PNR_FILES,$*) $(PNR_SYN)/$*.v \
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
