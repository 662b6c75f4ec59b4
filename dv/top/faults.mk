# fault-injection campaign: single-bit upsets through VPI on a build whose registers in scope are public
FAULTS_DIR      := $(BUILD)/faults
FAULTS_BIN      := $(FAULTS_DIR)/Vrpk_top
FAULTS_SEED     ?= 1
FAULTS_COUNT    ?= 5000
# one process for each core, each taking every FAULTS_SHARDS-th upset of the draw; FAULTS_GROUPS, a list
# of comma-separated job kinds, runs one process for each group instead
FAULTS_SHARDS   ?= $(JOBS)
FAULTS_GROUPS   ?=
FAULTS_HARNESS  := dv/top/faults.cpp dv/top/bench.cpp dv/top/jobs.cpp dv/top/axi_memory.cpp dv/top/axil_master.cpp \
                   $(TOP_MODEL)
# the bound checkers stop the process on a failed assertion, so this build leaves them and --assert out
FAULTS_SIMFLAGS ?= $(filter-out --assert,$(VFLAGS)) --top-module rpk_top --vpi -CFLAGS -I$(ROOT)/dv/top \
                   -CFLAGS -I$(ROOT)/dv/model

# the short run of the campaign's machinery stays outside make ci with the campaign, since
# the campaign's build serves them alone
LONG_TESTS   += test-top-faults-short

.PHONY: faults test-top-faults-short

$(FAULTS_BIN): $(FAULTS_HARNESS) $(TOP_HEADERS) $(TOP_RTL) dv/top/faults.vlt rtl/rpk_defs.vh rtl/rpk_top.f rtl/macros.f
	@mkdir -p $(FAULTS_DIR)
	$(TOP_SIM) $(FAULTS_SIMFLAGS) --Mdir $(FAULTS_DIR)/obj -o $(FAULTS_BIN) $(ROOT)/dv/top/faults.vlt \
	  -f rtl/rpk_top.f -f rtl/macros.f $(addprefix $(ROOT)/,$(FAULTS_HARNESS)) \
	  >$(FAULTS_DIR)/build.log 2>&1 || { tail -n 40 $(FAULTS_DIR)/build.log; exit 1; }

test-top-faults-short: $(FAULTS_BIN)
	$(FAULTS_BIN) +test=faults-short $(TOP_RUNFLAGS)

faults: $(FAULTS_BIN)
	bash dv/top/faults.sh $(FAULTS_BIN) $(FAULTS_DIR)/seed-$(FAULTS_SEED) $(FAULTS_SEED) $(FAULTS_COUNT) \
	  "$(FAULTS_GROUPS)" $(FAULTS_SHARDS) $(TOP_RUNFLAGS)
