# fixed-versus-random leakage campaign on a build with the leakage probe bound into both multipliers
WELCH_DIR     := $(BUILD)/welch
WELCH_BIN     := $(WELCH_DIR)/Vrpk_top
WELCH_PROBE   := dv/probes/rpk_leak_probe.sv
WELCH_SOURCES := $(TOP_HARNESS) dv/top/tests_welch.cpp
WELCH_SEED    ?= 1
WELCH_JOBS    ?= 2000
WELCH_SHARDS  ?= 6

# the same campaign on a copy of the RTL with blinding off (deliberate test bugs)
WELCH_OFF_DIR := $(BUILD)/welch-negative
WELCH_OFF_BIN := $(WELCH_OFF_DIR)/Vrpk_top
WELCH_OFF_JOBS ?= $(WELCH_JOBS)

# the campaigns and the short run of their machinery stay outside make ci, since the
# campaign's build serves them alone
LONG_TESTS   += test-top-welch-short

.PHONY: welch welch-negative test-top-welch-short

$(WELCH_BIN): $(WELCH_SOURCES) $(TOP_HEADERS) $(TOP_RTL) $(TOP_CHECKERS) $(WELCH_PROBE) rtl/rpk_defs.vh rtl/rpk_top.f \
              rtl/macros.f
	@mkdir -p $(WELCH_DIR)
	$(TOP_SIM) $(TOP_SIMFLAGS) -CFLAGS -DRPK_WELCH_BUILD --Mdir $(WELCH_DIR)/obj -o $(WELCH_BIN) \
	  -f rtl/rpk_top.f -f rtl/macros.f $(TOP_CHECKERS) $(WELCH_PROBE) $(addprefix $(ROOT)/,$(WELCH_SOURCES)) \
	  >$(WELCH_DIR)/build.log 2>&1 || { tail -n 40 $(WELCH_DIR)/build.log; exit 1; }

$(WELCH_OFF_BIN): $(WELCH_SOURCES) $(TOP_HEADERS) $(TOP_RTL) $(TOP_CHECKERS) $(WELCH_PROBE) rtl/rpk_defs.vh \
                  rtl/rpk_top.f rtl/macros.f dv/top/welch_blinding_off.tsv dv/top/welch_blinding_off.sh
	bash dv/top/welch_blinding_off.sh $(WELCH_OFF_DIR)/tree
	cd $(WELCH_OFF_DIR)/tree && $(TOP_SIM) $(subst -I$(RTL),-I$(WELCH_OFF_DIR)/tree/rtl,$(TOP_SIMFLAGS)) \
	  -CFLAGS -DRPK_WELCH_BUILD --Mdir $(WELCH_OFF_DIR)/obj -o $(WELCH_OFF_BIN) -f rtl/rpk_top.f -f rtl/macros.f \
	  $(addprefix $(ROOT)/,$(TOP_CHECKERS) $(WELCH_PROBE) $(WELCH_SOURCES)) \
	  >$(WELCH_OFF_DIR)/build.log 2>&1 || { tail -n 40 $(WELCH_OFF_DIR)/build.log; exit 1; }

welch: $(WELCH_BIN)
	bash dv/top/welch_run.sh $(WELCH_BIN) $(WELCH_DIR)/campaign $(WELCH_JOBS) $(WELCH_SHARDS) $(WELCH_SEED) below

welch-negative: $(WELCH_OFF_BIN)
	bash dv/top/welch_run.sh $(WELCH_OFF_BIN) $(WELCH_OFF_DIR)/campaign $(WELCH_OFF_JOBS) $(WELCH_SHARDS) \
	  $(WELCH_SEED) above

# 40 jobs in one process: equal trace lengths and offsets, non-zero sums and the analysis itself, not the figure
test-top-welch-short: $(WELCH_BIN)
	bash dv/top/welch_run.sh $(WELCH_BIN) $(WELCH_DIR)/short 40 1 $(TOP_SEED) any
