TOP_DIR      := $(BUILD)/top
TOP_BIN      := $(TOP_DIR)/Vrpk_top
TOP_SEED     ?= 1
TOP_CXX      ?= g++
TOP_SIM      ?= $(VERILATOR)
TOP_SIMFLAGS ?= $(VFLAGS) --top-module rpk_top $(call cover_flags,rpk_top) -CFLAGS -I$(ROOT)/dv/top -CFLAGS -I$(ROOT)/dv/model
TOP_RUNFLAGS ?= +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) +seed=$(TOP_SEED)
TOP_CHECKERS ?= $(wildcard dv/checkers/*.sv)

TOP_MODEL    := dv/model/rpk_model.cpp dv/model/rpk_model_ecdsa.cpp
TOP_HARNESS  := dv/top/main.cpp dv/top/tests.cpp dv/top/jobs.cpp dv/top/bench.cpp \
                dv/top/axi_memory.cpp dv/top/axil_master.cpp $(TOP_MODEL) \
                dv/top/tests_private.cpp dv/top/tests_keys.cpp
TOP_HEADERS  := $(wildcard dv/top/*.h dv/model/*.h)
TOP_RTL      := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/rpk_top.f rtl/macros.f 2>/dev/null)

TOP_CASES    := rsa-classes rsa-chosen rsa-malformed decoder decoder-all-classes bus-errors desc-bus rings interrupts ordering \
                overlap-windows wrr-partial wrr-midrun engine-abort-reenable errcnt-clear chained-overlap \
                entropy-scan back-to-back reset-midjob \
                chained latency ring-abort engine-abort reset registers ports
TOP_MIX_SEEDS := 1 2
# cases of TOP_CASES that run with the long runs, outside make ci: the empty slots of
# classes 3 to 8 in the decoder's test
TOP_LONG     := decoder-all-classes
# more seeds of the random mix, outside make ci
TOP_MIX_LONG_SEEDS := 3 4
LONG_TESTS   += $(addprefix test-top-random-mix-,$(TOP_MIX_LONG_SEEDS))

# private-operation and key-store cases keep their own lists
-include dv/top/private.mk
-include dv/top/ecc.mk
-include dv/top/ecdsa.mk
-include dv/top/span.mk
-include dv/top/abort.mk
-include dv/top/upsets.mk
-include dv/top/dma.mk
-include dv/top/abort_sweep.mk
-include dv/top/job_upsets.mk
-include dv/top/rules_pair.mk
-include dv/top/rules_zeroize.mk
-include dv/top/alarm_record.mk
-include dv/top/abort_banks.mk
-include dv/top/keys.mk
-include dv/top/welch.mk
-include dv/top/faults.mk

TEST_PREREQS += $(TOP_BIN) $(TOP_DIR)/selftest
TOP_TESTS    += test-top-selftest $(addprefix test-top-,$(filter-out $(TOP_LONG),$(TOP_CASES))) \
                $(addprefix test-top-random-mix-,$(TOP_MIX_SEEDS))
LONG_TESTS   += $(addprefix test-top-,$(TOP_LONG))
FIGURES      += rsa-public-cycles

.PHONY: test-top-selftest $(addprefix test-top-,$(TOP_CASES)) \
        $(addprefix test-top-random-mix-,$(TOP_MIX_SEEDS) $(TOP_MIX_LONG_SEEDS)) \
        rsa-public-cycles

$(TOP_BIN): $(COVER_DEPS) $(TOP_HARNESS) $(TOP_HEADERS) $(TOP_RTL) $(TOP_CHECKERS) rtl/rpk_defs.vh rtl/rpk_top.f rtl/macros.f
	@mkdir -p $(TOP_DIR)
	$(TOP_SIM) $(TOP_SIMFLAGS) --Mdir $(TOP_DIR)/obj -o $(TOP_BIN) \
	  -f rtl/rpk_top.f -f rtl/macros.f $(TOP_CHECKERS) $(addprefix $(ROOT)/,$(TOP_HARNESS)) \
	  >$(TOP_DIR)/build.log 2>&1 || { tail -n 40 $(TOP_DIR)/build.log; exit 1; }

$(TOP_DIR)/selftest: dv/top/selftest.cpp dv/top/axi_memory.cpp dv/top/axil_master.cpp $(TOP_MODEL) \
                     $(TOP_HEADERS)
	@mkdir -p $(TOP_DIR)
	$(TOP_CXX) -O2 -std=c++17 -Wall -Idv/top -Idv/model -o $@ dv/top/selftest.cpp dv/top/axi_memory.cpp \
	  dv/top/axil_master.cpp $(TOP_MODEL) -lcrypto

test-top-selftest: $(TOP_DIR)/selftest
	$(TOP_DIR)/selftest

$(addprefix test-top-,$(TOP_CASES)): test-top-%: $(TOP_BIN)
	$(TOP_BIN) +test=$* $(TOP_RUNFLAGS)

$(addprefix test-top-random-mix-,$(TOP_MIX_SEEDS) $(TOP_MIX_LONG_SEEDS)): test-top-random-mix-%: $(TOP_BIN)
	$(TOP_BIN) +test=random-mix +verilator+rand+reset+2 +verilator+seed+$* +seed=$*

rsa-public-cycles: $(TOP_BIN)
	$(TOP_BIN) +test=rsa-public-cycles $(TOP_RUNFLAGS)
