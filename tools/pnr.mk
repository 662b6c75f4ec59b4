# layouts by the stock OpenROAD flow with laypnr in place of openroad, from
# netlists of gatesyn; equivalence of the routed netlists by eqcheck

FLOW_HOME  ?= /opt/orfs/flow
LAYPNR     ?= $(shell command -v laypnr)
EQCHECK    ?= eqcheck
PNR_BUILD  := $(BUILD)/pnr
PNR_CORES  ?= 4
PNR_SYN    := $(PNR_BUILD)/syn
PNR_MM_RES := $(PNR_BUILD)/rpk_mm/results/asap7/rpk_mm/base

# the stock flow on one layout of syn/pnr; $(1) is the layout, $(2) the targets
pnr_flow = set -o pipefail; $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(ROOT)/syn/pnr/$(1)/config.mk WORK_HOME=$(PNR_BUILD)/$(1) \
  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) SYNTH_NETLIST_FILES=$(PNR_SYN)/$(1).v $(2) \
  2>&1 | tee $(PNR_BUILD)/$(1).log

.PHONY: pnr pnr-syn-rpk_mm pnr-syn-rpk_top pnr-rpk_mm pnr-rpk_top pnr-check

pnr:
	$(MAKE) --no-print-directory pnr-rpk_mm
	$(MAKE) --no-print-directory pnr-rpk_top

pnr-syn-rpk_mm:
	@mkdir -p $(PNR_SYN)
	set -o pipefail; TMPDIR=/tmp $(GATESYN) tools/pnr_synth.tcl rpk_mm $(RTL)/rpk_mm.f syn/rpk_mm.sdc $(PNR_SYN) \
	  2>&1 | tee $(PNR_SYN)/rpk_mm.log

# the rest of the instance, with both multipliers as boxes timed by their layout's model
pnr-syn-rpk_top:
	@mkdir -p $(PNR_SYN)
	set -o pipefail; TMPDIR=/tmp $(GATESYN) tools/pnr_synth.tcl rpk_top $(RTL)/rpk_top.f syn/rpk_top.sdc $(PNR_SYN) \
	  rpk_mm $(PNR_MM_RES)/rpk_mm_WC.lib 2>&1 | tee $(PNR_SYN)/rpk_top.log

pnr-rpk_mm: pnr-syn-rpk_mm
	@mkdir -p $(PNR_BUILD)/rpk_mm
	$(call pnr_flow,rpk_mm,generate_abstract)
	python3 syn/pnr/check_reports.py $(PNR_BUILD)/rpk_mm rpk_mm

pnr-rpk_top: pnr-syn-rpk_top
	@mkdir -p $(PNR_BUILD)/rpk_top
	$(call pnr_flow,rpk_top,finish)
	python3 syn/pnr/check_reports.py $(PNR_BUILD)/rpk_top rpk_top

# the report check alone, on the last layouts
pnr-check:
	python3 syn/pnr/check_reports.py $(PNR_BUILD)/rpk_mm rpk_mm
	python3 syn/pnr/check_reports.py $(PNR_BUILD)/rpk_top rpk_top
